#!/usr/bin/env bash
# ============================================================================
# plant_faults.sh
# Planted calibration engine faults that the proofs must catch
# ============================================================================

# Usage: plant_faults.sh OUT_DIR
# Each fault is applied to a copy of the RTL in OUT_DIR, where the named task
# runs as a bounded check from reset, so that a caught fault ends with a trace
# that starts at reset. A fault that leaves the file unchanged or a check that
# passes fails the script.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=$1
sby=${SBY:-sby}

# ----------------------------------------------------------------------------
# Faults: name, folder, task, depth, file, edit
# ----------------------------------------------------------------------------
faults=(
  "carry_first_slot|count|prove|12|fr_cal_sign.sv|s/sign_carry <= sign_word\[SYMBOLS-1\];/sign_carry <= sign_word[0];/"
  "boundary_dropped|count|prove|12|fr_cal_correlate.sv|s/agree\[0\] = sign_carry ~^ sign_word\[0\];/agree[0] = 1'b0;/"
  "take_early|count|prove|12|fr_cal_correlate.sv|s/localparam int TAKE_DELAY = 3;/localparam int TAKE_DELAY = 2;/"
  "first_ignored|count|prove|12|fr_cal_correlate.sv|s/(first_delayed\[TAKE_DELAY-1\] ? count_t'(0) : count\[position\])/count[position]/"
  "rail_high|code|range|24|fr_cal_update.sv|s/NEW_MAX = new_code_t'(CODE_MAX);/NEW_MAX = new_code_t'(CODE_MAX + 1);/"
  "rail_low_late|code|range|24|fr_cal_update.sv|s/end else if (wide < NEW_MIN) begin/end else if (wide < NEW_MIN - 1) begin/"
  "mean_unrounded|sum|sum|24|fr_cal_update.sv|s/stepped_sum = e1_code_total + sum_t'(GROUPS \/ 2) + sum_t'(net_step);/stepped_sum = e1_code_total + sum_t'(net_step);/"
  "mean_halved|sum|sum|24|fr_cal_update.sv|s/mean  = stepped_t'(e2_sum >>> GROUPS_LOG2);/mean  = stepped_t'(e2_sum >>> (GROUPS_LOG2 - 1));/"
  "decide_late|progress|prove|40|fr_cal_update.sv|s/localparam int DECIDE_START = DECIDE_LATENCY - 2;/localparam int DECIDE_START = DECIDE_LATENCY - 1;/"
  "guard_low_strict|progress|prove|40|fr_cal_update.sv|s/in_window\[k\]      = scaled >= guard_low_limit/in_window[k]      = scaled > guard_low_limit/"
  "mode_ignored|progress|prove|40|fr_cal_update.sv|s/assign start_mode     = start_tracking ? cfg.track : cfg.acq;/assign start_mode     = cfg.acq;/"
)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
mkdir -p "$out"
out=$(cd "$out" && pwd)
missed=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name folder task depth file edit <<< "$fault"
  copy=$out/$name
  rm -rf "$copy"
  mkdir -p "$copy/dv/cal/formal"
  cp -r "$root/rtl" "$copy/"
  cp -r "$here"/. "$copy/dv/cal/formal/"
  sed -i "$edit" "$copy/rtl/$file"
  sed -i "s/^$task: mode prove/$task: mode bmc/; s/^$task: depth .*/$task: depth $depth/" \
    "$copy/dv/cal/formal/$folder/$folder.sby"
  if cmp -s "$root/rtl/$file" "$copy/rtl/$file"; then
    echo "  $name: the edit did not apply"
    missed=$((missed + 1))
    continue
  fi
  (cd "$copy/dv/cal/formal/$folder" && "$sby" -f -d "$copy/run" "$folder.sby" "$task") > "$copy.log" 2>&1
  status=$(awk 'NR == 1 { print $1 }' "$copy/run/status" 2> /dev/null)
  failed=$(sed -n 's/.*failed assertion [a-z_]*\.\([a-z_]*\) .* step \([0-9]*\).*/\1 at step \2/p' \
    "$copy/run/logfile.txt" | head -1)
  if [ "$status" = FAIL ]; then
    echo "  $name: caught by $failed"
  else
    echo "  $name: NOT caught (${status:-no result}), see $copy.log"
    missed=$((missed + 1))
  fi
done

echo "calibration faults: ${#faults[@]} planted, $missed missed"
[ "$missed" -eq 0 ]
