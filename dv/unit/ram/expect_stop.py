#!/usr/bin/env python3
# ============================================================================
# expect_stop.py : check a run that must end on an assertion
# ============================================================================
"""Usage: expect_stop.py LOG RESULTS ASSERTION

The simulator stops on a failed assertion and returns nonzero, which the
runner reports as an error. The run counts as passed when its log names the
assertion and its one test, which expects the stop, passed.
"""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main():
    log, results, assertion = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3]
    text = log.read_text() if log.exists() else ""
    if f"Assertion failed in {assertion}" not in text:
        print(f"expect_stop.py: {assertion} did not fire")
        return 1
    cases = list(ElementTree.parse(results).iter("testcase")) if results.exists() else []
    if len(cases) != 1 or any(cases[0].find(tag) is not None for tag in ("failure", "error", "skipped")):
        print(f"expect_stop.py: the test of {results.parent} did not pass")
        return 1
    print(f"expect_stop.py: {assertion} fired as expected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
