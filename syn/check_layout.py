#!/usr/bin/env python3
# ============================================================================
# check_layout.py
# Pass or fail of a routed layout from its reports
# ============================================================================

import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SECTIONS = ("cells", "routing", "slack", "ports", "reset", "end")
PORT_SIDES = ("inputs", "outputs")


class ReportError(Exception):
    pass


def read_slack(where, line, words):
    """Slack and endpoint of a slack line's tail, which is a number and an
    endpoint, or none."""
    if words == ["none"]:
        return None
    if len(words) != 2:
        raise ReportError(f"{where}: cannot parse '{line}'")
    try:
        return float(words[0]), words[1]
    except ValueError:
        raise ReportError(f"{where}: cannot parse '{line}'")


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    slacks = {}
    port_slacks = {}
    clear_slacks = {}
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
        elif section == "slack" and words[0] == "slack_ps" and len(words) >= 4:
            corner, delay = words[1:3]
            if corner not in CORNERS or delay not in ("max", "min"):
                raise ReportError(f"{where}: cannot parse '{line}'")
            slack = read_slack(where, line, words[3:])
            if slack is None:
                raise ReportError(f"{where}: no timed path at {corner} {delay}")
            slacks[(corner, delay)] = slack
        elif section == "ports" and words[0] == "port_slack_ps" and len(words) >= 5:
            corner, delay, side = words[1:4]
            if corner not in CORNERS or delay not in ("max", "min") or side not in PORT_SIDES:
                raise ReportError(f"{where}: cannot parse '{line}'")
            port_slacks[(corner, delay, side)] = read_slack(where, line, words[4:])
        elif section == "reset" and words[0] in ("clear_arcs", "rst_n_paths") and len(words) == 2:
            try:
                figures[words[0]] = float(words[1])
            except ValueError:
                raise ReportError(f"{where}: cannot parse '{line}'")
        elif section == "reset" and words[0] == "clear_slack_ps" and len(words) >= 4:
            corner, delay = words[1:3]
            if corner not in CORNERS or delay not in ("max", "min"):
                raise ReportError(f"{where}: cannot parse '{line}'")
            clear_slacks[(corner, delay)] = read_slack(where, line, words[3:])
        else:
            raise ReportError(f"{where}: cannot parse '{line}'")
    if tuple(seen) != SECTIONS:
        raise ReportError(f"{path}: sections {seen}, expected {list(SECTIONS)}")
    needed = ("cells", "macros", "cell_area_um2", "core_area_um2", "utilization_percent",
              "signal_nets", "unrouted_nets", "clear_arcs", "rst_n_paths")
    for name in needed:
        if name not in figures:
            raise ReportError(f"{path}: no figure {name}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slacks:
                raise ReportError(f"{path}: no {delay} slack at {corner}")
            if (corner, delay) not in clear_slacks:
                raise ReportError(f"{path}: no {delay} slack through the clear arcs at {corner}")
            for side in PORT_SIDES:
                if (corner, delay, side) not in port_slacks:
                    raise ReportError(f"{path}: no {delay} slack of the {side} at {corner}")
    return figures, slacks, port_slacks, clear_slacks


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


def shown(slack):
    return "    none" if slack is None else f"{slack[0]:8.1f} ps  {slack[1]}"


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py REPORTS_DIR LOG_DIR", file=sys.stderr)
        return 2
    reports = pathlib.Path(sys.argv[1])
    logs = pathlib.Path(sys.argv[2])
    try:
        figures, slacks, port_slacks, clear_slacks = read_signoff(reports / "fr_signoff.rpt")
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
    for corner in CORNERS:
        for delay, name in (("max", "setup"), ("min", "hold")):
            for side in PORT_SIDES:
                print(f"{side:7} {name:5} at {corner} {shown(port_slacks[(corner, delay, side)])}")
    print(f"clear arcs followed   {'yes' if figures['clear_arcs'] == 1 else 'no'}")
    print(f"rst_n timed paths     {figures['rst_n_paths']:.0f}")
    for corner in CORNERS:
        for delay, name in (("max", "setup"), ("min", "hold")):
            print(f"reset {name:5} at {corner}   {shown(clear_slacks[(corner, delay)])}")
    print(f"flow run time         {seconds / 60:.1f} min")

    misses = []
    if figures["unrouted_nets"] != 0:
        misses.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if drc != 0 or drc_listed != 0:
        misses.append(f"{max(drc, drc_listed)} DRC violations")
    for (corner, delay), (value, endpoint) in sorted(slacks.items()):
        if value < 0:
            misses.append(f"{'setup' if delay == 'max' else 'hold'} slack {value} ps at {corner}")
    for (corner, delay, side), slack in sorted(port_slacks.items()):
        check = f"{'setup' if delay == 'max' else 'hold'} of the {side} at {corner}"
        if slack is None:
            misses.append(f"no timed path for the {check}")
        elif slack[0] < 0:
            misses.append(f"{check}: slack {slack[0]} ps")
    if figures["clear_arcs"] != 1:
        misses.append("the timer did not follow the clear arcs")
    if figures["rst_n_paths"] != 0:
        misses.append(f"{figures['rst_n_paths']:.0f} timed paths from rst_n")
    for (corner, delay), slack in sorted(clear_slacks.items()):
        check = f"{'setup' if delay == 'max' else 'hold'} through the datapath reset at {corner}"
        if slack is None:
            misses.append(f"no timed path for the {check}")
        elif slack[0] < 0:
            misses.append(f"{check}: slack {slack[0]} ps")
    for miss in misses:
        print(f"layout check: {miss}")
    print("layout check: " + ("FAILED" if misses else "passed"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
