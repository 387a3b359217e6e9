#!/usr/bin/env python3
# ============================================================================
# share_init.py
# Constrains, shares and joins the checks of a miter
# ============================================================================

import argparse
import os
import re

CELL = re.compile(r"^\s*cell (\$\S+) (\S+)$")
WIRE = re.compile(r"^\s*wire (?:width (\d+) )?(?:\S+ \d+ )?(\S+)$")
WIDTH = re.compile(r"^\s*parameter \\WIDTH (\d+)$")
OUTPUT = re.compile(r"^\s*connect \\Q (.+)$")

# Flops without an asynchronous reset. The output of a flop with one shows its
# reset value while the reset is asserted at the first step, so a constraint
# on it would contradict a changed reset value and pass the proof vacuously.
FLIP_FLOPS = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce")

# Output ports of the cells that a proof meets
OUTPUTS = ("Y", "Q", "RD_DATA")

# A miter names the copies gold.X and gate.X, and equiv_make X_gold and X_gate
SIDES = (("\\gold.", "\\gate."), ("_gold", "_gate"))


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


def twin_of(name):
    for gold, gate in SIDES:
        if gold in name and (gold.startswith("\\") or name.endswith(gold)):
            return name[::-1].replace(gold[::-1], gate[::-1], 1)[::-1]
    return None


def check(number, width, first, second, enable):
    return [f"  wire $share_init_equal_{number}\n",
            f"  cell $eqx $share_init_compare_{number}\n",
            "    parameter \\A_SIGNED 0\n",
            "    parameter \\B_SIGNED 0\n",
            f"    parameter \\A_WIDTH {width}\n",
            f"    parameter \\B_WIDTH {width}\n",
            "    parameter \\Y_WIDTH 1\n",
            f"    connect \\A {first}\n",
            f"    connect \\B {second}\n",
            f"    connect \\Y $share_init_equal_{number}\n",
            "  end\n",
            f"  cell {'$assume' if enable == '$share_init_first' else '$assert'} "
            f"$share_init_check_{number}\n",
            f"    connect \\A $share_init_equal_{number}\n",
            f"    connect \\EN {enable}\n",
            "  end\n"]


def merge_asserts(lines, start, end):
    """Replaces the assertions of the top module by one of their conjunction.

    The proof engine then looks for one invariant of all of them, where it
    would otherwise take each assertion in turn.
    """
    kept = []
    conditions = []
    index = start
    while index < end:
        line = lines[index]
        if line.startswith("  cell $assert "):
            block = []
            while lines[index].strip() != "end":
                block.append(lines[index])
                index += 1
            index += 1
            while kept and kept[-1].startswith("  attribute "):
                kept.pop()
            ports = dict(re.match(r"^\s*connect \\(\w+) (.+)$", text).groups()
                         for text in block if text.strip().startswith("connect"))
            conditions.append((ports["A"], ports["EN"]))
            continue
        kept.append(line)
        index += 1
    text = []
    for number, (condition, enable) in enumerate(conditions):
        text += [f"  wire $share_init_off_{number}\n",
                 f"  wire $share_init_holds_{number}\n",
                 f"  cell $logic_not $share_init_not_{number}\n",
                 "    parameter \\A_SIGNED 0\n",
                 "    parameter \\A_WIDTH 1\n",
                 "    parameter \\Y_WIDTH 1\n",
                 f"    connect \\A {enable}\n",
                 f"    connect \\Y $share_init_off_{number}\n",
                 "  end\n",
                 f"  cell $logic_or $share_init_or_{number}\n",
                 "    parameter \\A_SIGNED 0\n",
                 "    parameter \\B_SIGNED 0\n",
                 "    parameter \\A_WIDTH 1\n",
                 "    parameter \\B_WIDTH 1\n",
                 "    parameter \\Y_WIDTH 1\n",
                 f"    connect \\A $share_init_off_{number}\n",
                 f"    connect \\B {condition}\n",
                 f"    connect \\Y $share_init_holds_{number}\n",
                 "  end\n"]
    if conditions:
        every = " ".join(f"$share_init_holds_{number}" for number in reversed(range(len(conditions))))
        text += ["  wire $share_init_all\n",
                 "  cell $reduce_and $share_init_and\n",
                 "    parameter \\A_SIGNED 0\n",
                 f"    parameter \\A_WIDTH {len(conditions)}\n",
                 "    parameter \\Y_WIDTH 1\n",
                 f"    connect \\A {{ {every} }}\n",
                 "    connect \\Y $share_init_all\n",
                 "  end\n",
                 "  cell $assert $share_init_assert\n",
                 "    connect \\A $share_init_all\n",
                 "    connect \\EN 1'1\n",
                 "  end\n"]
    return kept + text, len(conditions)


def share_matched(lines, start, end):
    """Lets both copies read the gold copy of every signal that equiv_make
    asserts equal, so that the logic behind it is shared.

    The first step at which a signal of the two copies differs is caught by
    its assertion, because both copies agree up to that step, so the proof
    holds for the unshared copies as well.
    """
    pairs = {}
    cell = None
    ports = {}
    for line in lines[start:end]:
        match = CELL.match(line)
        if match:
            cell, ports = match.groups(), {}
        elif cell and line.strip().startswith("connect"):
            port, signal = re.match(r"^\s*connect \\(\w+) (.+)$", line).groups()
            ports[port] = signal
        elif cell and line.strip() == "end":
            if cell[0] == "$eqx" and "equiv_make" in cell[1]:
                gold, gate = ports.get("A", ""), ports.get("B", "")
                if re.fullmatch(r"\\\S+_gold", gold) and gate == gold[:-5] + "_gate":
                    pairs[gate] = gold
            cell = None
    if not pairs:
        return 0
    names = "|".join(re.escape(gate) for gate in sorted(pairs, key=len, reverse=True))
    token = re.compile(f"(?<!\\S)({names})(?=\\s|$)")
    cell = None
    for index in range(start, end):
        line = lines[index]
        match = CELL.match(line)
        if match:
            cell = match.groups()
            continue
        if line.strip() == "end":
            cell = None
            continue
        if cell is None or (cell[0] == "$eqx" and "equiv_make" in cell[1]):
            continue
        match = re.match(r"^(\s*connect \\(\w+) )(.+)$", line)
        if match and match.group(2) not in OUTPUTS:
            lines[index] = match.group(1) + token.sub(lambda found: pairs[found.group(1)],
                                                      match.group(3)) + "\n"
    return len(pairs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("top")
    parser.add_argument("--rules", metavar="FILE",
                        help="lines SIGNAL=ENABLE, each asserting the two copies of SIGNAL "
                             "equal while ENABLE is set")
    arguments = parser.parse_args()
    arguments.when = []
    if arguments.rules and os.path.exists(arguments.rules):
        with open(arguments.rules, encoding="utf-8") as rules:
            arguments.when = [line.strip() for line in rules
                              if line.strip() and not line.startswith("#")]
    with open(arguments.source, encoding="utf-8") as design:
        lines = design.readlines()

    # Pairs by cell name
    found = flip_flops(lines)
    pairs = []
    for name, (width, gold) in sorted(found.items()):
        twin = found.get(twin_of(name) or "")
        if twin and twin[0] == width:
            pairs.append((width, gold, twin[1]))
    text = ["  wire $share_init_first\n",
            "  cell $initstate $share_init_state\n",
            "    connect \\Y $share_init_first\n",
            "  end\n"]
    for number, (width, gold, gate) in enumerate(pairs):
        text += check(number, width, gold, gate, "$share_init_first")

    # Outputs compared only while they are qualified
    widths = {}
    for line in lines:
        match = WIRE.match(line)
        if match:
            widths[match.group(2)] = int(match.group(1) or 1)
    for number, rule in enumerate(arguments.when, start=len(pairs)):
        signal, enable = rule.split("=")
        gold, gate, enable = f"\\{signal}_gold", f"\\{signal}_gate", f"\\{enable}"
        for wire in (gold, gate, enable):
            if wire not in widths:
                raise SystemExit(f"share_init: no wire {wire}")
        text += check(number, widths[gold], gold, gate, enable)

    # Constraints go at the end of the top module, and its assertions are
    # joined into one
    start = lines.index(f"module \\{arguments.top}\n")
    end = start + lines[start:].index("end\n")
    shared = share_matched(lines, start, end)
    body, joined = merge_asserts(lines[:end] + text, start, end + len(text))
    lines = body + lines[end:]
    with open(arguments.target, "w", encoding="utf-8") as design:
        design.writelines(lines)
    print(f"share_init: {len(pairs)} flops paired, {shared} signals shared, "
          f"{len(arguments.when)} qualified checks, {joined} assertions joined")


if __name__ == "__main__":
    main()
