#!/usr/bin/env python3
# ============================================================================
# candidates.py
# Lists the RTL lines that a mutant may fault
# ============================================================================

import re
import sys

# ----------------------------------------------------------------------------
# Rules
# ----------------------------------------------------------------------------
# A line is control when it is a condition or case item, sits in the reset
# branch of a flop, or assigns a name holding one of these words. Every other
# line is datapath.
CONTROL_WORDS = ("valid", "enable", "ready", "mask", "state", "pending", "running", "busy", "lock",
                 "gear", "count", "slot", "select", "address", "bank", "hit", "request", "reset",
                 "rst", "clear", "start", "apply", "slip", "event", "accept", "mode")

ASSIGN_OPS = ("<=", "=", "|=", "&=", "^=", "+=", "-=")

CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_OPEN = re.compile(r"^(unique\s+|priority\s+)?case[zx]?\s*\(")
GENERATE_BLOCK = re.compile(r"begin\s*:\s*\w+\s*$")
RESET_TEST = re.compile(r"^if\s*\(\s*!\s*\w*rst_n\w*\s*\)")
IDENTIFIER = re.compile(r"[A-Za-z_]\w*")


def assignment_target(text):
    """Returns the name assigned by a statement that begins the line, or None."""
    if text.startswith("assign "):
        text = text[len("assign "):].lstrip()
    elif text.startswith("return "):
        return "return"
    match = IDENTIFIER.match(text)
    if not match:
        return None
    names = [match.group(0)]
    position = match.end()

    # Selects and fields, with brackets balanced
    while position < len(text):
        if text[position] == "[":
            depth = 0
            while position < len(text):
                depth += {"[": 1, "]": -1}.get(text[position], 0)
                position += 1
                if depth == 0:
                    break
        elif text[position] == ".":
            field = IDENTIFIER.match(text, position + 1)
            if not field:
                return None
            names.append(field.group(0))
            position = field.end()
        elif text[position] == " ":
            position += 1
        else:
            break
    rest = text[position:]
    for op in ASSIGN_OPS:
        if rest.startswith(op) and not rest.startswith(op + "="):
            return ".".join(names)
    return None


def is_control_name(name):
    lowered = name.lower()
    return any(word in lowered for word in CONTROL_WORDS)


# ----------------------------------------------------------------------------
# Scan
# ----------------------------------------------------------------------------
def scan(path):
    with open(path, encoding="utf-8") as source:
        lines = source.read().split("\n")

    assertions = 0
    case_items = []
    reset_indent = None
    for number, line in enumerate(lines, start=1):
        text = line.strip()
        indent = len(line) - len(line.lstrip())

        # Assertion sections, with any conditional blocks inside them
        if not assertions and text.startswith("`ifndef SYNTHESIS"):
            assertions = 1
            continue
        if assertions:
            if text.startswith(("`ifdef", "`ifndef")):
                assertions += 1
            elif text.startswith("`endif"):
                assertions -= 1
            continue
        if not text or text.startswith("//") or text.startswith("/*") or text.startswith("*"):
            continue

        # Reset branch of a flop
        if reset_indent is not None and indent <= reset_indent:
            reset_indent = None
        in_reset = reset_indent is not None

        # Case blocks
        if text.startswith("endcase"):
            case_items.pop()
            continue

        kind = None
        name = ""
        if CONDITION.match(text):
            if GENERATE_BLOCK.search(text):
                continue
            kind = "condition"
            if RESET_TEST.match(text):
                reset_indent = indent
        elif CASE_OPEN.match(text):
            kind = "condition"
            case_items.append(indent + 2)
        elif case_items and indent == case_items[-1] and not text.startswith("end"):
            kind = "case item"
        else:
            target = assignment_target(text)
            if target is None:
                continue
            kind = "assignment"
            name = target

        if kind != "assignment" or in_reset or is_control_name(name):
            pool = "control"
        else:
            pool = "datapath"
        print(f"{path}:{number}\t{pool}\t{text}")


for path in sys.argv[1:]:
    scan(path)
