#!/usr/bin/env bash
# ============================================================================
# plant_faults.sh
# Planted gearbox faults that the proof must catch
# ============================================================================

# Usage: plant_faults.sh OUT_DIR
# Each fault is applied to a copy of the gearbox in OUT_DIR, where the proof
# task runs as a bounded check of 48 steps from reset, so that a caught fault
# ends with a trace from reset and not only a failed induction step. A fault
# that leaves the file unchanged or a check that passes fails the script.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
out=$1
sby=${SBY:-sby}

# ----------------------------------------------------------------------------
# Faults: name, edit of rtl/fr_fec_gearbox.sv
# ----------------------------------------------------------------------------
faults=(
  "lanes_swapped|s/word_data\[unit\] <= merged\[unit%LANES\]/word_data[unit] <= merged[(unit+1)%LANES]/"
  "slots_reversed|s/\[(unit\/LANES)\*UNIT_BITS+:UNIT_BITS\]/[(SLICE_UNITS-1-unit\/LANES)*UNIT_BITS+:UNIT_BITS]/"
  "held_grain_lost|s/keep_held\[grain\] = fill_t'(grain) < fill_now;/keep_held[grain] = fill_t'(grain) + 1'b1 < fill_now;/"
  "rest_shifted|s/HELD_BITS'(merged\[lane\]\[MERGED_BITS-1-:REST_BITS\])/HELD_BITS'(merged[lane][MERGED_BITS-1-:REST_BITS-GRAIN])/"
  "fill_after_slice|s/assign fill_next   = slice_ready ? total - fill_t'(SLICE_GRAINS) : total;/assign fill_next   = slice_ready ? total - fill_t'(SLICE_GRAINS - 1) : total;/"
  "restart_keeps_fill|s/assign fill_now   = first_word ? '0 : fill;/assign fill_now   = fill;/"
  "pair_short|s/assign pair_done   = index_now == index_t'(PAIR_WORDS - 1);/assign pair_done   = index_now == index_t'(PAIR_WORDS - 2);/"
  "discard_always|s/discard     <= (end_alignment || restart) \&\& pair_open;/discard     <= end_alignment || restart;/"
)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
mkdir -p "$out"
out=$(cd "$out" && pwd)
missed=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name edit <<< "$fault"
  copy=$out/$name
  rm -rf "$copy"
  mkdir -p "$copy/rtl" "$copy/dv/fec/formal"
  cp "$root/rtl/fr_fec_pkg.sv" "$root/rtl/fr_fec_alpha.svh" "$root/rtl/fr_fec_gearbox.sv" "$copy/rtl/"
  cp -r "$here" "$copy/dv/fec/formal/"
  sed -i "$edit" "$copy/rtl/fr_fec_gearbox.sv"
  sed -i 's/^prove: mode prove/prove: mode bmc/; s/^prove: depth .*/prove: depth 48/' \
    "$copy/dv/fec/formal/gearbox/gearbox.sby"
  if cmp -s "$root/rtl/fr_fec_gearbox.sv" "$copy/rtl/fr_fec_gearbox.sv"; then
    echo "  $name: the edit did not apply"
    missed=$((missed + 1))
    continue
  fi
  (cd "$copy/dv/fec/formal/gearbox" && "$sby" -f -d "$copy/run" gearbox.sby prove) > "$copy.log" 2>&1
  status=$(awk 'NR == 1 { print $1 }' "$copy/run/status" 2> /dev/null)
  failed=$(sed -n 's/.*failed assertion gearbox_formal\.\([a-z_]*\) .*/\1/p' "$copy/run/logfile.txt" | head -1)
  if [ "$status" = FAIL ]; then
    echo "  $name: caught by $failed"
  else
    echo "  $name: NOT caught (${status:-no result}), see $copy.log"
    missed=$((missed + 1))
  fi
done

echo "gearbox faults: ${#faults[@]} planted, $missed missed"
[ "$missed" -eq 0 ]
