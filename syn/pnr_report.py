#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures from the flow's reports
# ============================================================================
"""Usage: pnr_report.py FLOW_WORK_HOME STA_LOG

Prints cells, area, utilization, router DRC count, wire length and the worst
setup and hold slack of each corner, and fails if a figure is missing, cannot
be parsed, or misses its target (DRC count 0, no negative slack).
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
METRICS = [
    ("Standard cells", "6_report.json", "finish__design__instance__count__stdcell"),
    ("Cell area, um^2", "6_report.json", "finish__design__instance__area__stdcell"),
    ("Utilization", "6_report.json", "finish__design__instance__utilization"),
    ("Router DRC violations", "5_2_route.json", "detailedroute__route__drc_errors"),
    ("Wire length, um", "5_2_route.json", "detailedroute__route__wirelength"),
]


def metric(logs, file_name, key):
    path = logs / file_name
    data = json.loads(path.read_text())
    if key not in data:
        raise SystemExit(f"pnr_report.py: {key} missing from {path}")
    return float(data[key])


def slacks(sta_log):
    found, corner = {}, None
    for line in Path(sta_log).read_text().splitlines():
        match = re.match(r"corner (\w+)", line)
        if match:
            corner = match.group(1)
        match = re.match(r"worst slack (max|min) (-?[\d.]+)", line)
        if match and corner:
            found[(corner, match.group(1))] = float(match.group(2))
    missing = [f"{c} {k}" for c in CORNERS for k in ("max", "min") if (c, k) not in found]
    if missing:
        raise SystemExit(f"pnr_report.py: no slack for {', '.join(missing)} in {sta_log}")
    return found


def main():
    logs = Path(sys.argv[1]) / "logs/asap7/chambal/base"
    failed = False
    for label, file_name, key in METRICS:
        value = metric(logs, file_name, key)
        print(f"{label:34s} {value:14,.3f}".rstrip("0").rstrip("."))
        if key.endswith("drc_errors") and value != 0:
            failed = True
    for (corner, kind), value in sorted(slacks(sys.argv[2]).items()):
        check = "setup" if kind == "max" else "hold"
        print(f"Worst {check} slack, {corner}, ps{'':15s} {value:10.1f}")
        failed |= value < 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
