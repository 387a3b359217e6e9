#!/usr/bin/env python3
# ============================================================================
# share_init.py
# Starts both copies of a miter in one state
# ============================================================================

import re
import sys

CELL = re.compile(r"^\s*cell (\$\S+) (\S+)$")
WIDTH = re.compile(r"^\s*parameter \\WIDTH (\d+)$")
OUTPUT = re.compile(r"^\s*connect \\Q (.+)$")
# Flops without an asynchronous reset. The output of a flop with one shows its
# reset value while the reset is asserted at the first step, so a constraint
# on it would contradict a changed reset value and pass the proof vacuously.
FLIP_FLOPS = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce")


def flip_flops(lines):
    """Returns the width and output of every flop, by cell name."""
    found = {}
    name = None
    for line in lines:
        match = CELL.match(line)
        if match:
            name = match.group(2) if match.group(1) in FLIP_FLOPS else None
            width = output = None
            continue
        if name is None:
            continue
        match = WIDTH.match(line)
        if match:
            width = int(match.group(1))
        match = OUTPUT.match(line)
        if match:
            output = match.group(1)
        if line.strip() == "end":
            if width is not None and output is not None:
                found[name] = (width, output)
            name = None
    return found


def constraints(pairs):
    text = ["  wire $share_init_first\n",
            "  cell $initstate $share_init_state\n",
            "    connect \\Y $share_init_first\n",
            "  end\n"]
    for number, (width, gold, gate) in enumerate(pairs):
        text += [f"  wire $share_init_equal_{number}\n",
                 f"  cell $eqx $share_init_compare_{number}\n",
                 "    parameter \\A_SIGNED 0\n",
                 "    parameter \\B_SIGNED 0\n",
                 f"    parameter \\A_WIDTH {width}\n",
                 f"    parameter \\B_WIDTH {width}\n",
                 "    parameter \\Y_WIDTH 1\n",
                 f"    connect \\A {gold}\n",
                 f"    connect \\B {gate}\n",
                 f"    connect \\Y $share_init_equal_{number}\n",
                 "  end\n",
                 f"  cell $assume $share_init_assume_{number}\n",
                 f"    connect \\A $share_init_equal_{number}\n",
                 "    connect \\EN $share_init_first\n",
                 "  end\n"]
    return text


def main():
    source, target, top = sys.argv[1:4]
    with open(source, encoding="utf-8") as design:
        lines = design.readlines()

    # Pairs by cell name
    found = flip_flops(lines)
    pairs = []
    for name, (width, gold) in sorted(found.items()):
        if ".\\gold." not in name:
            continue
        twin = found.get(name.replace(".\\gold.", ".\\gate.", 1))
        if twin and twin[0] == width:
            pairs.append((width, gold, twin[1]))

    # Constraints go at the end of the top module
    start = lines.index(f"module \\{top}\n")
    end = start + lines[start:].index("end\n")
    lines[end:end] = constraints(pairs)
    with open(target, "w", encoding="utf-8") as design:
        design.writelines(lines)
    unpaired = sum(1 for name in found if ".\\gate." in name) - len(pairs)
    print(f"share_init: {len(pairs)} flops paired, {unpaired} of the mutant left free")


if __name__ == "__main__":
    main()
