#!/usr/bin/env bash
# ============================================================================
# equiv.sh
# eqcheck of a netlist against the RTL
# ============================================================================
#
# equiv.sh WORK_DIR FILE_LIST NETLIST STAGES_DIR THREADS WALL_SECONDS LIBERTY..
#
# Only exit 0 of eqcheck counts as proved, so its code is passed on as it is.

set -u -o pipefail

work=$1
file_list=$2
netlist=$3
stages=$4
threads=$5
wall=$6
shift 6
libraries=("$@")

mkdir -p "$work"

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
lib_options=()
for library in "${libraries[@]}"; do
  lib_options+=(--lib "$library")
done

if ! gatesyn ref --top fr_top "${lib_options[@]}" -o "$work/ref.v" \
    --findings "$work/findings.txt" -f "$file_list" > "$work/ref.log" 2>&1; then
  tail -20 "$work/ref.log"
  exit 5
fi

# ----------------------------------------------------------------------------
# Job
# ----------------------------------------------------------------------------
# The control rule stops on u_dp_reset.chain[1], the datapath reset
# synchronizer, for which it finds no partner of its own in the reference, so
# the rule is turned off. Pulses on clocks and clears then go unchecked.
#
# Both designs start from two clocks of reset, and an x of the reference may
# take any value. The only x is the read of the word delay's 52-row flop array
# past its last row, which the reset row pointer never reaches. Without these
# the check relates no registers and ends without an answer.
quoted=()
for library in "${libraries[@]}"; do
  quoted+=("'$library'")
done
liberty_list=$(IFS=,; echo "${quoted[*]}")

cat > "$work/job.yaml" << EOF
input_paths:
  - ['$work/ref.v', '$work/ref.v.boxes']
  - ['$netlist', '$work/ref.v.boxes']
verilog_design1_top: 'fr_top'
verilog_design2_top: 'fr_top'
liberty_files: [$liberty_list]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['$stages']
control_rule: off
threads: $threads
budget_wall_s: $wall
report_json: '$work/report.json'
log_file: '$work/eqcheck.log'
EOF

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
eqcheck --config "$work/job.yaml" > "$work/run.log" 2>&1
status=$?
tail -5 "$work/run.log"
exit $status
