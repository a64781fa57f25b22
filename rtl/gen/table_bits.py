#!/usr/bin/env python3
# ============================================================================
# table_bits.py : function table bits counted from the RTL arrays
# ============================================================================
"""Usage: table_bits.py [RTL_DIR]

Counts every `localparam logic [W-1:0] NAME [N]` array in the rtl/chb_*_table*.sv
files as N x W bits, prints each table and the total, and exits non-zero when
the total passes the budget of all function tables.
"""

import re
import sys
from pathlib import Path

BUDGET_BITS = 8192

ARRAY = re.compile(
    r"localparam\s+logic\s*\[\s*([0-9+\-*\s]+?)\s*:\s*([0-9+\-*\s]+?)\s*\]\s*"
    r"(\w+)\s*\[\s*(\d+)\s*\]\s*=")


def evaluate(text):
    if not re.fullmatch(r"[0-9+\-*\s]+", text):
        raise ValueError(f"array bound is not a plain number: {text}")
    return int(eval(text))


def count(path):
    tables = []
    for match in ARRAY.finditer(path.read_text()):
        high, low, name, entries = match.groups()
        width = evaluate(high) - evaluate(low) + 1
        tables.append((name, int(entries), width))
    return tables


def main():
    rtl = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).resolve().parent.parent
    files = sorted(rtl.glob("chb_*_table*.sv"))
    if not files:
        print("table_bits.py: no table files found")
        return 1

    total = 0
    for path in files:
        tables = count(path)
        if not tables:
            print(f"table_bits.py: {path.name} holds no table array")
            return 1
        subtotal = 0
        for name, entries, width in tables:
            bits = entries * width
            subtotal += bits
            print(f"{path.name:22} {name:12} {entries:4} x {width:2} = {bits:5} bits")
        print(f"{path.name:22} {'subtotal':12} {subtotal:16} bits")
        total += subtotal

    verdict = "within" if total <= BUDGET_BITS else "over"
    print(f"total {total} bits, {verdict} the budget of {BUDGET_BITS}")
    return 0 if total <= BUDGET_BITS else 1


if __name__ == "__main__":
    sys.exit(main())
