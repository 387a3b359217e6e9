#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Shares the FEC mutant lines among its units and draws them
# ============================================================================

set -euo pipefail

cd "$(dirname "$0")/../../.."

SHARES_ONLY=0
if [ "${1:-}" = --shares ]; then
  SHARES_ONLY=1
  shift
fi
SEED=${1:-544514}
TOTAL=30
CONTROL=15
LIST=rtl/fr_fec_top_4.f

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# Patterns are matched against the file name without its folder and suffix.
# Every FEC file of the draw must match exactly one unit.
UNITS="
lock        fr_fec_lock fr_fec_lock_*
deskew      fr_fec_deskew fr_fec_deskew_* fr_fec_align_*
gearbox     fr_fec_gearbox fr_fec_gearbox_*
syndrome    fr_fec_syndrome
kes         fr_fec_kes fr_fec_kes_*
chien       fr_fec_chien fr_fec_chien_*
correct     fr_fec_correct fr_fec_correct_*
registers   fr_fec_regs fr_fec_regs_* fr_fec_counters
top         fr_fec_top fr_fec_pkg
"

# The files of the product build, or every FEC file while that list is missing
if [ -f "$LIST" ]; then
  files=$(grep -o '^rtl/fr_fec_[A-Za-z0-9_]*\.sv' "$LIST" | sort -u)
else
  files=$(ls rtl/fr_fec_*.sv | sort)
fi
if [ -z "$files" ]; then
  echo "error: no FEC files to draw from" >&2
  exit 1
fi

unit_of() {
  local name=$1 unit patterns pattern
  while read -r unit patterns; do
    [ -n "$unit" ] || continue
    set -f
    for pattern in $patterns; do
      case $name in
        $pattern) echo "$unit"; break ;;
      esac
    done
    set +f
  done <<< "$UNITS"
}

placed=$(mktemp)
pool=$(mktemp)
trap 'rm -f "$placed" "$pool"' EXIT

for path in $files; do
  unit=$(unit_of "$(basename "$path" .sv)")
  if [ "$(echo "$unit" | grep -c .)" -ne 1 ]; then
    echo "error: $path is not in exactly one unit" >&2
    exit 1
  fi
  echo "$path $unit" >> "$placed"
done

# ----------------------------------------------------------------------------
# Candidates
# ----------------------------------------------------------------------------
# The receiver's candidate lines and pools, with the control words matched
# against whole parts of the assigned name (split at underscores and dots) and
# the FEC's own words added. A part is taken when it begins with a word, so a
# register named first_ is not taken for a reset. An assignment keeps the
# control pool in the reset branch of a flop. Each output line is unit, pool,
# file:line and text.
python3 dv/mutants/candidates.py $files | python3 -c '
import re
import sys

WORDS = ("valid", "enable", "ready", "mask", "state", "pending", "running", "busy", "lock",
         "gear", "count", "slot", "select", "address", "bank", "hit", "request", "reset",
         "rst", "clear", "start", "apply", "slip", "event", "accept", "mode",
         "last", "discard", "search", "aligned", "marker", "tag", "pointer", "turn", "step",
         "done", "load", "take", "finish", "active", "swap", "correct", "uncorrect", "indicate",
         "index", "loss", "overflow", "flag", "snapshot", "strobe")
ASSIGNMENT = re.compile(r"^(?:assign\s+)?([A-Za-z_]\w*(?:\s*\[[^;]*?\]|\.[A-Za-z_]\w*)*)"
                        r"\s*(?:<=|=|\|=|&=|\^=|\+=|-=)(?!=)")
SELECT = re.compile(r"\[[^\[\]]*\]")
RESET = re.compile(r"^\s*if\s*\(\s*!\s*\w*rst_n\w*\s*\)")

def control_name(name):
    while SELECT.search(name):
        name = SELECT.sub("", name)
    parts = re.split(r"[_.\s]+", name.lower())
    return any(part.startswith(word) for part in parts for word in WORDS)

def reset_lines(path):
    lines = open(path).read().split("\n")
    inside, indent = set(), None
    for number, line in enumerate(lines, start=1):
        depth = len(line) - len(line.lstrip())
        if indent is not None and line.strip() and depth <= indent:
            indent = None
        if indent is not None:
            inside.add(number)
        if RESET.match(line):
            indent = depth
    return inside

unit = dict(line.split() for line in open(sys.argv[1]))
resets = {path: reset_lines(path) for path in unit}
for line in sys.stdin:
    place, pool, text = line.rstrip("\n").split("\t", 2)
    path, number = place.split(":")
    match = ASSIGNMENT.match(text)
    if match and int(number) not in resets[path]:
        pool = "control" if control_name(match.group(1)) else "datapath"
    print(unit[path], pool, place, text, sep="\t")
' "$placed" > "$pool"

# ----------------------------------------------------------------------------
# Shares
# ----------------------------------------------------------------------------
# Largest remainder with a floor of one for each unit, then the control lines
# of each share scaled to the control total. Ties go to the larger unit and
# then to the unit listed first. A unit without files gets no share. Each
# output line is unit, size, control and datapath candidates, and control and
# datapath shares.
shares=$(python3 -c '
import sys
from fractions import Fraction
from math import floor

total, control_total = int(sys.argv[2]), int(sys.argv[3])
units = sys.argv[4:]
pools = {unit: {"control": 0, "datapath": 0} for unit in units}
for line in open(sys.argv[1]):
    unit, pool = line.split("\t")[:2]
    pools[unit][pool] += 1
units = [unit for unit in units if sum(pools[unit].values())]
size = {unit: pools[unit]["control"] + pools[unit]["datapath"] for unit in units}
order = {unit: index for index, unit in enumerate(units)}

def rank(unit, remainder):
    return (-remainder, -size[unit], order[unit])

def complete(counts, quota, left, open_units, what):
    if left < 0 or left > len(open_units):
        sys.exit(f"error: the {what} cannot be fitted to the total")
    for unit in sorted(open_units, key=lambda unit: rank(unit, quota[unit] - counts[unit]))[:left]:
        counts[unit] += 1

# Unit shares
quota = {unit: Fraction(total * size[unit], sum(size.values())) for unit in units}
share = {unit: max(1, floor(quota[unit])) for unit in units}
complete(share, quota, total - sum(share.values()),
         [unit for unit in units if floor(quota[unit]) > 0], "shares")

# Control lines of each share
raw = {unit: Fraction(share[unit] * pools[unit]["control"], size[unit]) for unit in units}
scaled = {unit: raw[unit] * control_total / sum(raw.values()) for unit in units}
low = {unit: max(0, share[unit] - pools[unit]["datapath"]) for unit in units}
high = {unit: min(share[unit], pools[unit]["control"]) for unit in units}
control = {unit: min(high[unit], max(low[unit], floor(scaled[unit]))) for unit in units}
complete(control, scaled, control_total - sum(control.values()),
         [unit for unit in units if control[unit] < high[unit]], "control lines")

for unit in units:
    print(unit, size[unit], pools[unit]["control"], pools[unit]["datapath"], control[unit],
          share[unit] - control[unit])
' "$pool" "$TOTAL" "$CONTROL" $(echo "$UNITS" | awk 'NF { print $1 }'))

if [ "$SHARES_ONLY" -eq 1 ]; then
  echo "$shares"
  exit 0
fi

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
# Each unit and pool reads its own AES stream, keyed by the seed, the unit and
# the pool, because shuf takes a short repeated source as nearly constant.
seeded_bytes() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"$SEED:fec:$1:$2" -nosalt < /dev/zero 2> /dev/null
}

commit=$(git rev-parse --short HEAD 2> /dev/null || echo unknown)
if ! git diff --quiet HEAD -- $files 2> /dev/null; then
  commit="$commit with local changes"
fi

echo "# Written by dv/fec/mutants/draw.sh $SEED on the RTL of commit $commit"
echo "# Files: $(echo $files | sed 's#rtl/##g')"
echo "# unit size control datapath control_share datapath_share"
echo "$shares" | sed 's/^/# /'

while read -r unit size control_size datapath_size control datapath; do
  for kind in control datapath; do
    count=$([ "$kind" = control ] && echo "$control" || echo "$datapath")
    if [ "$count" -eq 0 ]; then
      continue
    fi
    awk -F'\t' -v unit="$unit" -v kind="$kind" '$1 == unit && $2 == kind' "$pool" |
      shuf -n "$count" --random-source=<(seeded_bytes "$unit" "$kind")
  done
done <<< "$shares"
