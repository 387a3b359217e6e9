#!/usr/bin/env python3
# ============================================================================
# check_layout.py
# Pass or fail of a routed layout from its reports
# ============================================================================

import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SECTIONS = ("cells", "routing", "slack", "end")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    slacks = {}
    seen = []
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        where = f"{path}:{number}"
        if words[0] == "section" and len(words) == 2 and words[1] in SECTIONS:
            section = words[1]
            seen.append(section)
        elif section in ("cells", "routing") and len(words) == 2:
            try:
                figures[words[0]] = float(words[1])
            except ValueError:
                raise ReportError(f"{where}: cannot parse '{line}'")
        elif section == "slack" and words[0] == "slack_ps" and len(words) in (4, 5):
            corner, delay, value = words[1:4]
            if corner not in CORNERS or delay not in ("max", "min"):
                raise ReportError(f"{where}: cannot parse '{line}'")
            if value == "none":
                raise ReportError(f"{where}: no timed path at {corner} {delay}")
            try:
                slacks[(corner, delay)] = (float(value), words[4] if len(words) == 5 else "")
            except ValueError:
                raise ReportError(f"{where}: cannot parse '{line}'")
        else:
            raise ReportError(f"{where}: cannot parse '{line}'")
    if tuple(seen) != SECTIONS:
        raise ReportError(f"{path}: sections {seen}, expected {list(SECTIONS)}")
    needed = ("cells", "macros", "cell_area_um2", "core_area_um2", "utilization_percent",
              "signal_nets", "unrouted_nets")
    for name in needed:
        if name not in figures:
            raise ReportError(f"{path}: no figure {name}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slacks:
                raise ReportError(f"{path}: no {delay} slack at {corner}")
    return figures, slacks


# The router writes one record for each violation, which begins with its type.
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox\s*=|comment:)")


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if line.strip().startswith("violation type:"):
            count += 1
    return count


# The router's last count of the route, which the report may hold only a
# sample of.
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")


def route_violations(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    counts = VIOLATIONS.findall(path.read_text(errors="replace"))
    if not counts:
        raise ReportError(f"{path}: no count of violations")
    return int(counts[-1])


ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


def flow_seconds(log_dir, stages):
    total = 0.0
    for stage in stages:
        path = log_dir / f"{stage}.log"
        if not path.is_file():
            raise ReportError(f"{path}: missing")
        found = None
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                found = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        if found is None:
            raise ReportError(f"{path}: no elapsed time")
        total += found
    return total


STAGES = ("1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
          "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
          "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
          "5_3_fillcell", "6_1_fill", "6_1_merge", "6_report")


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py REPORTS_DIR LOG_DIR", file=sys.stderr)
        return 2
    reports = pathlib.Path(sys.argv[1])
    logs = pathlib.Path(sys.argv[2])
    try:
        figures, slacks = read_signoff(reports / "fr_signoff.rpt")
        drc_listed = count_drc(reports / "5_route_drc.rpt")
        drc = route_violations(logs / "5_2_route.log")
        seconds = flow_seconds(logs, STAGES)
    except ReportError as error:
        print(f"layout check: {error}")
        print("layout check: FAILED")
        return 1

    print(f"cells                 {figures['cells']:.0f} ({figures['macros']:.0f} macros)")
    print(f"cell area             {figures['cell_area_um2']:.1f} um2")
    print(f"core area             {figures['core_area_um2']:.1f} um2")
    print(f"utilization           {figures['utilization_percent']:.1f} %")
    print(f"signal nets           {figures['signal_nets']:.0f}")
    print(f"unrouted nets         {figures['unrouted_nets']:.0f}")
    print(f"router DRC violations {drc} ({drc_listed} in the report)")
    for corner in CORNERS:
        for delay, name in (("max", "setup"), ("min", "hold")):
            value, endpoint = slacks[(corner, delay)]
            print(f"worst {name:5} at {corner}   {value:8.1f} ps  {endpoint}")
    print(f"flow run time         {seconds / 60:.1f} min")

    misses = []
    if figures["unrouted_nets"] != 0:
        misses.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if drc != 0 or drc_listed != 0:
        misses.append(f"{max(drc, drc_listed)} DRC violations")
    for (corner, delay), (value, endpoint) in sorted(slacks.items()):
        if value < 0:
            misses.append(f"{'setup' if delay == 'max' else 'hold'} slack {value} ps at {corner}")
    for miss in misses:
        print(f"layout check: {miss}")
    print("layout check: " + ("FAILED" if misses else "passed"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
