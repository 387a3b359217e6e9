#!/usr/bin/env bash
# ============================================================================
# run_proofs.sh
# Runs every proof task side by side
# ============================================================================

# Usage: run_proofs.sh OUT_DIR JOBS TIME_LIMIT PROOF.sby...
# Each task runs in the folder of its file, from which its paths count. sby
# exits 0 for any status that a file expects, so only a PASS file in the
# folder of a task counts, and a task without one fails.

set -u

out=$1
jobs=$2
limit=$3
shift 3
sby=${SBY:-sby}

if [ $# -eq 0 ]; then
  echo "no proofs found" >&2
  exit 1
fi

mkdir -p "$out"
out=$(cd "$out" && pwd)

# ----------------------------------------------------------------------------
# Task list
# ----------------------------------------------------------------------------
entries=()
for proof in "$@"; do
  if ! tasks=$(cd "$(dirname "$proof")" && "$sby" --dumptasks "$(basename "$proof")"); then
    echo "$proof: tasks cannot be listed" >&2
    exit 1
  fi
  if [ -z "$tasks" ]; then
    entries+=("$proof:")
  else
    for task in $tasks; do
      entries+=("$proof:$task")
    done
  fi
done

# The tasks that took longest in the last run start first, so that the long
# ones overlap. Tasks without an earlier time keep their order behind them.
ordered=()
while read -r seconds index; do
  ordered+=("${entries[$index]}")
done < <(
  for index in "${!entries[@]}"; do
    entry=${entries[$index]}
    proof=${entry%%:*}
    task=${entry#*:}
    name=$(basename "$proof" .sby)
    folder=$out/$name${task:+_$task}
    seconds=$(sed -n 's/^Elapsed clock time.*(\([0-9]*\))$/\1/p' "$folder/PASS" 2> /dev/null)
    echo "${seconds:-0} $index"
  done | sort -k1,1nr -k2,2n
)

# ----------------------------------------------------------------------------
# Runs, up to JOBS at a time
# ----------------------------------------------------------------------------
start=$(date +%s)
running=0
for entry in "${ordered[@]}"; do
  proof=${entry%%:*}
  task=${entry#*:}
  name=$(basename "$proof" .sby)
  folder=$out/$name${task:+_$task}
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  rm -rf "$folder"
  (cd "$(dirname "$proof")" &&
    timeout "$limit" "$sby" -f -d "$folder" "$name.sby" $task) > "$folder.log" 2>&1 &
  running=$((running + 1))
done
wait
elapsed=$(($(date +%s) - start))

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
# A prove task passes only when both the base case and the induction pass, so
# its PASS is a complete proof. A bmc task is bounded by its depth.
passed=0
failed=0
for entry in "${entries[@]}"; do
  proof=${entry%%:*}
  task=${entry#*:}
  name=$(basename "$proof" .sby)
  label=$name${task:+_$task}
  folder=$out/$label
  mode=$(awk '$1 == "mode" { print $2 }' "$folder/config.sby" 2> /dev/null)
  depth=$(awk '$1 == "depth" { print $2 }' "$folder/config.sby" 2> /dev/null)
  if [ -f "$folder/PASS" ]; then
    seconds=$(sed -n 's/^Elapsed clock time.*(\([0-9]*\))$/\1/p' "$folder/PASS")
    case $mode in
      prove)
        if grep -q "successful proof by k-induction" "$folder/PASS"; then
          result="complete, k-induction at depth $depth"
        else
          result="complete"
        fi
        ;;
      bmc) result="bounded, depth $depth" ;;
      cover) result="every cover reached within depth $depth" ;;
      *) result="passed in mode $mode" ;;
    esac
    passed=$((passed + 1))
  else
    seconds=-
    status=$(awk 'NR == 1 { print $1 }' "$folder/status" 2> /dev/null)
    result="FAILED (${status:-no result}), see $folder.log"
    failed=$((failed + 1))
  fi
  printf '  %-26s %-44s %5s s\n' "$label" "$result" "$seconds"
done

echo "formal: ${#entries[@]} tasks in $elapsed s with up to $jobs at a time"
echo "formal: $passed tasks passed, $failed failed"
[ "$failed" -eq 0 ]
