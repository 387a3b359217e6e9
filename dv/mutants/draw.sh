#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Draws the mutant lines from the candidate pools
# ============================================================================

set -euo pipefail

cd "$(dirname "$0")/../.."

SEED=${1:-53125}
COUNT=${2:-15}

# A seeded AES stream, because shuf reads a repeated short seed such as the
# output of yes as nearly constant and then draws from the head of the list.
seeded_bytes() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"$SEED" -nosalt < /dev/zero 2> /dev/null
}

candidates=$(python3 dv/mutants/candidates.py rtl/*.sv)

for pool in control datapath; do
  echo "$candidates" | awk -F'\t' -v pool=$pool '$2 == pool' |
    shuf -n "$COUNT" --random-source=<(seeded_bytes)
done
