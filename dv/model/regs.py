# ============================================================================
# regs.py : register map model
# ============================================================================

from dataclasses import dataclass, field

ADDRESS_SPACE  = 0x1000
TELEMETRY_BASE = 0xC00
TELEMETRY_END  = 0xCFF
FULL_STROBE    = 0xF

ID_VALUE       = 0x4348_4201
LNS_ZERO       = 0x10000
LNS_ONE        = 0x00000
AVERAGE_ZERO   = 1 << 22
LOG_BOOT_RATIO = 4 << 10
BOOT_RATIO     = 16
BOOT_VCODE     = 64
IRQ_SOURCES    = 14

RO  = "RO"
RW  = "RW"
RWS = "RWS"
W1S = "W1S"
W1C = "W1C"
W1P = "W1P"
WC  = "WC"


@dataclass
class Field:
    name: str
    lsb: int
    width: int
    reset: int = 0
    signed: bool = False

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    address: int
    access: str
    fields: list = field(default_factory=list)

    @property
    def mask(self):
        bits = 0
        for item in self.fields:
            bits |= item.mask
        return bits

    @property
    def reset(self):
        word = 0
        for item in self.fields:
            word |= (item.reset << item.lsb) & item.mask
        return word

    @property
    def writable(self):
        return self.access != RO

    @property
    def shadowed(self):
        return self.access == RWS

    def field(self, name):
        for item in self.fields:
            if item.name == name:
                return item
        raise KeyError(f"{self.name} has no field {name}")

    def get_field(self, word, name):
        item = self.field(name)
        value = (word & item.mask) >> item.lsb
        if item.signed and value >> (item.width - 1):
            value -= 1 << item.width
        return value

    def set_field(self, word, name, value):
        item = self.field(name)
        return (word & ~item.mask) | ((value << item.lsb) & item.mask)


def _fields(*spec):
    return [Field(*entry) for entry in spec]


def _build():
    regs = []

    def add(name, address, access, *fields):
        regs.append(Register(name, address, access, list(fields)))

    def lns(name, address, reset):
        add(name, address, RWS, Field("LNS", 0, 17, reset))

    def log(name, address, reset):
        add(name, address, RWS, Field("LOG", 0, 15, reset, True))

    # Global
    add("ID", 0x000, RO, Field("ID", 0, 32, ID_VALUE))
    add("CTRL", 0x004, W1S, Field("COMMIT", 0, 1), Field("TABLE", 1, 1))
    add("TIMESTAMP", 0x008, RO, Field("TIMESTAMP", 0, 32))
    add("IRQ_STATUS", 0x010, W1C, Field("STATUS", 0, IRQ_SOURCES))
    add("IRQ_ENABLE", 0x014, RW, Field("ENABLE", 0, IRQ_SOURCES))
    add("LNS_STATUS", 0x018, W1C, Field("OVERFLOW", 0, 1), Field("UNDERFLOW", 1, 1))
    for n in range(8):
        add(f"DROOP_COUNT{n}", 0x040 + 4 * n, WC, Field("COUNT", 0, 16))
    add("DVFS_TIMEOUT_COUNT", 0x060, WC, Field("COUNT", 0, 16))
    add("POWER_OVERRUN_COUNT", 0x064, WC, Field("COUNT", 0, 16))
    add("LIMIT_OVERRUN_COUNT", 0x068, WC, Field("COUNT", 0, 16))

    # Fast-path settings
    add("MARGIN_DEBOUNCE", 0x100, RW, Field("DEBOUNCE", 0, 8, 4))
    for n in range(8):
        add(f"MARGIN_THRESHOLD{n}", 0x120 + 4 * n, RW, Field("WARN", 0, 6), Field("EMERG", 8, 6))
    add("DROOP_LEVEL", 0x140, RW,
        Field("WARN_LEVEL", 0, 3), Field("CRIT_LEVEL", 4, 3), Field("EXT_LEVEL", 8, 3))
    add("DROOP_TIMING", 0x144, RW, Field("HOLD", 0, 16, 64), Field("DWELL", 16, 16, 32))
    add("DROOP_SLOT", 0x148, RW, Field("SLOT_LEN", 0, 8, 8))
    add("THERMAL_CTRL", 0x180, RW,
        Field("FILTER_SHIFT", 0, 3, 3), Field("EXT_IN_ENABLE", 4, 1),
        Field("EXT_OUT_SELECT", 8, 4), Field("INVALID_LIMIT", 16, 8, 4))
    add("THERMAL_HOT", 0x184, RW, Field("SET", 0, 10, 1022), Field("CLEAR", 16, 10, 1022))
    add("THERMAL_CRIT", 0x188, RW, Field("SET", 0, 10, 1022), Field("CLEAR", 16, 10, 1022))

    # Computation settings
    add("ACT_MANTISSA", 0x200, RWS, *[Field(f"MANTISSA_{e}", 4 * e, 4) for e in range(8)])
    add("ACT_SHIFT", 0x204, RWS, *[Field(f"SHIFT_{e}", 4 * e, 3) for e in range(8)])
    add("POWER_SCALE", 0x300, RWS,
        Field("ACT_EXPONENT", 0, 6, 0, True), Field("VOLT_EXPONENT", 8, 6, 0, True),
        Field("VOLT_OFFSET", 16, 8))
    add("POWER_LEAK", 0x304, RWS,
        Field("B_COEF", 0, 8, 0, True), Field("B_SHIFT", 8, 4),
        Field("C_COEF", 16, 8, 0, True), Field("C_SHIFT", 24, 4))
    lns("POWER_LOG_C", 0x320, LNS_ZERO)
    lns("POWER_LEAK_A", 0x340, LNS_ZERO)
    add("LIMIT_CTRL", 0x400, RWS, Field("ENABLE", 0, 1))
    lns("LIMIT_SHORT", 0x404, LNS_ZERO)
    lns("LIMIT_LONG", 0x408, LNS_ZERO)
    lns("ALPHA_SHORT", 0x40C, LNS_ZERO)
    lns("ALPHA_LONG", 0x410, LNS_ZERO)
    lns("KEEP_SHORT", 0x414, LNS_ONE)
    lns("KEEP_LONG", 0x418, LNS_ONE)
    lns("CURRENT_MAX", 0x41C, LNS_ZERO)
    add("LIMIT_GAIN", 0x420, RWS, Field("COEF", 0, 8, 0, True), Field("SHIFT", 8, 4))
    log("LOG_F_HOT", 0x424, 0x1000)
    log("LOG_F_EXT", 0x428, 0x1000)
    log("LOG_F_SAFE", 0x42C, 0x1000)
    for n in range(8):
        lns(f"WEIGHT{n}", 0x440 + 4 * n, LNS_ONE)
    log("LOG_F_MIN", 0x460, 0x0000)
    log("LOG_F_MAX", 0x480, 0x2000)
    add("DVFS_CTRL", 0x500, RWS, Field("MANUAL_ENABLE", 0, 1), Field("VOLT_SLEW", 4, 3))
    add("DVFS_TIMEOUT", 0x504, RWS, Field("VOLT", 0, 16, 1024), Field("PLL", 16, 16, 1024))
    add("DVFS_DRAIN", 0x508, RWS, Field("DRAIN_TIME", 0, 16, 1024))
    add("DVFS_CAP_RATIO", 0x50C, RWS,
        Field("SAFE", 0, 8, BOOT_RATIO), Field("HOT", 8, 8, BOOT_RATIO), Field("EXT", 16, 8, BOOT_RATIO))
    add("MANUAL_RATIO_LO", 0x510, RWS, *[Field(f"RATIO_{n}", 8 * n, 8, BOOT_RATIO) for n in range(4)])
    add("MANUAL_RATIO_HI", 0x514, RWS, *[Field(f"RATIO_{n + 4}", 8 * n, 8, BOOT_RATIO) for n in range(4)])
    add("DVFS_CORE", 0x518, RWS, Field("CORE_TIMEOUT", 0, 16, 1024), Field("CORE_SLEW", 16, 3))
    for i in range(16):
        add(f"OP_POINT{i}", 0x540 + 4 * i, RWS, Field("RATIO", 0, 8, 255), Field("VCODE", 8, 8, BOOT_VCODE))
    for j in range(4):
        add(f"CORE_TRIM{j}", 0x580 + 4 * j, RWS, *[Field(f"TRIM_{i}", 4 * i, 4, 0, True) for i in range(8)])
    add("DVFS_DROPOUT", 0x590, RWS, Field("DROPOUT", 0, 6))

    # Status
    add("MARGIN_STATE", 0x600, RO,
        Field("WARNING", 0, 8), Field("EMERGENCY", 8, 8), Field("EVENT_END", 16, 8))
    for n in range(8):
        add(f"MARGIN_LAST_EVENT{n}", 0x620 + 4 * n, RO, Field("MIN_CODE", 0, 6), Field("TIMESTAMP", 6, 23))
    add("DROOP_LEVEL_STATE", 0x640, RO, *[Field(f"LEVEL_{n}", 4 * n, 3) for n in range(8)])
    add("DROOP_STRETCH", 0x644, RO, Field("STRETCH", 0, 8))
    for n in range(8):
        add(f"THERMAL_TEMP{n}", 0x680 + 4 * n, RO, Field("TEMPERATURE", 0, 10))
    add("THERMAL_STATE", 0x6A0, RO,
        Field("HOT", 0, 8), Field("CRITICAL", 8, 8), Field("INVALID", 16, 8), Field("EXT_ACTIVE", 24, 1),
        Field("HOT_RISE", 25, 1), Field("CRIT_RISE", 26, 1), Field("INVALID_RISE", 27, 1))
    add("SENSOR_INVALID", 0x6A4, W1P, Field("INVALID", 0, 8))
    for n in range(8):
        add(f"CLUSTER_POWER{n}", 0x700 + 4 * n, RO, Field("LNS", 0, 17, LNS_ZERO))
    add("DIE_POWER", 0x720, RO, Field("LNS", 0, 17, LNS_ZERO))
    add("POWER_STATE", 0x724, RO, Field("FINISH_CYCLE", 0, 9), Field("OVERRUN", 16, 1))
    add("AVERAGE_SHORT", 0x800, RO, Field("AVERAGE", 0, 23, AVERAGE_ZERO))
    add("AVERAGE_LONG", 0x804, RO, Field("AVERAGE", 0, 23, AVERAGE_ZERO))
    add("HEADROOM_SHORT", 0x808, RO, Field("LNS", 0, 17, LNS_ZERO))
    add("HEADROOM_LONG", 0x80C, RO, Field("LNS", 0, 17, LNS_ZERO))
    add("LIMIT_STATE", 0x810, RO,
        Field("EXCEEDED", 0, 2), Field("EXCEEDED_RISE", 2, 1), Field("OVERRUN", 3, 1),
        Field("CLAMPED", 8, 8), Field("CURRENT_LIMITED", 16, 8))
    add("LIMIT_FINISH", 0x814, RO, Field("FINISH_CYCLE", 0, 9))
    for n in range(8):
        add(f"LOG_F{n}", 0x820 + 4 * n, RO, Field("LOG", 0, 15, LOG_BOOT_RATIO, True))
    add("DVFS_RATIO_LO", 0x900, RO, *[Field(f"RATIO_{n}", 8 * n, 8, BOOT_RATIO) for n in range(4)])
    add("DVFS_RATIO_HI", 0x904, RO, *[Field(f"RATIO_{n + 4}", 8 * n, 8, BOOT_RATIO) for n in range(4)])
    add("DVFS_VCODE_LO", 0x908, RO, *[Field(f"VCODE_{n}", 8 * n, 8, BOOT_VCODE) for n in range(4)])
    add("DVFS_VCODE_HI", 0x90C, RO, *[Field(f"VCODE_{n + 4}", 8 * n, 8, BOOT_VCODE) for n in range(4)])
    add("DVFS_STATE", 0x910, RO,
        Field("BUSY", 0, 8), Field("FAULT", 8, 8), Field("STUCK", 16, 8),
        Field("TIMEOUT", 24, 1), Field("FAULT_RISE", 25, 1))
    add("DVFS_FAULT", 0x914, W1P, Field("FAULT", 0, 8))
    add("DVFS_CORE_REQ", 0x918, RO, Field("REQ", 0, 32))
    add("DVFS_CORE_UNCERTAIN", 0x91C, RO, Field("UNCERTAIN", 0, 32))
    for n in range(8):
        add(f"DVFS_CORE_VCODE{n}", 0x920 + 4 * n, RO, *[Field(f"VCODE_{i}", 8 * i, 8, BOOT_VCODE) for i in range(4)])
    add("DVFS_CORE_CAUSE", 0x940, RO, Field("CAUSE", 0, 32))

    # Telemetry
    for n in range(8):
        add(f"ENERGY_LO{n}", TELEMETRY_BASE + 8 * n, RO, Field("ENERGY", 0, 32))
        add(f"ENERGY_HI{n}", TELEMETRY_BASE + 8 * n + 4, RO, Field("ENERGY", 0, 32))
    add("DROOP_LOG_POP", 0xC40, RO, Field("ENTRY", 0, 32))
    add("DROOP_LOG_COUNT", 0xC44, RO, Field("COUNT", 0, 6))
    add("DROOP_LOG_DROPS", 0xC48, WC, Field("COUNT", 0, 16))
    add("DROOP_LOG_LEVEL", 0xC4C, RW, Field("LEVEL", 0, 6, 16))
    return regs


REGISTERS = _build()

# Interrupt sources, bit numbers of IRQ_STATUS and IRQ_ENABLE
IRQ_DROOP_END      = 0
IRQ_EMERGENCY      = 1
IRQ_HOT            = 2
IRQ_CRITICAL       = 3
IRQ_SENSOR_INVALID = 4
IRQ_POWER_OVERRUN  = 5
IRQ_LIMIT_OVERRUN  = 6
IRQ_LIMIT_EXCEEDED = 7
IRQ_DVFS_FAULT     = 8
IRQ_DVFS_TIMEOUT   = 9
IRQ_LNS_OVERFLOW   = 10
IRQ_LNS_UNDERFLOW  = 11
IRQ_LOG_LEVEL      = 12
IRQ_LOG_DROP       = 13
IRQ_ALL            = (1 << IRQ_SOURCES) - 1


class RegisterMap:
    """Register map with a mirror of what firmware has written.

    The mirror holds the programming copy of every RW and RWS register, and
    the active copy of every RWS register as it stands after the commits the
    model has seen. Status registers are not mirrored.
    """

    COMMIT_FIELD = ("CTRL", "COMMIT")

    def __init__(self):
        self.by_name = {reg.name: reg for reg in REGISTERS}
        self.by_address = {reg.address: reg for reg in REGISTERS}
        self.table_addresses = {reg.address for reg in REGISTERS
                                if reg.name.startswith(("OP_POINT", "CORE_TRIM", "DVFS_DROPOUT"))}
        self.reset()

    def reset(self):
        self.program = {reg.address: reg.reset for reg in REGISTERS if reg.access in (RW, RWS)}
        self.active = {reg.address: reg.reset for reg in REGISTERS if reg.access == RWS}
        self.commit_writes = []
        self.table_writes = []
        self.table_written = False
        self.last_table_write = None
        self.last_write = {}
        self.commits = 0
        self.table_commits = 0

    def lookup(self, name):
        return self.by_name[name]

    def __iter__(self):
        return iter(REGISTERS)

    # ========================================================================
    # Transfer outcome
    # ========================================================================
    def defined(self, address):
        if address % 4 or address >= ADDRESS_SPACE:
            return False
        return address in self.by_address

    def write_error(self, address, strb=FULL_STROBE, spans_reset=False):
        if spans_reset or not self.defined(address):
            return True
        if strb != FULL_STROBE:
            return True
        return not self.by_address[address].writable

    def read_error(self, address, spans_reset=False):
        return spans_reset or not self.defined(address)

    def expected_read(self, address):
        """Read value of a mirrored register, or None where it depends on a unit."""
        if not self.defined(address):
            return 0
        reg = self.by_address[address]
        if address in self.program:
            return self.program[address]
        if reg.name == "ID":
            return ID_VALUE
        return None

    # ========================================================================
    # Mirror
    # ========================================================================
    def mirror_word(self, address):
        return self.program.get(address, 0)

    def apb_write(self, address, value, strb, cycle=None, spans_reset=False):
        """Update the mirror for a write. Returns the expected PSLVERR.

        A transfer whose setup phase falls in reset, or that reset meets, is
        refused and has no effect.
        """
        if self.write_error(address, strb, spans_reset):
            return True
        reg = self.by_address[address]
        if address in self.program:
            self.last_write[address] = (cycle, self.program[address])
            self.program[address] = value & reg.mask
        if address in self.table_addresses:
            self.table_written = True
            self.last_table_write = cycle
        if reg.name == "CTRL" and value & 1:
            self.commit_writes.append(cycle)
            if self.table_written:
                self.table_writes.append(cycle)
        return False

    @property
    def commit_pending(self):
        return bool(self.commit_writes or self.table_writes)

    def commit_pending_in(self, cycle):
        """CTRL.COMMIT as it reads in `cycle`, a main commit pending."""
        return any(when is None or when < cycle for when in self.commit_writes)

    def table_pending_in(self, cycle):
        """CTRL.TABLE as it reads in `cycle`, a table commit pending (commit_pending_o)."""
        return any(when is None or when < cycle for when in self.table_writes)

    def boundary(self, cycle, hold=False):
        """Boundary edge ending `cycle` (an epoch cycle 319). Returns True when a bank loads.

        A commit or a programming write accepted in that same cycle is left
        for the next boundary. The main bank loads whenever a main commit is
        due, and the table bank (operating points, core trims and dropout)
        only when `hold` (a DVFS lower, frequency raise or core step in
        flight) is low.
        """
        def due(writes):
            return any(when is None or when < cycle for when in writes)

        def later(writes):
            return [when for when in writes if when is not None and when >= cycle]

        loaded = False
        if due(self.commit_writes):
            self.commit_writes = later(self.commit_writes)
            self._load(cycle, table=False)
            loaded = True
        # A COMMIT in the boundary cycle counts this table commit as its last one
        if due(self.table_writes) and not hold:
            self.table_writes = []
            self._load(cycle, table=True)
            self.table_written = self.last_table_write == cycle
            self.table_commits += 1
            loaded = True
        if loaded:
            self.commits += 1
        return loaded

    def _load(self, cycle, table):
        for address in self.active:
            if (address in self.table_addresses) != table:
                continue
            written, previous = self.last_write.get(address, (None, None))
            self.active[address] = previous if written == cycle else self.program[address]

    def active_field(self, name, field_name):
        reg = self.by_name[name]
        return reg.get_field(self.active[reg.address], field_name)

    def program_field(self, name, field_name):
        reg = self.by_name[name]
        return reg.get_field(self.program[reg.address], field_name)
