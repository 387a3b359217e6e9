#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Shares the mutant lines of a unit table and draws them
# ============================================================================

set -euo pipefail

cd "$(dirname "$0")/../.."

SHARES_ONLY=0
if [ "${1:-}" = --shares ]; then
  SHARES_ONLY=1
  shift
fi
if [ $# -ne 2 ] || [ ! -f "$1" ]; then
  echo "usage: dv/mutants/draw.sh [--shares] UNIT_TABLE SEED" >&2
  exit 1
fi
TABLE=$1
SEED=$2
TOTAL=30
CONTROL=15

# ----------------------------------------------------------------------------
# Unit table
# ----------------------------------------------------------------------------
# A line "list FILE" names the file list of the draw, "files PATTERN" keeps
# the files of that list whose names match, "stream NAME" adds a name to the
# key of every random stream, and "words WORD.." gives the control words of
# the assigned names (see Candidates). Every other line that is not a comment
# is a unit and the patterns of its file names. Names are matched without
# folder and suffix.
setting() {
  awk -v name="$1" '$1 == name { for (i = 2; i <= NF; i++) print $i }' "$TABLE"
}

LIST=$(setting list)
FILES=$(setting files)
STREAM=$(setting stream)
WORDS=$(setting words | tr '\n' ' ')
UNITS=$(awk '!/^[ \t]*(#|$)/ && $1 !~ /^(list|files|stream|words)$/' "$TABLE")

if [ -z "$LIST" ] || [ ! -f "$LIST" ]; then
  echo "error: the unit table names no file list, or the list is missing" >&2
  exit 1
fi
files=$(grep -o '^rtl/[A-Za-z0-9_]*\.sv' "$LIST" | sort -u | while read -r path; do
  case $(basename "$path" .sv) in
    ${FILES:-*}) echo "$path" ;;
  esac
done)
if [ -z "$files" ] || [ -z "$UNITS" ]; then
  echo "error: no files or no units to draw from" >&2
  exit 1
fi

unit_of() {
  local name=$1 unit patterns pattern
  while read -r unit patterns; do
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
# The lines and pools of candidates.py. With control words, an assignment
# outside the reset branch of a flop is control when a part of its name
# (split at underscores and dots) begins with one of the words, so a register
# named first_ is not taken for a reset. Each output line is unit, pool,
# file:line and text.
python3 dv/mutants/candidates.py $files | python3 -c '
import re
import sys

WORDS = tuple(sys.argv[2:])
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
resets = {path: reset_lines(path) for path in unit} if WORDS else {}
for line in sys.stdin:
    place, pool, text = line.rstrip("\n").split("\t", 2)
    path, number = place.split(":")
    match = ASSIGNMENT.match(text) if WORDS else None
    if match and int(number) not in resets[path]:
        pool = "control" if control_name(match.group(1)) else "datapath"
    print(unit[path], pool, place, text, sep="\t")
' "$placed" $WORDS > "$pool"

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
' "$pool" "$TOTAL" "$CONTROL" $(echo "$UNITS" | awk '{ print $1 }'))

if [ "$SHARES_ONLY" -eq 1 ]; then
  echo "$shares"
  exit 0
fi

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
# Each unit and pool reads its own AES stream, keyed by the seed, the stream
# name of the table, the unit and the pool. shuf takes a short repeated source
# such as the output of yes as nearly constant and would then draw from the
# head of the list.
seeded_bytes() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"$SEED${STREAM:+:$STREAM}:$1:$2" -nosalt \
    < /dev/zero 2> /dev/null
}

commit=$(git rev-parse --short HEAD 2> /dev/null || echo unknown)
if [ "$commit" != unknown ] && ! git diff --quiet HEAD -- $files 2> /dev/null; then
  commit="$commit with local changes"
fi

echo "# Written by dv/mutants/draw.sh $TABLE $SEED on the RTL of commit $commit"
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
