# ============================================================================
# power.py : activity, conversion and power model reference
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from model import lns
from model.lns import Lns

NUM_CORES         = 32
NUM_CLUSTERS      = 8
CORES_PER_CLUSTER = 4
NUM_EVENTS        = 8
ACTIVITY_MAX      = (1 << 24) - 1

# Sums of cores 29 to 31 arrive in epoch cycles 0 to 2 of the run epoch and
# are converted with the window exponent, which holds the value of cycle 319
LATE_CORE         = 29

# ============================================================================
# Request cycles of a run
# ============================================================================
# Epoch cycle of every request, by result and cluster, core or tree index.
# The requests run from cycle 14 ahead of the limit items, with gaps in front
# of some rounds.
RUN_START = 14
SCHEDULE  = {
    "t":   [14 + c for c in range(8)],
    "w":   [22 + 5 * c for c in range(8)],
    "f":   [23 + 5 * (k // 4) + k % 4 for k in range(32)],
    "u":   [62 + c for c in range(8)],
    "G":   [72 + 5 * c for c in range(8)],
    "i":   [73 + 5 * (k // 4) + k % 4 for k in range(32)],
    "x":   [112 + 2 * c for c in range(8)],
    "y":   [113 + 2 * c for c in range(8)],
    "h":   [128 + c for c in range(8)],
    "z":   [136 + c for c in range(8)],
    "I":   [146 + c for c in range(8)],
    "P":   [156 + c for c in range(8)],
    "d":   [170 + j for j in range(4)],
    "e":   [182 + j for j in range(2)],
    "die": [193],
}
LAST_REQUEST = SCHEDULE["die"][0]

# ============================================================================
# Input reads of a run
# ============================================================================
# A run takes each code in the cycle before its conversion request and each
# temperature in the cycle that forms its SCALE request, once per run. Nothing
# is copied at the boundary.
RAIL_CONVERSION  = [4 + c for c in range(NUM_CLUSTERS)]
CORE_CONVERSION  = [12 + k for k in range(NUM_CORES)]
RAIL_READ        = [cycle - 1 for cycle in RAIL_CONVERSION]
CORE_READ        = [cycle - 1 for cycle in CORE_CONVERSION]
TEMPERATURE_READ = [cycle - 1 for cycle in SCHEDULE["t"]]
FIRST_READ       = min(RAIL_READ + CORE_READ + TEMPERATURE_READ)
LAST_READ        = max(RAIL_READ + CORE_READ + TEMPERATURE_READ)


@dataclass
class RunInputs:
    """Codes and temperatures as one run reads them, None where not read yet."""
    vcode: list       = field(default_factory=lambda: [None] * NUM_CLUSTERS)
    core_vcode: list  = field(default_factory=lambda: [None] * NUM_CORES)
    temperature: list = field(default_factory=lambda: [None] * NUM_CLUSTERS)

    def take(self, epoch_cycle: int, vcode: list, core_vcode: list, temperature: list) -> bool:
        """Keep the values that a run reads in `epoch_cycle`. Returns whether any changed."""
        changed = False
        for reads, values, kept in ((RAIL_READ, vcode, self.vcode),
                                    (CORE_READ, core_vcode, self.core_vcode),
                                    (TEMPERATURE_READ, temperature, self.temperature)):
            for index, cycle in enumerate(reads):
                if cycle == epoch_cycle and kept[index] != int(values[index]):
                    kept[index] = int(values[index])
                    changed = True
        return changed

    def complete(self) -> bool:
        return None not in self.vcode + self.core_vcode + self.temperature


def request_offsets() -> frozenset:
    """Cycles of every power request after the run start."""
    return frozenset(cycle - RUN_START for cycles in SCHEDULE.values() for cycle in cycles)


@dataclass
class PowerSettings:
    """Active activity weights and power coefficients, as register fields."""
    mantissa: list     = field(default_factory=lambda: [0] * NUM_EVENTS)
    shift: list        = field(default_factory=lambda: [0] * NUM_EVENTS)
    act_exponent: int  = 0
    volt_exponent: int = 0
    volt_offset: int   = 0
    leak_b_coef: int   = 0
    leak_b_shift: int  = 0
    leak_c_coef: int   = 0
    leak_c_shift: int  = 0
    log_c: Lns         = lns.ONE
    leak_a: Lns        = lns.ONE

    # ------------------------------------------------------------------------
    # Register words
    # ------------------------------------------------------------------------
    def act_mantissa_word(self) -> int:
        return sum((m & 0xF) << (4 * e) for e, m in enumerate(self.mantissa))

    def act_shift_word(self) -> int:
        return sum((s & 0x7) << (4 * e) for e, s in enumerate(self.shift))

    def scale_word(self) -> int:
        return ((self.act_exponent & 0x3F) | ((self.volt_exponent & 0x3F) << 8)
                | ((self.volt_offset & 0xFF) << 16))

    def leak_word(self) -> int:
        return ((self.leak_b_coef & 0xFF) | ((self.leak_b_shift & 0xF) << 8)
                | ((self.leak_c_coef & 0xFF) << 16) | ((self.leak_c_shift & 0xF) << 24))

    def registers(self) -> dict:
        """Register name to value for every power and activity setting."""
        return {
            "ACT_MANTISSA": self.act_mantissa_word(),
            "ACT_SHIFT":    self.act_shift_word(),
            "POWER_SCALE":  self.scale_word(),
            "POWER_LEAK":   self.leak_word(),
            "POWER_LOG_C":  self.log_c.pack(),
            "POWER_LEAK_A": self.leak_a.pack(),
        }


def power_settings_from(regs) -> PowerSettings:
    """Active activity and power settings of the register model."""
    def field(name, item):
        return regs.active_field(name, item)

    def word(name):
        return Lns.unpack(regs.active[regs.lookup(name).address])

    return PowerSettings(
        mantissa=[field("ACT_MANTISSA", f"MANTISSA_{e}") for e in range(NUM_EVENTS)],
        shift=[field("ACT_SHIFT", f"SHIFT_{e}") for e in range(NUM_EVENTS)],
        act_exponent=field("POWER_SCALE", "ACT_EXPONENT"),
        volt_exponent=field("POWER_SCALE", "VOLT_EXPONENT"),
        volt_offset=field("POWER_SCALE", "VOLT_OFFSET"),
        leak_b_coef=field("POWER_LEAK", "B_COEF"), leak_b_shift=field("POWER_LEAK", "B_SHIFT"),
        leak_c_coef=field("POWER_LEAK", "C_COEF"), leak_c_shift=field("POWER_LEAK", "C_SHIFT"),
        log_c=word("POWER_LOG_C"), leak_a=word("POWER_LEAK_A"))


# ============================================================================
# Activity accumulator
# ============================================================================
def weights(settings: PowerSettings) -> np.ndarray:
    return np.array(settings.mantissa, dtype=np.int64) << np.array(settings.shift, dtype=np.int64)


def activity(counts: np.ndarray, settings: PowerSettings) -> np.ndarray:
    """Closed window sums per core from event counts [core][event]."""
    total = np.asarray(counts, dtype=np.int64) @ weights(settings)
    return np.minimum(total, ACTIVITY_MAX)


# ============================================================================
# Power sequencer
# ============================================================================
@dataclass
class PowerResult:
    core: np.ndarray
    cluster: np.ndarray
    die: float
    log_v: np.ndarray
    cluster_bound: np.ndarray
    die_bound: float
    current: np.ndarray = None
    leakage: np.ndarray = None


def _log2(value: float) -> float:
    return -np.inf if value <= 0 else float(np.log2(value))


def core_codes(vcode: list, core_vcode: list = None) -> list:
    """Present code of every core, the code of its cluster rail where none is given."""
    if core_vcode is None:
        return [int(vcode[k // CORES_PER_CLUSTER]) for k in range(NUM_CORES)]
    return [int(code) for code in core_vcode]


def highest_codes(core_vcode: list) -> list:
    return [max(core_vcode[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)])
            for c in range(NUM_CLUSTERS)]


def volts(code: int, settings: PowerSettings) -> float:
    """V' of a voltage code, with the offset taken as a 9-bit sum."""
    return (int(code) + settings.volt_offset) * 2.0 ** settings.volt_exponent


def power(sums: np.ndarray, vcode: list, temperature: list, settings: PowerSettings,
          window_settings: PowerSettings = None, core_vcode: list = None) -> PowerResult:
    """Ideal float64 powers and currents with their error bounds in ulp of the log.

    `vcode` holds the rail codes and `core_vcode` the present core codes, each
    as the run reads it (RAIL_READ, CORE_READ). `settings` are those of the run
    epoch.
    Every sum is converted with the activity exponent of `window_settings`,
    those of the epoch the window closed in.
    """
    window_settings = window_settings or settings
    core_vcode = core_codes(vcode, core_vcode)
    highest = highest_codes(core_vcode)
    rail = np.array([volts(code, settings) for code in vcode])
    log_v = np.array([_log2(v) for v in rail])
    capacitance = 0.0 if settings.log_c.zero else 2.0 ** settings.log_c.log2

    # Core currents, A_k x C x V'_k
    exponent = window_settings.act_exponent
    activity = np.asarray(sums, dtype=np.float64) * 2.0 ** exponent
    core = activity * capacitance * np.array([volts(code, settings) for code in core_vcode])

    # Leakage power at the highest core code, with bT and cV taken on raw codes in the log
    # field, and its current at that code
    leakage = np.zeros(NUM_CLUSTERS)
    for c in range(NUM_CLUSTERS):
        if settings.leak_a.zero:
            continue
        b_term, _, _ = lns.scale(Lns(False, 0, int(temperature[c])), settings.leak_b_coef,
                                 settings.leak_b_shift)
        c_term, _, _ = lns.scale(Lns(False, 0, int(highest[c])), settings.leak_c_coef,
                                 settings.leak_c_shift)
        highest_volts = volts(highest[c], settings)
        if b_term.zero or c_term.zero or highest_volts == 0.0:
            continue
        log_leak = settings.leak_a.log + b_term.log + c_term.log
        leakage[c] = 2.0 ** (log_leak / 1024.0) / highest_volts

    # Cluster current and power. Each of the three conversions of a term (activity, core
    # voltage, rail voltage) and each of the three sums on its way is within 1 ulp.
    current = core.reshape(NUM_CLUSTERS, CORES_PER_CLUSTER).sum(axis=1) + leakage
    cluster = current * rail
    cluster_bound = np.full(NUM_CLUSTERS, 3.0 + 3.0)
    die = float(cluster.sum())
    return PowerResult(core, cluster, die, log_v, cluster_bound, 3.0 + 3.0 + 3.0, current, leakage)


def ulp_error(word: int, expected: float) -> float:
    """Distance of a register LNS word from a positive value, in ulp of the log."""
    got = Lns.unpack(word)
    if expected <= 0:
        return 0.0 if got.zero else np.inf
    if got.zero or got.sign:
        return np.inf
    return abs(got.log - np.log2(expected) * 1024)


# ============================================================================
# Power sequencer run, one LNS request at a time
# ============================================================================
@dataclass
class PowerRun:
    cluster: list
    die: Lns
    log_v: list
    flags: list
    current: list = None
    leakage: list = None
    log_core: list = None


def converted(value: int, exponent: int) -> Lns:
    """Log converter result, within one ulp of the design's."""
    if value <= 0:
        return lns.ZERO
    return Lns.from_log2(float(np.log2(value)) + exponent)


def raw(code: int) -> Lns:
    return Lns(False, 0, int(code))


def run(sums, vcode: list, temperature: list, settings: PowerSettings,
        window_settings: PowerSettings = None, band: int = 0, core_vcode: list = None,
        log_a: list = None) -> PowerRun:
    """Words of one run in request order, with the flags of every request.

    `flags` lists (request cycle after the run start, overflow, underflow,
    settled) for every request that flags, and with a band set for every
    request whose flags could change with its operands moved by that many
    ulp. `log_a` replaces the converted activities where a test knows them
    exactly.
    """
    window_settings = window_settings or settings
    core_vcode = core_codes(vcode, core_vcode)
    highest = highest_codes(core_vcode)
    flags = []

    def op(name, function, *words, exact=False, **options):
        word, overflow, underflow = function(*words, **options)
        settled = exact or not band or lns.flags_settled(function, words, band, **options)
        if overflow or underflow or not settled:
            kind, index = name
            flags.append((SCHEDULE[kind][index] - RUN_START, overflow, underflow, settled))
        return word

    # Conversions
    if log_a is None:
        log_a = [converted(int(value), window_settings.act_exponent) for value in sums]

    def log_volts(code):
        return converted(int(code) + settings.volt_offset, settings.volt_exponent)

    log_v = [log_volts(vcode[c]) for c in range(NUM_CLUSTERS)]
    log_core = [log_volts(code) for code in core_vcode]
    log_highest = [log_volts(code) for code in highest]

    # Leakage current at the highest core code
    leakage = []
    for c in range(NUM_CLUSTERS):
        scale_t = op(("t", c), lns.scale, raw(temperature[c]), coef=settings.leak_b_coef,
                     shift=settings.leak_b_shift, exact=True)
        scale_v = op(("w", c), lns.scale, raw(highest[c]), coef=settings.leak_c_coef,
                     shift=settings.leak_c_shift, exact=True)
        leak = op(("u", c), lns.mul, settings.leak_a, scale_t)
        leak = op(("G", c), lns.mul, leak, scale_v)
        # A zero divisor takes a zero dividend, so an unpowered cluster gives no leakage
        dividend = lns.ZERO if log_highest[c].zero else leak
        leakage.append(op(("h", c), lns.div, dividend, log_highest[c]))

    # Core currents
    core = []
    for k in range(NUM_CORES):
        factor = op(("f", k), lns.mul, settings.log_c, log_core[k])
        core.append(op(("i", k), lns.mul, log_a[k], factor))

    # Cluster currents, powers and the die tree
    cluster, current = [], []
    for c in range(NUM_CLUSTERS):
        first = op(("x", c), lns.add, core[4 * c], core[4 * c + 1])
        second = op(("y", c), lns.add, core[4 * c + 2], core[4 * c + 3])
        dynamic = op(("z", c), lns.add, first, second)
        current.append(op(("I", c), lns.add, dynamic, leakage[c]))
        cluster.append(op(("P", c), lns.mul, current[c], log_v[c]))
    pairs = [op(("d", j), lns.add, cluster[2 * j], cluster[2 * j + 1]) for j in range(4)]
    halves = [op(("e", j), lns.add, pairs[2 * j], pairs[2 * j + 1]) for j in range(2)]
    die = op(("die", 0), lns.add, halves[0], halves[1])
    flags.sort()
    return PowerRun(cluster, die, log_v, flags, current, leakage, log_core)
