#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Shares the mutant lines among the units and draws them
# ============================================================================

set -euo pipefail

cd "$(dirname "$0")/../.."

SHARES_ONLY=0
if [ "${1:-}" = --shares ]; then
  SHARES_ONLY=1
  shift
fi
SEED=${1:-41504}
TOTAL=30
CONTROL=15

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# Every file of rtl/*.sv must sit in exactly one unit.
UNITS="
ingress     fr_ingress fr_ingress_trim fr_ingress_align
ffe         fr_ffe
dfe         fr_dfe fr_dfe_resolver
mlse        fr_mlse fr_mlse_block fr_mlse_acs fr_mlse_line
detect      fr_detect fr_word_delay fr_ram_1r1w
decode      fr_decode
monitor     fr_prbs_check fr_prbs_sum fr_counters
registers   fr_regs fr_regs_file fr_regs_pkg
cdr         fr_cdr fr_cdr_detector fr_cdr_loop fr_cdr_tracker
adaptation  fr_adapt
histogram   fr_hist
top         fr_top fr_reset_sync fr_pkg fr_delay
"

unit_of() {
  echo "$UNITS" | awk -v name="$1" '{ for (i = 2; i <= NF; i++) if ($i == name) print $1 }'
}

for path in rtl/*.sv; do
  name=$(basename "$path" .sv)
  if [ "$(unit_of "$name" | wc -l)" -ne 1 ]; then
    echo "error: $path is not in exactly one unit" >&2
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Candidates by unit
# ----------------------------------------------------------------------------
# Each line is unit, pool, file:line and text.
candidates=$(python3 dv/mutants/candidates.py rtl/*.sv |
  UNITS="$UNITS" awk -F'\t' -v OFS='\t' '
    BEGIN {
      count = split(ENVIRON["UNITS"], rows, "\n")
      for (row = 1; row <= count; row++) {
        fields = split(rows[row], names, " ")
        for (i = 2; i <= fields; i++) unit["rtl/" names[i] ".sv"] = names[1]
      }
    }
    {
      split($1, place, ":")
      pool = $2
      $2 = $1
      $1 = pool
      print unit[place[1]], $0
    }')

# ----------------------------------------------------------------------------
# Shares
# ----------------------------------------------------------------------------
# Largest remainder with a floor of one, for the share of each unit and then
# for its control lines (see the rule in doc/mutants.rst). Each output line is
# unit, size, control candidates, datapath candidates, control share and
# datapath share.
shares=$(echo "$candidates" | python3 -c '
import sys
from fractions import Fraction
from math import floor

total, control_total = int(sys.argv[1]), int(sys.argv[2])
units = sys.argv[3:]
pools = {unit: {"control": 0, "datapath": 0} for unit in units}
for line in sys.stdin:
    unit, pool = line.split("\t")[:2]
    pools[unit][pool] += 1
size = {unit: pools[unit]["control"] + pools[unit]["datapath"] for unit in units}
order = {unit: index for index, unit in enumerate(units)}

def rank(unit, remainder):
    return (-remainder, -size[unit], order[unit])

# Unit shares
all_lines = sum(size.values())
quota = {unit: Fraction(total * size[unit], all_lines) for unit in units}
share = {unit: max(1, floor(quota[unit])) for unit in units}
raised = {unit for unit in units if floor(quota[unit]) == 0}
left = total - sum(share.values())
open_units = sorted((unit for unit in units if unit not in raised),
                    key=lambda unit: rank(unit, quota[unit] - floor(quota[unit])))
if left < 0 or left > len(open_units):
    sys.exit("error: the shares cannot be fitted to the total")
for unit in open_units[:left]:
    share[unit] += 1

# Control lines of each share, with the quotas scaled to the control total
raw = {unit: Fraction(share[unit] * pools[unit]["control"], size[unit]) for unit in units}
scaled = {unit: raw[unit] * control_total / sum(raw.values()) for unit in units}
low = {unit: max(0, share[unit] - pools[unit]["datapath"]) for unit in units}
high = {unit: min(share[unit], pools[unit]["control"]) for unit in units}
control = {unit: min(high[unit], max(low[unit], floor(scaled[unit]))) for unit in units}
left = control_total - sum(control.values())
open_units = sorted((unit for unit in units if control[unit] < high[unit]),
                    key=lambda unit: rank(unit, scaled[unit] - control[unit]))
if left < 0 or left > len(open_units):
    sys.exit("error: the control lines cannot be fitted to the total")
for unit in open_units[:left]:
    control[unit] += 1

for unit in units:
    print(unit, size[unit], pools[unit]["control"], pools[unit]["datapath"], control[unit],
          share[unit] - control[unit])
' "$TOTAL" "$CONTROL" $(echo "$UNITS" | awk '{ print $1 }'))

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
# Each unit and pool reads its own AES stream, seeded by the seed, the unit
# and the pool. shuf reads a repeated short pattern such as the output of yes
# as nearly constant and would then draw from the head of the list.
seeded_bytes() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"$SEED:$1:$2" -nosalt < /dev/zero 2> /dev/null
}

if [ "$SHARES_ONLY" -eq 1 ]; then
  echo "$shares"
  exit 0
fi

commit=$(git rev-parse --short HEAD 2> /dev/null || echo unknown)
if ! git diff --quiet HEAD -- rtl 2> /dev/null; then
  commit="$commit with local changes"
fi

echo "# Written by dv/mutants/draw.sh $SEED on the RTL of commit $commit"
echo "# unit size control datapath control_share datapath_share"
echo "$shares" | sed 's/^/# /'

while read -r unit size control_size datapath_size control datapath; do
  for pool in control datapath; do
    count=$([ "$pool" = control ] && echo "$control" || echo "$datapath")
    if [ "$count" -eq 0 ]; then
      continue
    fi
    echo "$candidates" | awk -F'\t' -v unit="$unit" -v pool="$pool" '$1 == unit && $2 == pool' |
      shuf -n "$count" --random-source=<(seeded_bytes "$unit" "$pool")
  done
done <<< "$shares"
