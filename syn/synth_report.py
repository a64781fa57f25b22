#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cell counts of the flat and hierarchical runs
# ============================================================================
"""Usage: synth_report.py flat FLOW_WORK_HOME STA_LOG | units FLOW_WORK_HOME"""

import re
import sys
from pathlib import Path

from pnr_report import CORNERS, slacks

GUIDANCE = [
    ("Register block, APB4 slave", ("u_regs", "u_apb_slave"), 3000),
    ("Margin aggregator", ("u_margin_agg",), 2400),
    ("Droop response sequencer", ("u_droop_seq",), 950),
    ("Activity accumulator", ("u_activity_acc",), 11600),
    ("Log and antilog converters", ("u_log_conv", "u_alog_conv"), 2300),
    ("LNS arithmetic unit", ("u_lns_unit",), 4800),
    ("Power model sequencer", ("u_power_seq",), 2600),
    ("Limit controller", ("u_limit_ctrl",), 4500),
    ("DVFS sequencer", ("u_dvfs_seq",), 2900),
    ("Thermal and external throttle", ("u_thermal",), 1500),
    ("Telemetry", ("u_telemetry",), 2100),
    ("Top and glue", ("",), 600),
]
TOTAL_LIMIT = 40000
CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$", flags=re.M)
FLOPS = re.compile(r"^\s+(\d+)\s+\S+\s+(DFF\w+|DHL\w+|DLL\w+|SDF\w+)$", flags=re.M)
MACROS = re.compile(r"^\s+(\d+)\s+\S+\s+(fakeregfile_\w+|fakeram\w*)$", flags=re.M)
AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$", flags=re.M)


def blocks(work_home):
    stat = Path(work_home) / "reports/asap7/chambal/base/synth_stat.txt"
    found = {}
    for block in re.split(r"^=== ", stat.read_text(), flags=re.M)[1:]:
        name = block.split(" ===", 1)[0]
        if name == "design hierarchy":
            continue
        match = CELLS.search(block)
        if not match:
            raise SystemExit(f"synth_report.py: no cell count for {name}")
        flops = sum(int(count) for count, _ in FLOPS.findall(block))
        macros = sum(int(count) for count, _ in MACROS.findall(block))
        area = AREA.search(block)
        path = name.split("$", 1)[1] if "$" in name else name
        found[path] = (int(match.group(1)), flops, macros, float(area.group(2)) if area else None)
    if not found:
        raise SystemExit(f"synth_report.py: no module in {stat}")
    return found


def flat(work_home, sta_log):
    found = blocks(work_home)
    if list(found) != ["chb_top"]:
        raise SystemExit(f"synth_report.py: flat run holds {sorted(found)}, not chb_top alone")
    cells, flops, macros, area = found["chb_top"]
    if area is None:
        raise SystemExit("synth_report.py: no chip area for chb_top")
    over = "  over" if cells >= TOTAL_LIMIT else ""
    print(f"Whole block, flat: {cells - macros} standard cells ({flops} flops) and {macros} "
          f"register-file macros")
    print(f"Whole block, flat: {cells} cells with macros, limit {TOTAL_LIMIT}{over}")
    print(f"Whole block, flat: {area:.1f} um^2 of standard cells and macros")

    # Setup is signed off here on ideal clocks. Hold waits for the clock tree
    # and the layout's hold repair, so it is printed but checked by make pnr.
    timing = slacks(sta_log)
    late = False
    for corner in CORNERS:
        setup, hold = timing[(corner, "max")], timing[(corner, "min")]
        late |= setup < 0
        print(f"Whole block, flat: {corner} worst setup slack {setup:.1f} ps"
              f"{'  violated' if setup < 0 else ''}, worst hold slack {hold:.1f} ps before layout")
    return 1 if over or late else 0


def units(work_home):
    found = blocks(work_home)
    named = {i for _, group, _ in GUIDANCE for i in group if i}
    rows, total, total_flops = [], 0, 0
    for unit, instances, guidance in GUIDANCE:
        cells = flops = 0
        for path, (count, flop_count, _, _) in found.items():
            parts = path.split(".")
            owner = parts[1] if len(parts) > 1 else ""
            if owner in instances or (instances == ("",) and owner not in named):
                cells += count
                flops += flop_count
        total += cells
        total_flops += flops
        rows.append((unit, cells, flops, guidance))

    print("Hierarchical run, for guidance only")
    print(f"{'Unit':34s} {'Cells':>8s} {'Flops':>8s} {'Guidance':>9s}")
    for unit, cells, flops, guidance in rows:
        flag = "  over" if cells > guidance else ""
        print(f"{unit:34s} {cells:8d} {flops:8d} {guidance:9d}{flag}")
    print(f"{'Total':34s} {total:8d} {total_flops:8d}")
    return 0


if __name__ == "__main__":
    if sys.argv[1:2] == ["flat"] and len(sys.argv) == 4:
        sys.exit(flat(sys.argv[2], sys.argv[3]))
    if sys.argv[1:2] == ["units"] and len(sys.argv) == 3:
        sys.exit(units(sys.argv[2]))
    raise SystemExit(__doc__)
