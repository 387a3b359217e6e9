#!/usr/bin/env python3
# ============================================================================
# fr_cover_report.py
# Line, branch and cover point report of merged coverage
# ============================================================================
"""Usage: fr_cover_report.py [--files GLOB] [--points PREFIX] MERGED RESULTS DATA_DIR EXCLUSIONS
BUILDS RTL_LIST..

--files keeps the RTL files that match GLOB, and each of them must then have
data unless an exclusion takes the whole file. --points names the folder of the
cover points (dv/cover/ by default).
"""

import fnmatch
import os
import re
import sys

BAR = 90.0
BRANCHES = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

arguments, options = sys.argv[1:], {"--files": None, "--points": "dv/cover/"}
while arguments and arguments[0] in options:
    options[arguments[0]], arguments = arguments[1], arguments[2:]
merged, results, data_dir, exclusions, builds = arguments[:5]
builds, rtl_lists, errors = builds.split(), arguments[5:], []

# A run's data file is its label with / and : as _, and the run belongs to the
# build whose name begins that file name (unit_slip16 for unit/slip16:1).
# Every passed run of a measured build must have left its data, and every
# measured build must have such a run.
measured = set()
for label, result in (line.split()[:2] for line in open(results) if line.strip()):
    stem = label.replace("/", "_").replace(":", "_")
    build = next((b for b in builds if stem == b or stem.startswith(b + "_")), None)
    if build and result == "pass":
        if os.path.exists(os.path.join(data_dir, stem + ".dat")):
            measured.add(build)
        else:
            errors.append(f"no coverage data from {label}")
errors += [f"no passed run of {build} left coverage data" for build in builds if build not in measured]

# RTL files of both builds
rtl = sorted({line.strip() for name in rtl_lists for line in open(name)
              if line.strip().endswith(".sv")})
if options["--files"]:
    rtl = fnmatch.filter(rtl, options["--files"])

# Exclusions, one a line: FILE_GLOB | LINE_TEXT | REASON. The text must match
# exactly one line of each file, except `ifndef SYNTHESIS, which takes every
# such region. A match that opens a region excludes the region to its end.
REGIONS = {"`ifndef SYNTHESIS": "`endif", "function ": "endfunction", "module ": "endmodule",
           "package ": "endpackage"}
excluded, whole = {name: set() for name in rtl}, set()
for number, entry in enumerate(open(exclusions), 1):
    if not entry.strip() or entry.startswith("#"):
        continue
    parts = [part.strip() for part in entry.split("|")]
    if len(parts) != 3 or not parts[2]:
        errors.append(f"{exclusions}:{number}: unparsed exclusion")
        continue
    if not fnmatch.filter(rtl, parts[0]):
        errors.append(f"{exclusions}:{number}: {parts[0]} names no RTL file")
    for name in fnmatch.filter(rtl, parts[0]):
        lines = open(name).read().splitlines()
        hits = [i for i, text in enumerate(lines, 1) if parts[1] in text]
        if len(hits) != 1 and parts[1] != "`ifndef SYNTHESIS":
            errors.append(f"{exclusions}:{number}: matches {len(hits)} lines of {name}")
            continue
        for first in hits:
            end = next((e for s, e in REGIONS.items() if s in lines[first - 1]), None)
            last = first if end is None else next(
                i for i in range(first, len(lines) + 1) if end in lines[i - 1])
            excluded[name].update(range(first, last + 1))
            if end in ("endmodule", "endpackage"):
                whole.add(name)

# Points of the merged data, keyed without the hierarchy so that every build
# and instance of one source point counts once
point_re = re.compile(r"^C '(.*)' (\d+)$")
lines_hit, branches, covers = {}, {}, {}
for text in open(merged):
    if text.startswith("#"):
        continue
    match = point_re.match(text.rstrip("\n"))
    if not match:
        errors.append(f"unparsed line in {merged}: {text.strip()[:60]}")
        continue
    fields = {}
    for field in match.group(1).split("\001"):
        key, _, value = field.partition("\002")
        fields[key] = value
    count = int(match.group(2))
    name, kind, comment = fields["f"], fields["t"], fields["o"]
    if kind not in ("user", "line", "branch"):
        errors.append(f"unknown point type {kind} at {name}:{fields['l']}")
    elif kind == "user" and name.startswith(options["--points"]):
        covers[comment] = covers.get(comment, 0) + count
    elif kind != "user" and name in excluded:
        first = int(fields["l"])
        spans = [range(int(a), int(b or a) + 1)
                 for a, _, b in (s.partition("-") for s in fields.get("S", str(first)).split(","))]
        for line in (n for span in spans for n in span if n not in excluded[name]):
            lines_hit[(name, line)] = lines_hit.get((name, line), False) or count > 0
        if comment in BRANCHES and first not in excluded[name]:
            key = (name, first, fields["n"], comment)
            branches[key] = branches.get(key, False) or count > 0
        elif comment not in BRANCHES and comment != "block":
            errors.append(f"unknown point {comment} at {name}:{first}")

# Per-file figures
# A file with no points (declarations or instances only) has no figure
def figure(points, name):
    hit = [v for k, v in points.items() if name == "total" or k[0] == name]
    if not hit:
        return f"{'-':>20}", False
    share = 100.0 * sum(hit) / len(hit)
    return f"{sum(hit):7}/{len(hit):<5} {share:6.1f}%", share < BAR

print(f"Coverage of rtl/, merged over {' '.join(builds)}")
print(f"{'file':28} {'lines':>20} {'branches':>20}")
for name in rtl + ["total"]:
    (line, line_low), (branch, branch_low) = figure(lines_hit, name), figure(branches, name)
    print(f"{name:28} {line} {branch}")
    if line_low or branch_low:
        errors.append(f"{name} below {BAR:.0f}%")
    if (options["--files"] and name not in whole | {"total"} and
            not any(k[0] == name for k in lines_hit)):
        errors.append(f"{name} has no coverage data")

missed = sorted({f"{k[0]}:{k[1]}" for k, v in lines_hit.items() if not v} |
                {f"{k[0]}:{k[1]} {k[3]}" for k, v in branches.items() if not v})
print(f"\nMissed lines and branches" + "".join(f"\n  {m}" for m in missed))

print(f"\nCover points")
for comment in sorted(covers):
    print(f"{comment:36} {covers[comment]:10}")
    if covers[comment] == 0:
        errors.append(f"cover point {comment} has no hit")
if not covers:
    errors.append("no cover points in the data")
print(f"{len(covers)} cover points, {sum(1 for c in covers.values() if c == 0)} without a hit")

for error in errors:
    print(f"error: {error}")
sys.exit(1 if errors else 0)
