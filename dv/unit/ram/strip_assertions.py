#!/usr/bin/env python3
# ============================================================================
# strip_assertions.py : copy of an RTL file without concurrent assertions
# ============================================================================
"""Usage: strip_assertions.py SOURCE TARGET

Icarus Verilog 13 cannot parse a concurrent assertion with an implication, so
the Icarus build of the wrapper bench takes a copy without them. Every other
line, the model and its X rule included, is kept as it is.
"""

import re
import sys
from pathlib import Path

LABELLED = re.compile(r"^\s*\w+\s*:\s*$")


def strip(text):
    lines = text.splitlines(keepends=True)
    kept = []
    index = 0
    removed = 0
    while index < len(lines):
        line = lines[index]
        following = lines[index + 1] if index + 1 < len(lines) else ""
        if LABELLED.match(line) and following.lstrip().startswith("assert property"):
            index += 1
            while not lines[index].rstrip().endswith(";"):
                index += 1
            index += 1
            removed += 1
            continue
        kept.append(line)
        index += 1
    return "".join(kept), removed


def main():
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    text, removed = strip(source.read_text())
    if removed == 0:
        print(f"strip_assertions.py: no concurrent assertion in {source}")
        return 1
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
