#!/usr/bin/env python3
# ============================================================================
# summary.py : totals of all cocotb result files, known failures apart
# ============================================================================
"""Usage: summary.py BUILD_DIR KNOWN_FAILURES_FILE BENCH_DIR..."""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main():
    build, known_file = Path(sys.argv[1]), Path(sys.argv[2])
    known = {}
    for line in known_file.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()

    passed, failed, unexpected = [], [], []
    missing = [name for name in sys.argv[3:] if not (build / name / "results.xml").exists()]
    for name in missing:
        print(f"  FAILED: bench {name} did not build or run")
    for results in sorted(build.rglob("results.xml")):
        cases = list(ElementTree.parse(results).iter("testcase"))
        if not cases:
            print(f"  FAILED: bench {results.parent.name} ran no test")
            missing.append(results.parent.name)
        for case in cases:
            name = f"{case.get('classname')}.{case.get('name')}"
            # A skipped test did not run, so it counts as a failure
            if any(case.find(tag) is not None for tag in ("failure", "error", "skipped")):
                failed.append(name)
                if name not in known:
                    unexpected.append(name)
            else:
                passed.append(name)

    for name in failed:
        tag = "known issue" if name in known else "FAILED"
        print(f"  {tag}: {name}")
    for name in known:
        if name in passed:
            print(f"  known issue now passes, remove it from the list: {name}")
    if not passed and not failed:
        print("no test ran")
        return 1
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected or missing else 0


if __name__ == "__main__":
    sys.exit(main())
