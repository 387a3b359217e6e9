#!/usr/bin/env bash
# ============================================================================
# plant_faults.sh
# Planted faults that the engine turn proof must catch
# ============================================================================

# Usage: plant_faults.sh OUT_DIR
# Each fault is applied to a copy of the units or the harness in OUT_DIR, and
# the task named with it must fail there. A fault that leaves its file
# unchanged or a task that passes fails the script.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
out=$1
sby=${SBY:-sby}

# ----------------------------------------------------------------------------
# Faults: name, task, file, edit
# ----------------------------------------------------------------------------
faults=(
  "turn_stuck|prove_4|rtl/fr_fec_kes.sv|s/turn <= (turn == turn_t'(KES_ENGINES - 1)) ? '0 : turn + turn_t'(1);/turn <= turn;/"
  "result_from_first|prove_4|rtl/fr_fec_kes.sv|s/result.nonzero = nonzero\[engine\];/result.nonzero = nonzero[0];/"
  "done_early|prove_2|rtl/fr_fec_kes_engine.sv|s/= step == step_t'(STEPS);/= step == step_t'(STEPS - 1);/"
  "zero_key_dropped|prove_2|rtl/fr_fec_kes.sv|s/key_valid <= result.valid;/key_valid <= result.valid \&\& result.nonzero;/"
  "key_repeated|prove_2|rtl/fr_fec_kes.sv|s/key_valid <= result.valid;/key_valid <= result.valid || key_valid;/"
  "sets_closer|prove_4|dv/fec/formal/kes/kes_formal.sv|s/assume (quiet == QUIET_W'(PAIR_WORDS));/assume (quiet >= QUIET_W'(PAIR_WORDS - 1));/"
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
  mkdir -p "$copy/rtl" "$copy/dv/fec/formal"
  cp "$root"/rtl/fr_fec_pkg.sv "$root"/rtl/fr_fec_alpha.svh "$root"/rtl/fr_fec_kes_engine.sv \
    "$root"/rtl/fr_fec_kes.sv "$copy/rtl/"
  cp -r "$here" "$copy/dv/fec/formal/"
  sed -i "$edit" "$copy/$file"
  if cmp -s "$root/$file" "$copy/$file"; then
    echo "  $name: the edit did not apply to $file"
    missed=$((missed + 1))
    continue
  fi
  (cd "$copy/dv/fec/formal/kes" && "$sby" -f -d "$copy/run" kes.sby "$task") > "$copy.log" 2>&1
  status=$(awk 'NR == 1 { print $1 }' "$copy/run/status" 2> /dev/null)
  if [ "$status" = FAIL ]; then
    failed=$(sed -n 's/.*Assert failed in kes_formal: \([a-z_]*\).*/\1/p' "$copy/run/logfile.txt" |
      sort -u | tr '\n' ' ')
    echo "  $name: caught by $task (${failed% })"
  else
    echo "  $name: NOT caught by $task (${status:-no result}), see $copy.log"
    missed=$((missed + 1))
  fi
done

echo "faults: ${#faults[@]} planted, $missed not caught"
[ "$missed" -eq 0 ]
