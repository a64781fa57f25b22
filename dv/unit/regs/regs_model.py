# ============================================================================
# regs_model.py : register map model and packed struct layouts
# ============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "sw"))

import gen_chb_regs as regmap  # noqa: E402

NUM_CLUSTERS = 8
NUM_SENSORS = 8
NUM_EVENTS = 8
NUM_OP_POINTS = 16
NUM_CORES = 32
CORES_PER_CLUSTER = 4
TRIMS_PER_WORD = 8
TRIM_BITS = 4
VCODE_BITS = 8
BOOT_CORE_VCODE = 64
FULL_STROBE = 0xF

BY_NAME = {register.name: register for register in regmap.REGISTERS}


class Layout:
    """Packed struct layout, fields listed as declared (first field is the MSB)."""

    def __init__(self, fields):
        self.fields = {}
        position = 0
        for name, width, count in reversed(fields):
            self.fields[name] = (position, width, count)
            position += width * count
        self.width = position

    def pack(self, values):
        word = 0
        for name, (position, width, count) in self.fields.items():
            value = values.get(name, [0] * count if count > 1 else 0)
            items = value if count > 1 else [value]
            for index, item in enumerate(items):
                word |= (item & ((1 << width) - 1)) << (position + index * width)
        return word

    def unpack(self, word):
        values = {}
        for name, (position, width, count) in self.fields.items():
            items = [(word >> (position + index * width)) & ((1 << width) - 1)
                     for index in range(count)]
            values[name] = items if count > 1 else items[0]
        return values


# ============================================================================
# Settings structs
# ============================================================================
MARGIN_CFG = Layout([("warn_threshold", 6, 8), ("emerg_threshold", 6, 8), ("debounce", 8, 1)])
DROOP_CFG = Layout([("warn_level", 3, 1), ("crit_level", 3, 1), ("ext_level", 3, 1),
                    ("hold", 16, 1), ("dwell", 16, 1), ("slot_len", 8, 1)])
THERMAL_CFG = Layout([("filter_shift", 3, 1), ("hot_set", 10, 1), ("hot_clear", 10, 1),
                      ("crit_set", 10, 1), ("crit_clear", 10, 1), ("invalid_limit", 8, 1),
                      ("ext_in_enable", 1, 1), ("ext_out_select", 4, 1)])
ACT_CFG = Layout([("mantissa", 4, 8), ("shift", 3, 8)])
POWER_CFG = Layout([("act_exponent", 6, 1), ("volt_offset", 8, 1), ("volt_exponent", 6, 1),
                    ("leak_b_coef", 8, 1), ("leak_b_shift", 4, 1), ("leak_c_coef", 8, 1),
                    ("leak_c_shift", 4, 1)])
LIMIT_CFG = Layout([("enable", 1, 1), ("log_f_min", 15, 1), ("log_f_max", 15, 1),
                    ("log_f_hot", 15, 1), ("log_f_ext", 15, 1), ("log_f_safe", 15, 1)])
DVFS_CFG = Layout([("op_ratio", 8, 16), ("op_vcode", 8, 16),
                   ("dropout", 6, 1), ("volt_slew", 3, 1), ("volt_timeout", 16, 1),
                   ("pll_timeout", 16, 1), ("drain_time", 16, 1), ("core_slew", 3, 1),
                   ("core_timeout", 16, 1), ("safe_ratio", 8, 1), ("hot_ratio", 8, 1),
                   ("ext_ratio", 8, 1), ("manual_enable", 1, 1), ("manual_ratio", 8, 8)])

# ============================================================================
# Status structs
# ============================================================================
MARGIN_STATUS = Layout([("warning", 8, 1), ("emergency", 8, 1), ("event_end", 8, 1),
                        ("last_event", 29, 8)])
DROOP_STATUS = Layout([("level", 3, 8), ("stretch", 8, 1)])
THERMAL_STATUS = Layout([("temperature", 10, 8), ("hot", 8, 1), ("critical", 8, 1),
                         ("invalid", 8, 1), ("ext_active", 1, 1), ("hot_rise", 1, 1),
                         ("crit_rise", 1, 1), ("invalid_rise", 1, 1)])
POWER_STATUS = Layout([("cluster_power", 17, 8), ("die_power", 17, 1), ("finish_cycle", 9, 1),
                       ("overrun", 1, 1)])
LIMIT_STATUS = Layout([("average", 23, 2), ("headroom", 17, 2), ("exceeded", 2, 1),
                       ("log_f", 15, 8), ("clamped", 8, 1), ("current_limited", 8, 1),
                       ("finish_cycle", 9, 1), ("overrun", 1, 1), ("exceeded_rise", 1, 1)])
DVFS_STATUS = Layout([("ratio", 8, 8), ("vcode", 8, 8), ("busy", 8, 1), ("fault", 8, 1),
                      ("stuck", 8, 1), ("core_vcode", 8, 32), ("core_req", 32, 1),
                      ("core_uncertain", 32, 1), ("core_cause", 32, 1), ("timeout_pulse", 1, 1),
                      ("fault_rise", 1, 1)])
LNS_STATUS = Layout([("overflow", 1, 1), ("underflow", 1, 1)])


# ============================================================================
# Register image
# ============================================================================
def field(value, register_name, field_name):
    for item in BY_NAME[register_name].fields:
        if item.name == field_name:
            return (value >> item.lsb) & ((1 << item.width) - 1)
    raise KeyError(field_name)


def field_lsb(register_name, field_name):
    for item in BY_NAME[register_name].fields:
        if item.name == field_name:
            return item.lsb
    raise KeyError(field_name)


def reset_image():
    """Offset to reset value of every register that holds a setting."""
    image = {}
    for register in regmap.REGISTERS:
        for offset in register.offsets():
            image[offset] = register.reset()
    return image


def expected_settings(image):
    """Settings structs that the given register image must produce."""

    def reg(name, index=0):
        register = BY_NAME[name]
        return image[register.offset + 4 * index]

    margin = {
        "debounce": field(reg("MARGIN_DEBOUNCE"), "MARGIN_DEBOUNCE", "DEBOUNCE"),
        "warn_threshold": [field(reg("MARGIN_THRESHOLD", c), "MARGIN_THRESHOLD", "WARN")
                           for c in range(NUM_CLUSTERS)],
        "emerg_threshold": [field(reg("MARGIN_THRESHOLD", c), "MARGIN_THRESHOLD", "EMERG")
                            for c in range(NUM_CLUSTERS)],
    }
    droop = {
        "warn_level": field(reg("DROOP_LEVEL"), "DROOP_LEVEL", "WARN_LEVEL"),
        "crit_level": field(reg("DROOP_LEVEL"), "DROOP_LEVEL", "CRIT_LEVEL"),
        "ext_level": field(reg("DROOP_LEVEL"), "DROOP_LEVEL", "EXT_LEVEL"),
        "hold": field(reg("DROOP_TIMING"), "DROOP_TIMING", "HOLD"),
        "dwell": field(reg("DROOP_TIMING"), "DROOP_TIMING", "DWELL"),
        "slot_len": field(reg("DROOP_SLOT"), "DROOP_SLOT", "SLOT_LEN"),
    }
    thermal = {
        "filter_shift": field(reg("THERMAL_CTRL"), "THERMAL_CTRL", "FILTER_SHIFT"),
        "ext_in_enable": field(reg("THERMAL_CTRL"), "THERMAL_CTRL", "EXT_IN_ENABLE"),
        "ext_out_select": field(reg("THERMAL_CTRL"), "THERMAL_CTRL", "EXT_OUT_SELECT"),
        "invalid_limit": field(reg("THERMAL_CTRL"), "THERMAL_CTRL", "INVALID_LIMIT"),
        "hot_set": field(reg("THERMAL_HOT"), "THERMAL_HOT", "SET"),
        "hot_clear": field(reg("THERMAL_HOT"), "THERMAL_HOT", "CLEAR"),
        "crit_set": field(reg("THERMAL_CRIT"), "THERMAL_CRIT", "SET"),
        "crit_clear": field(reg("THERMAL_CRIT"), "THERMAL_CRIT", "CLEAR"),
    }
    act = {
        "mantissa": [field(reg("ACT_MANTISSA"), "ACT_MANTISSA", f"MANTISSA{e}")
                     for e in range(NUM_EVENTS)],
        "shift": [field(reg("ACT_SHIFT"), "ACT_SHIFT", f"SHIFT{e}") for e in range(NUM_EVENTS)],
    }
    power = {
        "act_exponent": field(reg("POWER_SCALE"), "POWER_SCALE", "ACT_EXPONENT"),
        "volt_exponent": field(reg("POWER_SCALE"), "POWER_SCALE", "VOLT_EXPONENT"),
        "volt_offset": field(reg("POWER_SCALE"), "POWER_SCALE", "VOLT_OFFSET"),
        "leak_b_coef": field(reg("POWER_LEAK"), "POWER_LEAK", "B_COEF"),
        "leak_b_shift": field(reg("POWER_LEAK"), "POWER_LEAK", "B_SHIFT"),
        "leak_c_coef": field(reg("POWER_LEAK"), "POWER_LEAK", "C_COEF"),
        "leak_c_shift": field(reg("POWER_LEAK"), "POWER_LEAK", "C_SHIFT"),
    }
    limit = {
        "enable": field(reg("LIMIT_CTRL"), "LIMIT_CTRL", "ENABLE"),
        "log_f_hot": reg("LOG_F_HOT"),
        "log_f_ext": reg("LOG_F_EXT"),
        "log_f_safe": reg("LOG_F_SAFE"),
        "log_f_min": reg("LOG_F_MIN"),
        "log_f_max": reg("LOG_F_MAX"),
    }
    manual = [field(reg("MANUAL_RATIO_LO"), "MANUAL_RATIO_LO", f"RATIO{c}") for c in range(4)]
    manual += [field(reg("MANUAL_RATIO_HI"), "MANUAL_RATIO_HI", f"RATIO{c}") for c in range(4)]
    dvfs = {
        "manual_enable": field(reg("DVFS_CTRL"), "DVFS_CTRL", "MANUAL_ENABLE"),
        "volt_slew": field(reg("DVFS_CTRL"), "DVFS_CTRL", "VOLT_SLEW"),
        "volt_timeout": field(reg("DVFS_TIMEOUT"), "DVFS_TIMEOUT", "VOLT"),
        "pll_timeout": field(reg("DVFS_TIMEOUT"), "DVFS_TIMEOUT", "PLL"),
        "drain_time": field(reg("DVFS_DRAIN"), "DVFS_DRAIN", "DRAIN_TIME"),
        "safe_ratio": field(reg("DVFS_CAP_RATIO"), "DVFS_CAP_RATIO", "SAFE"),
        "hot_ratio": field(reg("DVFS_CAP_RATIO"), "DVFS_CAP_RATIO", "HOT"),
        "ext_ratio": field(reg("DVFS_CAP_RATIO"), "DVFS_CAP_RATIO", "EXT"),
        "manual_ratio": manual,
        "op_ratio": [field(reg("OP_POINT", i), "OP_POINT", "RATIO") for i in range(NUM_OP_POINTS)],
        "op_vcode": [field(reg("OP_POINT", i), "OP_POINT", "VCODE") for i in range(NUM_OP_POINTS)],
        "core_timeout": field(reg("DVFS_CORE"), "DVFS_CORE", "CORE_TIMEOUT"),
        "core_slew": field(reg("DVFS_CORE"), "DVFS_CORE", "CORE_SLEW"),
        "dropout": field(reg("DVFS_DROPOUT"), "DVFS_DROPOUT", "DROPOUT"),
    }
    return {
        "margin_cfg": MARGIN_CFG.pack(margin),
        "droop_cfg": DROOP_CFG.pack(droop),
        "thermal_cfg": THERMAL_CFG.pack(thermal),
        "act_cfg": ACT_CFG.pack(act),
        "power_cfg": POWER_CFG.pack(power),
        "limit_cfg": LIMIT_CFG.pack(limit),
        "dvfs_cfg": DVFS_CFG.pack(dvfs),
    }


def expected_trims(image):
    """Trims of every core that the given register image holds, as signed values."""
    trims = []
    for n in range(NUM_CORES):
        value = field(image[BY_NAME["CORE_TRIM"].offset + 4 * (n // TRIMS_PER_WORD)], "CORE_TRIM",
                      f"TRIM{n % TRIMS_PER_WORD}")
        trims.append(value - (1 << TRIM_BITS) if value >> (TRIM_BITS - 1) else value)
    return trims


def cluster_trims(image, cluster):
    """Packed trims of one cluster, core 0 of the cluster in the low bits, as the engine reads them."""
    trims = expected_trims(image)[CORES_PER_CLUSTER * cluster:CORES_PER_CLUSTER * (cluster + 1)]
    return sum((trim & ((1 << TRIM_BITS) - 1)) << (TRIM_BITS * m) for m, trim in enumerate(trims))


def unpack_cluster_trims(word):
    items = [(word >> (TRIM_BITS * m)) & ((1 << TRIM_BITS) - 1) for m in range(CORES_PER_CLUSTER)]
    return [item - (1 << TRIM_BITS) if item >> (TRIM_BITS - 1) else item for item in items]


# ============================================================================
# Transfer outcome
# ============================================================================
def write_outcome(image, offset, data, strb=FULL_STROBE, spans_reset=False):
    """PSLVERR of a write and the register image after it.

    A write whose setup phase falls in reset, or that reset meets before it
    completes, is refused and changes nothing.
    """
    register = next((item for item in regmap.REGISTERS if offset in item.offsets()), None)
    if spans_reset or register is None or strb != FULL_STROBE or register.access == "RO":
        return 1, dict(image)
    updated = dict(image)
    if register.access in ("RW", "RWS"):
        updated[offset] = data & register.mask()
    return 0, updated


def core_word(core_vcode, cluster):
    """DVFS_CORE_VCODE word of one cluster from the present codes of every core."""
    return sum(core_vcode[CORES_PER_CLUSTER * cluster + i] << (VCODE_BITS * i)
               for i in range(CORES_PER_CLUSTER))


class CorePins:
    """Present core codes, as the DVFS engine's pins hold them.

    Reset sets every code to the boot code. On every clock edge out of reset
    the pins of one named cluster load the codes given for that cycle."""

    def __init__(self):
        self.assert_reset()

    def assert_reset(self):
        self.codes = [BOOT_CORE_VCODE] * NUM_CORES

    def load(self, cluster, codes):
        self.codes[CORES_PER_CLUSTER * cluster:CORES_PER_CLUSTER * (cluster + 1)] = list(codes)

    def word(self, cluster):
        return core_word(self.codes, cluster)


FAST_STRUCTS = ("margin_cfg", "droop_cfg", "thermal_cfg")
COMPUTATION_STRUCTS = ("act_cfg", "power_cfg", "limit_cfg", "dvfs_cfg")


def expected_status_registers(margin, droop, thermal, power, limit, dvfs, core_vcode):
    """Offset to expected value of every read-only status register.

    core_vcode holds the present code of every core, which the DVFS engine's
    pins hold and the register block copies as they load."""
    words = {}

    def put(name, index, value):
        words[BY_NAME[name].offset + 4 * index] = value

    put("MARGIN_STATE", 0, margin["warning"] | margin["emergency"] << 8 | margin["event_end"] << 16)
    for c in range(NUM_CLUSTERS):
        put("MARGIN_LAST_EVENT", c, margin["last_event"][c])
    put("DROOP_LEVEL_STATE", 0, sum(droop["level"][c] << (4 * c) for c in range(NUM_CLUSTERS)))
    put("DROOP_STRETCH", 0, droop["stretch"])
    for s in range(NUM_SENSORS):
        put("THERMAL_TEMP", s, thermal["temperature"][s])
    put("THERMAL_STATE", 0, thermal["hot"] | thermal["critical"] << 8 | thermal["invalid"] << 16
        | thermal["ext_active"] << 24 | thermal["hot_rise"] << 25 | thermal["crit_rise"] << 26
        | thermal["invalid_rise"] << 27)
    put("SENSOR_INVALID", 0, thermal["invalid"])
    for c in range(NUM_CLUSTERS):
        put("CLUSTER_POWER", c, power["cluster_power"][c])
    put("DIE_POWER", 0, power["die_power"])
    put("POWER_STATE", 0, power["finish_cycle"] | power["overrun"] << 16)
    put("AVERAGE_SHORT", 0, limit["average"][0])
    put("AVERAGE_LONG", 0, limit["average"][1])
    put("HEADROOM_SHORT", 0, limit["headroom"][0])
    put("HEADROOM_LONG", 0, limit["headroom"][1])
    put("LIMIT_STATE", 0, limit["exceeded"] | limit["exceeded_rise"] << 2 | limit["overrun"] << 3
        | limit["clamped"] << 8 | limit["current_limited"] << 16)
    put("LIMIT_FINISH", 0, limit["finish_cycle"])
    for c in range(NUM_CLUSTERS):
        put("LOG_F", c, limit["log_f"][c])
    put("DVFS_RATIO_LO", 0, sum(dvfs["ratio"][c] << (8 * c) for c in range(4)))
    put("DVFS_RATIO_HI", 0, sum(dvfs["ratio"][c + 4] << (8 * c) for c in range(4)))
    put("DVFS_VCODE_LO", 0, sum(dvfs["vcode"][c] << (8 * c) for c in range(4)))
    put("DVFS_VCODE_HI", 0, sum(dvfs["vcode"][c + 4] << (8 * c) for c in range(4)))
    put("DVFS_STATE", 0, dvfs["busy"] | dvfs["fault"] << 8 | dvfs["stuck"] << 16
        | dvfs["timeout_pulse"] << 24 | dvfs["fault_rise"] << 25)
    put("DVFS_FAULT", 0, dvfs["fault"])
    put("DVFS_CORE_REQ", 0, dvfs["core_req"])
    put("DVFS_CORE_UNCERTAIN", 0, dvfs["core_uncertain"])
    for c in range(NUM_CLUSTERS):
        put("DVFS_CORE_VCODE", c, core_word(core_vcode, c))
    put("DVFS_CORE_CAUSE", 0, dvfs["core_cause"])
    return words


# ============================================================================
# Settings commit
# ============================================================================
CTRL_OFFSET = BY_NAME["CTRL"].offset
TABLE_REGISTERS = ("OP_POINT", "CORE_TRIM", "DVFS_DROPOUT")
TABLE_OFFSETS = frozenset(offset for name in TABLE_REGISTERS for offset in BY_NAME[name].offsets())
MAIN_OFFSETS = frozenset(offset for register in regmap.REGISTERS if register.access == "RWS"
                         for offset in register.offsets()) - TABLE_OFFSETS


class CommitModel:
    """Programming and active copies of the two commit banks, one step per clock edge."""

    def __init__(self):
        self.assert_reset()
        self.active = dict(self.program)

    def assert_reset(self):
        self.program = reset_image()
        self.main_pending = False
        self.table_pending = False
        self.table_written = False

    def ctrl(self):
        """CTRL as it reads, COMMIT for the main commit and TABLE for the table commit."""
        return (int(self.main_pending) << field_lsb("CTRL", "COMMIT")
                | int(self.table_pending) << field_lsb("CTRL", "TABLE"))

    def settings(self):
        return expected_settings(self.active)

    def step(self, in_reset, epoch_last, hold, offset=None, data=0):
        """Advance over one edge. offset is the register of a write whose access phase ends there."""
        if in_reset:
            self.assert_reset()
            self.active = dict(self.program)
            return

        main_commit = self.main_pending and epoch_last
        table_commit = self.table_pending and epoch_last and not hold

        # The copies take the programming copies as they were before this edge
        for bank, commit in ((MAIN_OFFSETS, main_commit), (TABLE_OFFSETS, table_commit)):
            if commit:
                for item in bank:
                    self.active[item] = self.program[item]

        error = 1
        if offset is not None:
            error, self.program = write_outcome(self.program, offset, data)
        commit_write = not error and offset == CTRL_OFFSET and bool(data & 1)
        table_write = not error and offset in TABLE_OFFSETS

        # A write in cycle 319 counts as made after the copies of this edge
        written = self.table_written and not table_commit
        self.table_pending = (self.table_pending and not table_commit) or (commit_write and written)
        self.main_pending = (self.main_pending and not epoch_last) or commit_write
        self.table_written = written or table_write


# ============================================================================
# Settings register files
# ============================================================================
POWER_FILE_OFFSETS = (BY_NAME["POWER_LOG_C"].offset, BY_NAME["POWER_LEAK_A"].offset)
LIMIT_FILE_OFFSETS = tuple(
    [BY_NAME[name].offset for name in ("LIMIT_SHORT", "LIMIT_LONG", "ALPHA_SHORT", "ALPHA_LONG",
                                       "KEEP_SHORT", "KEEP_LONG", "CURRENT_MAX", "LIMIT_GAIN")]
    + list(BY_NAME["WEIGHT"].offsets()))


class SettingsFile:
    """Two-slot settings file of one reader, one step per clock edge.

    Per word a slot select, a written flag and a valid flag, as the register
    block holds them. The write buffer of the design is not modelled, because
    it must never change what a read returns.
    """

    def __init__(self, offsets):
        self.offsets = offsets
        self.resets = [reset_image()[offset] for offset in offsets]
        self.assert_reset()

    def assert_reset(self):
        words = len(self.offsets)
        self.select = [0] * words
        self.written = [False] * words
        self.valid = [False] * words
        self.slots = [[None, None] for _ in range(words)]
        self.program = list(self.resets)

    def word(self, offset):
        return self.offsets.index(offset) if offset in self.offsets else None

    def unit_read(self, word):
        """Data a unit read in this cycle returns in the next."""
        if not self.valid[word]:
            return self.resets[word]
        return self.slots[word][self.select[word]]

    def step(self, commit, word=None, data=0):
        """Advance over one edge. word is the word of a write accepted in the ending cycle."""
        for index in range(len(self.offsets)):
            if commit and self.written[index]:
                self.select[index] ^= 1
                self.valid[index] = True
                self.written[index] = False
        if word is not None:
            self.slots[word][1 - self.select[word]] = data
            self.written[word] = True
            self.program[word] = data
