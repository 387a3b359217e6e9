#!/usr/bin/env bash
# ============================================================================
# plant_faults.sh
# Planted faults that the deskew proof must catch
# ============================================================================

# Usage: plant_faults.sh OUT_DIR
# Each fault is applied to a copy of the units in OUT_DIR, and the bounded
# task of the proof must find a counterexample there. A fault that leaves its file unchanged or a proof that passes
# fails the script.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
out=$1
sby=${SBY:-sby}

# ----------------------------------------------------------------------------
# Faults: name, file, edit
# ----------------------------------------------------------------------------
faults=(
  "read_one_lane|rtl/fr_fec_deskew_core.sv|s/assign fetch  = aligned \&\& \&has_word;/assign fetch  = aligned \&\& has_word[0];/"
  "pointer_late|rtl/fr_fec_deskew_fifo.sv|s/read_address <= load_address;/read_address <= load_address + 1'b1;/"
  "no_kill|rtl/fr_fec_deskew_shift.sv|s/end else if \(kill\) begin\n      coarse_valid/end else if (1'b0) begin\n      coarse_valid/"
  "prime_skipped|rtl/fr_fec_deskew_shift.sv|s/read_primes <= fetch \&\& prime;/read_primes <= 1'b0;/"
  "full_write_kept|rtl/fr_fec_deskew_fifo.sv|s/fill == FILL_W'\(DEPTH\);/1'b0;/"
  "offset_unheld|rtl/fr_fec_align_ctrl.sv|s/offset\[p\]  <= tag_valid\[p\] \? tag_offset\[p\] : held_offset\[p\];/offset[p]  <= tag_offset[p];/"
  "coarse_reversed|rtl/fr_fec_deskew_shift.sv|s/\{read_data\[p\], held\[p\]\}/{held[p], read_data[p]}/"
)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
mkdir -p "$out"
out=$(cd "$out" && pwd)
missed=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name file edit <<< "$fault"
  copy=$out/$name
  rm -rf "$copy"
  mkdir -p "$copy/rtl" "$copy/dv/fec/formal"
  cp "$root"/rtl/fr_fec_pkg.sv "$root"/rtl/fr_fec_alpha.svh "$root"/rtl/fr_ram_1r1w.sv \
    "$root"/rtl/fr_fec_deskew*.sv "$root"/rtl/fr_fec_align_ctrl.sv "$copy/rtl/"
  cp -r "$here" "$copy/dv/fec/formal/"
  perl -0pi -e "$edit" "$copy/$file"
  if cmp -s "$root/$file" "$copy/$file"; then
    echo "  $name: the edit did not apply to $file"
    missed=$((missed + 1))
    continue
  fi
  (cd "$copy/dv/fec/formal/deskew" && "$sby" -f -d "$copy/run" deskew.sby bmc) > "$copy.log" 2>&1
  status=$(awk 'NR == 1 { print $1 }' "$copy/run/status" 2> /dev/null)
  if [ "$status" = FAIL ]; then
    echo "  $name: caught"
  else
    echo "  $name: NOT caught (${status:-no result}), see $copy.log"
    missed=$((missed + 1))
  fi
done

exit $((missed > 0))
