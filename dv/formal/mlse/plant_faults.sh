#!/usr/bin/env bash
# ============================================================================
# plant_faults.sh
# Planted faults that the MLSE step proof must catch
# ============================================================================

# Usage: plant_faults.sh OUT_DIR
# Each fault is applied to a copy of the unit or the harness in OUT_DIR, and
# the task named with it must fail there. A fault that leaves its file
# unchanged or a task that passes fails the script.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=$1
sby=${SBY:-sby}

# ----------------------------------------------------------------------------
# Faults: name, task, file, edit
# ----------------------------------------------------------------------------
faults=(
  "source_unsigned|identity_1|rtl/fr_mlse_acs.sv|s/metric_t'(\$signed(in_source\[from\]))/metric_t'(in_source[from])/"
  "square_swapped|identity_2|rtl/fr_mlse_acs.sv|s/square_of(in_square, from, to)/square_of(in_square, from, MLSE_STATES - 1 - to)/"
  "input_wider|distance_0|dv/formal/mlse/mlse_acs_formal.sv|s/) > SPREAD_BOUND) begin/) > 2 * SPREAD_BOUND) begin/"
  "tie_to_higher|select_0|rtl/fr_mlse_acs.sv|s/below_10    = metric_below(candidate\[to\]\[1\], candidate\[to\]\[0\])/below_10 = !metric_below(candidate[to][0], candidate[to][1])/"
  "nrz_state_one|select_3|rtl/fr_mlse_acs.sv|s/win\[to\]\[1\] = !in_previous_nrz \&\& /win[to][1] = /"
  "metric_mirrored|select_1|rtl/fr_mlse_acs.sv|s/metric_next\[to\] |= candidate\[to\]\[from\]/metric_next[to] |= candidate[to][MLSE_STATES-1-from]/"
  "bound_below_reach|bound_3_0|dv/formal/mlse/mlse_acs_formal.sv|s/<= SPREAD_BOUND;/< 9600;/"
  "order_too_wide|order|dv/formal/mlse/mlse_acs_formal.sv|s/<= SPREAD_BOUND;/<= 2 ** METRIC_W;/"
  "compare_too_wide|compare|dv/formal/mlse/mlse_compare_formal.sv|s/assume (apart </assume (apart <= /"
)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
mkdir -p "$out"
out=$(cd "$out" && pwd)
missed=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name task file edit <<< "$fault"
  copy=$out/$name
  rm -rf "$copy"
  mkdir -p "$copy/rtl" "$copy/dv/formal"
  cp "$root/rtl/fr_pkg.sv" "$root/rtl/fr_mlse_acs.sv" "$copy/rtl/"
  cp -r "$here" "$copy/dv/formal/"
  sed -i "$edit" "$copy/$file"
  if cmp -s "$root/$file" "$copy/$file"; then
    echo "  $name: the edit did not apply to $file"
    missed=$((missed + 1))
    continue
  fi
  (cd "$copy/dv/formal/mlse" && "$sby" -f -d "$copy/run" mlse_acs.sby "$task") > "$copy.log" 2>&1
  status=$(awk 'NR == 1 { print $1 }' "$copy/run/status" 2> /dev/null)
  if [ "$status" = FAIL ]; then
    echo "  $name: caught by $task"
  else
    echo "  $name: NOT caught by $task (${status:-no result}), see $copy.log"
    missed=$((missed + 1))
  fi
done

echo "faults: ${#faults[@]} planted, $missed not caught"
[ "$missed" -eq 0 ]
