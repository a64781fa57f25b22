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


def _log2(value: float) -> float:
    return -np.inf if value <= 0 else float(np.log2(value))


def power(sums: np.ndarray, vcode: list, temperature: list, settings: PowerSettings,
          window_settings: PowerSettings = None) -> PowerResult:
    """Ideal float64 powers with their error bounds in ulp of the log.

    `settings` are those of the run epoch. Every sum is converted with the
    activity exponent of `window_settings`, those of the epoch the window closed in.
    """
    window_settings = window_settings or settings
    codes = np.array(vcode, dtype=np.float64) + settings.volt_offset
    volts = codes * 2.0 ** settings.volt_exponent
    log_v = np.array([_log2(v) for v in volts])
    log_c = np.full(NUM_CLUSTERS, -np.inf if settings.log_c.zero else settings.log_c.log2)

    # Dynamic power per core
    exponent = window_settings.act_exponent
    log_act = np.array([_log2(s * 2.0 ** exponent) for s in sums])
    cluster_of = np.arange(NUM_CORES) // CORES_PER_CLUSTER
    log_core = log_act + log_c[cluster_of] + 2.0 * log_v[cluster_of]
    core = np.exp2(log_core)

    # Leakage, with bT and cV taken on raw codes in the log field
    leak = np.zeros(NUM_CLUSTERS)
    for c in range(NUM_CLUSTERS):
        if settings.leak_a.zero:
            continue
        b_term, _, _ = lns.scale(Lns(False, 0, int(temperature[c])), settings.leak_b_coef,
                                 settings.leak_b_shift)
        c_term, _, _ = lns.scale(Lns(False, 0, int(vcode[c])), settings.leak_c_coef,
                                 settings.leak_c_shift)
        if b_term.zero or c_term.zero:
            continue
        log_leak = settings.leak_a.log + b_term.log + c_term.log
        leak[c] = 2.0 ** (log_leak / 1024.0)

    # Cluster and die sums, each ADD within 1 ulp of its exact value
    cluster = core.reshape(NUM_CLUSTERS, CORES_PER_CLUSTER).sum(axis=1) + leak
    cluster_bound = np.full(NUM_CLUSTERS, 3.0 + 3.0)
    die = float(cluster.sum())
    return PowerResult(core, cluster, die, log_v, cluster_bound, 3.0 + 3.0 + 3.0)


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


def converted(value: int, exponent: int) -> Lns:
    """Log converter result, within one ulp of the design's."""
    if value <= 0:
        return lns.ZERO
    return Lns.from_log2(float(np.log2(value)) + exponent)


def raw(code: int) -> Lns:
    return Lns(False, 0, int(code))


def run(sums, vcode: list, temperature: list, settings: PowerSettings,
        window_settings: PowerSettings = None, band: int = 0) -> PowerRun:
    """Words of one run in request order, with the flags of every request.

    `flags` lists (request cycle after the run start, overflow, underflow,
    settled) for every request that flags, and with a band set for every
    request whose flags could change with its operands moved by that many ulp.
    """
    window_settings = window_settings or settings
    flags = []

    def op(cycle, function, *words, exact=False, **options):
        word, overflow, underflow = function(*words, **options)
        settled = exact or not band or lns.flags_settled(function, words, band, **options)
        if overflow or underflow or not settled:
            flags.append((cycle, overflow, underflow, settled))
        return word

    # Conversions
    log_a = [converted(int(value), window_settings.act_exponent) for value in sums]
    log_v = [converted(int(vcode[c]) + settings.volt_offset, settings.volt_exponent)
             for c in range(NUM_CLUSTERS)]

    # Factors
    scale_t, square = [], []
    for c in range(NUM_CLUSTERS):
        scale_t.append(op(2 * c, lns.scale, raw(temperature[c]), coef=settings.leak_b_coef,
                          shift=settings.leak_b_shift, exact=True))
        square.append(op(2 * c + 1, lns.mul, log_v[c], log_v[c]))
    leak, factor, scale_v = [], [], []
    for c in range(NUM_CLUSTERS):
        leak.append(op(16 + 3 * c, lns.mul, settings.leak_a, scale_t[c]))
        factor.append(op(17 + 3 * c, lns.mul, settings.log_c, square[c]))
        scale_v.append(op(18 + 3 * c, lns.scale, raw(vcode[c]), coef=settings.leak_c_coef,
                          shift=settings.leak_c_shift, exact=True))

    # Core powers and pair sums
    core = [None] * NUM_CORES
    leakage, first = [], []
    for c in range(NUM_CLUSTERS):
        leakage.append(op(40 + 3 * c, lns.mul, leak[c], scale_v[c]))
        for i in (0, 1):
            core[4 * c + i] = op(41 + 3 * c + i, lns.mul, log_a[4 * c + i], factor[c])
    for c in range(NUM_CLUSTERS):
        first.append(op(64 + 3 * c, lns.add, core[4 * c], core[4 * c + 1]))
        for i in (2, 3):
            core[4 * c + i] = op(63 + 3 * c + i, lns.mul, log_a[4 * c + i], factor[c])

    # Cluster and die trees
    second = [op(90 + c, lns.add, core[4 * c + 2], core[4 * c + 3]) for c in range(NUM_CLUSTERS)]
    dynamic = [op(100 + c, lns.add, first[c], second[c]) for c in range(NUM_CLUSTERS)]
    cluster = [op(110 + c, lns.add, dynamic[c], leakage[c]) for c in range(NUM_CLUSTERS)]
    pairs = [op(127 + j, lns.add, cluster[2 * j], cluster[2 * j + 1]) for j in range(4)]
    halves = [op(139 + j, lns.add, pairs[2 * j], pairs[2 * j + 1]) for j in range(2)]
    die = op(150, lns.add, halves[0], halves[1])
    return PowerRun(cluster, die, log_v, flags)
