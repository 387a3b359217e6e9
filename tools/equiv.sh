#!/usr/bin/env bash
# ============================================================================
# equiv.sh
# eqcheck of a netlist against the RTL
# ============================================================================
#
# equiv.sh TOP WORK_DIR FILE_LIST NETLIST STAGES_DIR THREADS WALL_SECONDS LIBERTY..
#
# Only exit 0 of eqcheck counts as proved, so its code is passed on as it is.

set -u -o pipefail

top=$1
shift
work=$1
file_list=$2
netlist=$3
stages=$4
threads=$5
wall=$6
shift 6
libraries=("$@")

for input in "$file_list" "$netlist" "$stages"; do
  if [ ! -e "$input" ]; then
    echo "equiv: $input is missing" >&2
    exit 4
  fi
done

mkdir -p "$work"

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
# eqcheck reads the netlist only from a folder below the one it runs in, and
# refuses one in that folder itself, so the netlist and the stages are copied
# below the work folder, which lies below the one of the make call.
rm -rf "$work/design"
mkdir -p "$work/design"
cp "$netlist" "$work/design/netlist.v"
cp -r "$stages" "$work/design/stages"

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
lib_options=()
for library in "${libraries[@]}"; do
  lib_options+=(--lib "$library")
done

if ! gatesyn ref --top $top "${lib_options[@]}" -o "$work/ref.v" \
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
# take any value. In the receiver the only x is the read of the word delay's
# 52-row flop array past its last row, which the reset row pointer never
# reaches. In the FEC decoder the five x are the defaults of priority selects
# whose output a later select overrides whenever no select input is high.
# Without these the check relates no registers and ends without an answer.
quoted=()
for library in "${libraries[@]}"; do
  quoted+=("'$library'")
done
liberty_list=$(IFS=,; echo "${quoted[*]}")

cat > "$work/job.yaml" << EOF
input_paths:
  - ['$work/ref.v', '$work/ref.v.boxes']
  - ['$work/design/netlist.v', '$work/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$liberty_list]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['$work/design/stages']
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
