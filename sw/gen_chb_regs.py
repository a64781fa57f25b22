#!/usr/bin/env python3
# ============================================================================
# gen_chb_regs.py : register map and C header generator
# ============================================================================
"""Writes chb_regs.h from the register map below.

Run from the repository root: python3 sw/gen_chb_regs.py [--check]
"""

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

BOOT_RATIO = 16
BOOT_VCODE = 64
BOOT_CORE_VCODE = 64
LNS_ZERO = 0x10000
LNS_ONE = 0x00000
LOG_ONE = 1 << 10


@dataclass
class Field:
    name: str
    lsb: int
    width: int
    reset: int = 0


@dataclass
class Register:
    name: str
    offset: int
    access: str
    fields: list
    count: int = 1
    stride: int = 4

    def reset(self):
        value = 0
        for item in self.fields:
            value |= (item.reset & ((1 << item.width) - 1)) << item.lsb
        return value

    def mask(self):
        value = 0
        for item in self.fields:
            value |= ((1 << item.width) - 1) << item.lsb
        return value

    def offsets(self):
        return [self.offset + self.stride * index for index in range(self.count)]


def lns(name="LNS", reset=LNS_ZERO):
    return [Field(name, 0, 17, reset)]


def log(reset=0):
    return [Field("LOG", 0, 15, reset)]


def packed(prefix, count, stride, width, reset=0):
    return [Field(f"{prefix}{index}", stride * index, width, reset) for index in range(count)]


# ============================================================================
# Register map
# ============================================================================
IRQ_FIELDS = [
    Field("DROOP_END", 0, 1),
    Field("EMERGENCY", 1, 1),
    Field("HOT", 2, 1),
    Field("CRITICAL", 3, 1),
    Field("SENSOR_INVALID", 4, 1),
    Field("POWER_OVERRUN", 5, 1),
    Field("LIMIT_OVERRUN", 6, 1),
    Field("LIMIT_EXCEEDED", 7, 1),
    Field("DVFS_FAULT", 8, 1),
    Field("DVFS_TIMEOUT", 9, 1),
    Field("LNS_OVERFLOW", 10, 1),
    Field("LNS_UNDERFLOW", 11, 1),
    Field("LOG_LEVEL", 12, 1),
    Field("LOG_DROP", 13, 1),
]

COUNT = [Field("COUNT", 0, 16)]

REGISTERS = [
    # Global
    Register("ID", 0x000, "RO", [Field("ID", 0, 32, 0x43484201)]),
    Register("CTRL", 0x004, "W1S", [Field("COMMIT", 0, 1), Field("TABLE", 1, 1)]),
    Register("TIMESTAMP", 0x008, "RO", [Field("TIMESTAMP", 0, 32)]),
    Register("IRQ_STATUS", 0x010, "W1C", IRQ_FIELDS),
    Register("IRQ_ENABLE", 0x014, "RW", IRQ_FIELDS),
    Register("LNS_STATUS", 0x018, "W1C", [Field("OVERFLOW", 0, 1), Field("UNDERFLOW", 1, 1)]),

    # Counters
    Register("DROOP_COUNT", 0x040, "WC", COUNT, count=8),
    Register("DVFS_TIMEOUT_COUNT", 0x060, "WC", COUNT),
    Register("POWER_OVERRUN_COUNT", 0x064, "WC", COUNT),
    Register("LIMIT_OVERRUN_COUNT", 0x068, "WC", COUNT),

    # Fast-path settings
    Register("MARGIN_DEBOUNCE", 0x100, "RW", [Field("DEBOUNCE", 0, 8, 4)]),
    Register("MARGIN_THRESHOLD", 0x120, "RW", [Field("WARN", 0, 6), Field("EMERG", 8, 6)], count=8),
    Register("DROOP_LEVEL", 0x140, "RW",
             [Field("WARN_LEVEL", 0, 3), Field("CRIT_LEVEL", 4, 3), Field("EXT_LEVEL", 8, 3)]),
    Register("DROOP_TIMING", 0x144, "RW", [Field("HOLD", 0, 16, 64), Field("DWELL", 16, 16, 32)]),
    Register("DROOP_SLOT", 0x148, "RW", [Field("SLOT_LEN", 0, 8, 8)]),
    Register("THERMAL_CTRL", 0x180, "RW",
             [Field("FILTER_SHIFT", 0, 3, 3), Field("EXT_IN_ENABLE", 4, 1),
              Field("EXT_OUT_SELECT", 8, 4), Field("INVALID_LIMIT", 16, 8, 4)]),
    Register("THERMAL_HOT", 0x184, "RW", [Field("SET", 0, 10, 1022), Field("CLEAR", 16, 10, 1022)]),
    Register("THERMAL_CRIT", 0x188, "RW", [Field("SET", 0, 10, 1022), Field("CLEAR", 16, 10, 1022)]),

    # Activity settings
    Register("ACT_MANTISSA", 0x200, "RWS", packed("MANTISSA", 8, 4, 4)),
    Register("ACT_SHIFT", 0x204, "RWS", packed("SHIFT", 8, 4, 3)),

    # Power model settings
    Register("POWER_SCALE", 0x300, "RWS",
             [Field("ACT_EXPONENT", 0, 6), Field("VOLT_EXPONENT", 8, 6), Field("VOLT_OFFSET", 16, 8)]),
    Register("POWER_LEAK", 0x304, "RWS",
             [Field("B_COEF", 0, 8), Field("B_SHIFT", 8, 4), Field("C_COEF", 16, 8),
              Field("C_SHIFT", 24, 4)]),
    Register("POWER_LOG_C", 0x320, "RWS", lns()),
    Register("POWER_LEAK_A", 0x340, "RWS", lns()),

    # Limit controller settings
    Register("LIMIT_CTRL", 0x400, "RWS", [Field("ENABLE", 0, 1)]),
    Register("LIMIT_SHORT", 0x404, "RWS", lns()),
    Register("LIMIT_LONG", 0x408, "RWS", lns()),
    Register("ALPHA_SHORT", 0x40C, "RWS", lns()),
    Register("ALPHA_LONG", 0x410, "RWS", lns()),
    Register("KEEP_SHORT", 0x414, "RWS", lns(reset=LNS_ONE)),
    Register("KEEP_LONG", 0x418, "RWS", lns(reset=LNS_ONE)),
    Register("CURRENT_MAX", 0x41C, "RWS", lns()),
    Register("LIMIT_GAIN", 0x420, "RWS", [Field("COEF", 0, 8), Field("SHIFT", 8, 4)]),
    Register("LOG_F_HOT", 0x424, "RWS", log(4 * LOG_ONE)),
    Register("LOG_F_EXT", 0x428, "RWS", log(4 * LOG_ONE)),
    Register("LOG_F_SAFE", 0x42C, "RWS", log(4 * LOG_ONE)),
    Register("WEIGHT", 0x440, "RWS", lns(reset=LNS_ONE), count=8),
    Register("LOG_F_MIN", 0x460, "RWS", log(0)),
    Register("LOG_F_MAX", 0x480, "RWS", log(8 * LOG_ONE)),

    # DVFS settings
    Register("DVFS_CTRL", 0x500, "RWS", [Field("MANUAL_ENABLE", 0, 1), Field("VOLT_SLEW", 4, 3)]),
    Register("DVFS_TIMEOUT", 0x504, "RWS", [Field("VOLT", 0, 16, 1024), Field("PLL", 16, 16, 1024)]),
    Register("DVFS_DRAIN", 0x508, "RWS", [Field("DRAIN_TIME", 0, 16, 1024)]),
    Register("DVFS_CAP_RATIO", 0x50C, "RWS",
             [Field("SAFE", 0, 8, BOOT_RATIO), Field("HOT", 8, 8, BOOT_RATIO),
              Field("EXT", 16, 8, BOOT_RATIO)]),
    Register("MANUAL_RATIO_LO", 0x510, "RWS", packed("RATIO", 4, 8, 8, BOOT_RATIO)),
    Register("MANUAL_RATIO_HI", 0x514, "RWS", packed("RATIO", 4, 8, 8, BOOT_RATIO)),
    Register("DVFS_CORE", 0x518, "RWS", [Field("CORE_TIMEOUT", 0, 16, 1024), Field("CORE_SLEW", 16, 3)]),
    Register("OP_POINT", 0x540, "RWS", [Field("RATIO", 0, 8, 255), Field("VCODE", 8, 8, BOOT_VCODE)],
             count=16),
    Register("CORE_TRIM", 0x580, "RWS", packed("TRIM", 8, 4, 4), count=4),
    Register("DVFS_DROPOUT", 0x590, "RWS", [Field("DROPOUT", 0, 6)]),

    # Margin and droop status
    Register("MARGIN_STATE", 0x600, "RO",
             [Field("WARNING", 0, 8), Field("EMERGENCY", 8, 8), Field("EVENT_END", 16, 8)]),
    Register("MARGIN_LAST_EVENT", 0x620, "RO", [Field("MIN_CODE", 0, 6), Field("TIMESTAMP", 6, 23)],
             count=8),
    Register("DROOP_LEVEL_STATE", 0x640, "RO", packed("LEVEL", 8, 4, 3)),
    Register("DROOP_STRETCH", 0x644, "RO", [Field("STRETCH", 0, 8)]),

    # Thermal status
    Register("THERMAL_TEMP", 0x680, "RO", [Field("TEMPERATURE", 0, 10)], count=8),
    Register("THERMAL_STATE", 0x6A0, "RO",
             [Field("HOT", 0, 8), Field("CRITICAL", 8, 8), Field("INVALID", 16, 8),
              Field("EXT_ACTIVE", 24, 1), Field("HOT_RISE", 25, 1), Field("CRIT_RISE", 26, 1),
              Field("INVALID_RISE", 27, 1)]),
    Register("SENSOR_INVALID", 0x6A4, "W1P", [Field("INVALID", 0, 8)]),

    # Power model status
    Register("CLUSTER_POWER", 0x700, "RO", lns(), count=8),
    Register("DIE_POWER", 0x720, "RO", lns()),
    Register("POWER_STATE", 0x724, "RO", [Field("FINISH_CYCLE", 0, 9), Field("OVERRUN", 16, 1)]),

    # Limit controller status
    Register("AVERAGE_SHORT", 0x800, "RO", [Field("AVERAGE", 0, 23, LNS_ZERO << 6)]),
    Register("AVERAGE_LONG", 0x804, "RO", [Field("AVERAGE", 0, 23, LNS_ZERO << 6)]),
    Register("HEADROOM_SHORT", 0x808, "RO", lns()),
    Register("HEADROOM_LONG", 0x80C, "RO", lns()),
    Register("LIMIT_STATE", 0x810, "RO",
             [Field("EXCEEDED", 0, 2), Field("EXCEEDED_RISE", 2, 1), Field("OVERRUN", 3, 1),
              Field("CLAMPED", 8, 8), Field("CURRENT_LIMITED", 16, 8)]),
    Register("LIMIT_FINISH", 0x814, "RO", [Field("FINISH_CYCLE", 0, 9)]),
    Register("LOG_F", 0x820, "RO", log(4 * LOG_ONE), count=8),

    # DVFS status
    Register("DVFS_RATIO_LO", 0x900, "RO", packed("RATIO", 4, 8, 8, BOOT_RATIO)),
    Register("DVFS_RATIO_HI", 0x904, "RO", packed("RATIO", 4, 8, 8, BOOT_RATIO)),
    Register("DVFS_VCODE_LO", 0x908, "RO", packed("VCODE", 4, 8, 8, BOOT_VCODE)),
    Register("DVFS_VCODE_HI", 0x90C, "RO", packed("VCODE", 4, 8, 8, BOOT_VCODE)),
    Register("DVFS_STATE", 0x910, "RO",
             [Field("BUSY", 0, 8), Field("FAULT", 8, 8), Field("STUCK", 16, 8),
              Field("TIMEOUT", 24, 1), Field("FAULT_RISE", 25, 1)]),
    Register("DVFS_FAULT", 0x914, "W1P", [Field("FAULT", 0, 8)]),
    Register("DVFS_CORE_REQ", 0x918, "RO", [Field("REQ", 0, 32)]),
    Register("DVFS_CORE_UNCERTAIN", 0x91C, "RO", [Field("UNCERTAIN", 0, 32)]),
    Register("DVFS_CORE_VCODE", 0x920, "RO", packed("VCODE", 4, 8, 8, BOOT_CORE_VCODE), count=8),
    Register("DVFS_CORE_CAUSE", 0x940, "RO", [Field("CAUSE", 0, 32)]),
]

# Registers of the telemetry unit, reached through the telemetry page
TELEMETRY_REGISTERS = [
    Register("ENERGY_LO", 0xC00, "RO", [Field("ENERGY", 0, 32)], count=8, stride=8),
    Register("ENERGY_HI", 0xC04, "RO", [Field("ENERGY", 0, 32)], count=8, stride=8),
    Register("DROOP_LOG_POP", 0xC40, "RO",
             [Field("MIN_CODE", 0, 6), Field("TIMESTAMP", 6, 23), Field("CLUSTER", 29, 3)]),
    Register("DROOP_LOG_COUNT", 0xC44, "RO", [Field("COUNT", 0, 6)]),
    Register("DROOP_LOG_DROPS", 0xC48, "WC", [Field("DROPS", 0, 16)]),
    Register("DROOP_LOG_LEVEL", 0xC4C, "RW", [Field("LEVEL", 0, 6, 16)]),
]

STATUS_BASE = 0x600
STATUS_END = 0xA00
TELEMETRY_BASE = 0xC00
TELEMETRY_SIZE = 0x100


# ============================================================================
# C header
# ============================================================================
def header():
    lines = [
        "/* ===========================================================================",
        " * chb_regs.h : Chambal-PCU register offsets and fields",
        " * ===========================================================================",
        " * Generated by sw/gen_chb_regs.py. Edit the generator, not this file.",
        " */",
        "",
        "#ifndef CHB_REGS_H",
        "#define CHB_REGS_H",
        "",
        f"#define CHB_TELEMETRY_BASE 0x{TELEMETRY_BASE:03X}u",
        f"#define CHB_TELEMETRY_SIZE 0x{TELEMETRY_SIZE:03X}u",
        "",
    ]
    for register in REGISTERS + TELEMETRY_REGISTERS:
        name = f"CHB_{register.name}"
        if register.count > 1:
            lines.append(f"#define {name}_COUNT {register.count}u")
            lines.append(f"#define {name}(n) (0x{register.offset:03X}u + {register.stride}u * (n))")
        else:
            lines.append(f"#define {name} 0x{register.offset:03X}u")
        lines.append(f"#define {name}_RESET 0x{register.reset():08X}u")
        for item in register.fields:
            mask = ((1 << item.width) - 1) << item.lsb
            lines.append(f"#define {name}_{item.name}_SHIFT {item.lsb}u")
            lines.append(f"#define {name}_{item.name}_MASK 0x{mask:08X}u")
        lines.append("")
    lines.append("#endif /* CHB_REGS_H */")
    return "\n".join(align(lines)) + "\n"


def align(lines):
    width = max(len(line.split()[1]) for line in lines if line.count(" ") >= 2
                and line.startswith("#define "))
    result = []
    for line in lines:
        if line.startswith("#define ") and line.count(" ") >= 2:
            _, name, value = line.split(" ", 2)
            line = f"#define {name:<{width}} {value}"
        result.append(line)
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="fail if the header is stale")
    args = parser.parse_args()
    path = Path(__file__).resolve().parent / "chb_regs.h"
    text = header()
    if args.check:
        if path.read_text() != text:
            print("chb_regs.h is out of date", file=sys.stderr)
            return 1
        return 0
    path.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
