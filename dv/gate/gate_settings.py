#!/usr/bin/env python3
# ============================================================================
# gate_settings.py : write schedule of the programmed X check
# ============================================================================
"""Writes dv/tests/cases/gate_settings.txt, the APB writes of the programmed
gate-level X check, with the PSLVERR the register map gives for each.

Run as python3 dv/gate/gate_settings.py [--check].
"""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv"), str(ROOT / "dv" / "tests")]

from model.plant import PlantConfig  # noqa: E402
from model.regs import RegisterMap  # noqa: E402
from power_bench import (loop_settings, manual_words, op_table_words,  # noqa: E402
                         plant_settings)

CASE_FILE    = ROOT / "dv" / "tests" / "cases" / "gate_settings.txt"
EPOCH_CYCLES = 320
NUM_CLUSTERS = 8
NUM_CORES    = 32
TRIM_MASK    = 0xF
RUN_EPOCHS   = 48
GROUP_OFFSET = 16
SERVICE_STEP = 3
IRQ_ALL      = 0x3FFF

HOT_SET    = 600
HOT_CLEAR  = 570
CRIT_SET   = 690
CRIT_CLEAR = 660


# ============================================================================
# Setting groups
# ============================================================================
def thresholds(emergency, warning):
    return {f"MARGIN_THRESHOLD{c}": ((emergency + c % 3) << 8) | (warning + c % 4)
            for c in range(NUM_CLUSTERS)}


def thermal_ctrl(filter_shift, ext_in, ext_out, invalid_limit):
    return (invalid_limit << 16) | (ext_out << 8) | (ext_in << 4) | filter_shift


def core_rails(trims, dropout):
    """CORE_TRIM words of 32 signed trims, eight to a word, and the dropout."""
    words = {f"CORE_TRIM{j}": sum((trims[8 * j + i] & TRIM_MASK) << (4 * i) for i in range(8))
             for j in range(NUM_CORES // 8)}
    words["DVFS_DROPOUT"] = dropout
    return words


def first_group():
    words = {"MARGIN_DEBOUNCE": 2}
    words.update(thresholds(10, 26))
    words.update({
        "DROOP_LEVEL":     (4 << 8) | (6 << 4) | 3,
        "DROOP_TIMING":    (3 << 16) | 12,
        "DROOP_SLOT":      2,
        "THERMAL_CTRL":    thermal_ctrl(2, 1, 0xF, 4),
        "THERMAL_HOT":     (HOT_CLEAR << 16) | HOT_SET,
        "THERMAL_CRIT":    (CRIT_CLEAR << 16) | CRIT_SET,
        "IRQ_ENABLE":      IRQ_ALL,
        "DROOP_LOG_LEVEL": 8,
    })
    words.update(plant_settings(PlantConfig()).registers())
    words.update(loop_settings(
        enable=True, limit=(150.0, 120.0), current_max=20.0,
        weight=(0.10, 0.12, 0.14, 0.16, 0.10, 0.12, 0.14, 0.12),
        ratio_hot=24, ratio_ext=20, ratio_safe=12).registers())
    words.update({
        "DVFS_CTRL":      1 << 4,
        "DVFS_TIMEOUT":   (24 << 16) | 24,
        "DVFS_DRAIN":     16,
        "DVFS_CAP_RATIO": (20 << 16) | (24 << 8) | 12,
        "DVFS_CORE":      (1 << 16) | 24,
    })
    words.update(op_table_words())
    words.update(core_rails([n % 5 - 2 for n in range(NUM_CORES)], 6))
    return words


def second_group():
    """Tighter limits and a table with higher codes, committed during traffic."""
    words = loop_settings(
        enable=True, limit=(90.0, 80.0), alpha=(1.0 / 4, 1.0 / 16), current_max=12.0,
        gain_coef=30, gain_shift=6, ratio_hot=18, ratio_ext=16, ratio_safe=10).registers()
    words.update({f"OP_POINT{i}": (12 + 2 * i) | ((34 + 5 * i) << 8) for i in range(16)})
    words["DVFS_TIMEOUT"] = (8 << 16) | 40
    # The extreme trims -8 and 7 on the first and last core
    trims = [-8] + [(3 * n) % 11 - 5 for n in range(1, NUM_CORES - 1)] + [7]
    words.update(core_rails(trims, 12))
    return words


def manual_group():
    words = manual_words([10, 40, 16, 32, 12, 28, 20, 36])
    words["DVFS_CTRL"] |= 2 << 4
    words["DVFS_DRAIN"] = 4
    return words


def last_group():
    words = {"MARGIN_DEBOUNCE": 0}
    words.update(thresholds(16, 36))
    words.update({
        "DROOP_LEVEL":     (2 << 8) | (7 << 4) | 1,
        "DROOP_TIMING":    (0 << 16) | 0,
        "DROOP_SLOT":      0,
        "THERMAL_CTRL":    thermal_ctrl(0, 1, 0x5, 0),
        "DROOP_LOG_LEVEL": 32,
        "DVFS_CTRL":       0,
        "DVFS_TIMEOUT":    (1 << 16) | 1,
        "DVFS_CORE":       1,
    })
    words.update(loop_settings(enable=True, limit=(200.0, 60.0), alpha=(1.0 / 2, 1.0 / 64),
                               current_max=1000.0, ratio_min=12).registers())
    return words


def service_group(step):
    """Clears firmware would make, some of them with nothing to clear."""
    words = {
        "IRQ_STATUS":     IRQ_ALL,
        "SENSOR_INVALID": 0xFF,
        "LNS_STATUS":     0x3,
    }
    if step % 2:
        words["DVFS_FAULT"] = 0xFF
        words["DROOP_LOG_DROPS"] = 0
        words[f"DROOP_COUNT{step % NUM_CLUSTERS}"] = 0
        words["DVFS_TIMEOUT_COUNT"] = 0
    return words


# A write to a read-only register, refused by the register map
REFUSED = {"DIE_POWER": 0x1234}

SCHEDULE = [
    (0, [first_group(), REFUSED, {"CTRL": 1}]),
    (14, [second_group(), {"CTRL": 1}]),
    (24, [manual_group(), {"CTRL": 1}]),
    (34, [last_group(), {"CTRL": 1}]),
]


# ============================================================================
# Case file
# ============================================================================
def entries():
    regs = RegisterMap()
    rows = []
    plan = [(epoch * EPOCH_CYCLES, groups) for epoch, groups in SCHEDULE]
    for step, epoch in enumerate(range(2, RUN_EPOCHS, SERVICE_STEP)):
        plan.append((epoch * EPOCH_CYCLES + EPOCH_CYCLES // 2, [service_group(step)]))
    for cycle, groups in sorted(plan, key=lambda item: item[0]):
        start = cycle + GROUP_OFFSET if cycle else 0
        for group in groups:
            for name, value in group.items():
                address = regs.lookup(name).address
                rows.append((start, name, address, value & 0xFFFF_FFFF,
                             int(regs.write_error(address))))
    return rows


def render():
    lines = [
        "# APB writes of the programmed gate-level X check, written by dv/gate/gate_settings.py",
        "# due cycle, register, offset, data, expected PSLVERR",
    ]
    for cycle, name, address, value, error in entries():
        lines.append(f"{cycle:6d}  {name:<20s} {address:03x}  {value:08x}  {error}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="fail if the case file is stale")
    args = parser.parse_args()
    text = render()
    if args.check:
        if not CASE_FILE.exists() or CASE_FILE.read_text() != text:
            sys.exit(f"{CASE_FILE.relative_to(ROOT)} is stale, run dv/gate/gate_settings.py")
        return
    CASE_FILE.write_text(text)


if __name__ == "__main__":
    main()
