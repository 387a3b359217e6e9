#!/usr/bin/env python3
# ============================================================================
# fr_fec_alpha.py
# Writes the GF(2^10) power and log tables
# ============================================================================
"""Writes rtl/fr_fec_alpha.svh, the power and log tables of GF(2^10) with
the primitive polynomial x^10 + x^3 + 1, for fr_fec_pkg."""

import pathlib

FIELD_BITS = 10
ORDER = (1 << FIELD_BITS) - 1
POLYNOMIAL = (1 << 10) | (1 << 3) | 1


def power_table():
    powers = []
    value = 1
    for _ in range(ORDER):
        powers.append(value)
        value <<= 1
        if value >> FIELD_BITS:
            value ^= POLYNOMIAL
    assert value == 1 and len(set(powers)) == ORDER
    return powers


def main():
    powers = power_table()
    logs = [0] * (ORDER + 1)
    for exponent, value in enumerate(powers):
        logs[value] = exponent

    lines = [
        "// " + "=" * 76,
        "// fr_fec_alpha.svh",
        "// GF(2^10) power and log tables, written by fr_fec_alpha.py",
        "// " + "=" * 76,
        "",
        "// Power table, entry n is alpha^n",
        f"localparam logic [{FIELD_BITS - 1}:0] ALPHA_POWER[{ORDER}] = '{{",
    ]
    lines += ["    " + ", ".join(f"10'h{v:03x}" for v in powers[i:i + 8]) + ","
              for i in range(0, ORDER, 8)]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["};", "", "// Log table, entry v is the exponent of v (entry 0 is unused and 0)",
              f"localparam logic [{FIELD_BITS - 1}:0] ALPHA_LOG[{ORDER + 1}] = '{{"]
    lines += ["    " + ", ".join(f"10'd{v}" for v in logs[i:i + 8]) + ","
              for i in range(0, ORDER + 1, 8)]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["};", ""]

    target = pathlib.Path(__file__).with_name("fr_fec_alpha.svh")
    target.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
