#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cells per unit against the unit budgets
# ============================================================================
"""Usage: synth_report.py FLOW_WORK_HOME"""

import re
import sys
from pathlib import Path

BUDGETS = [
    ("Register block, APB4 slave", ("u_regs", "u_apb_slave"), 4000),
    ("Margin aggregator", ("u_margin_agg",), 2000),
    ("Droop response sequencer", ("u_droop_seq",), 1000),
    ("Activity accumulator", ("u_activity_acc",), 10500),
    ("Log and antilog converters", ("u_log_conv", "u_alog_conv"), 2500),
    ("LNS arithmetic unit", ("u_lns_unit",), 5000),
    ("Power model sequencer", ("u_power_seq",), 3000),
    ("Limit controller", ("u_limit_ctrl",), 2000),
    ("DVFS sequencer", ("u_dvfs_seq",), 1500),
    ("Thermal and external throttle", ("u_thermal",), 1000),
    ("Telemetry", ("u_telemetry",), 3500),
    ("Top and glue", ("",), 500),
]
TOTAL_LIMIT = 40000


def main():
    stat = Path(sys.argv[1]) / "reports/asap7/chambal/base/synth_stat.txt"
    text = stat.read_text()
    cells = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name = block.split(" ===", 1)[0]
        if name == "design hierarchy":
            continue
        match = re.search(r"^\s+(\d+)\s+\S+\s+cells$", block, flags=re.M)
        if not match:
            raise SystemExit(f"synth_report.py: no cell count for {name}")
        path = name.split("$", 1)[1] if "$" in name else name
        cells[path] = int(match.group(1))

    rows, total = [], 0
    for unit, instances, budget in BUDGETS:
        count = 0
        for path, value in cells.items():
            parts = path.split(".")
            owner = parts[1] if len(parts) > 1 else ""
            if owner in instances or (instances == ("",) and owner not in
                                      {i for _, group, _ in BUDGETS for i in group if i}):
                count += value
        total += count
        rows.append((unit, count, budget))

    print(f"{'Unit':34s} {'Cells':>8s} {'Budget':>8s}")
    for unit, count, budget in rows:
        flag = "  over" if count > budget else ""
        print(f"{unit:34s} {count:8d} {budget:8d}{flag}")
    print(f"{'Total':34s} {total:8d} {TOTAL_LIMIT:8d}{'  over' if total > TOTAL_LIMIT else ''}")
    return 1 if total > TOTAL_LIMIT else 0


if __name__ == "__main__":
    sys.exit(main())
