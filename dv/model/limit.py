# ============================================================================
# limit.py : limit controller reference model
# ============================================================================

from contextlib import contextmanager
from dataclasses import dataclass, field

import numpy as np

from model import lns
from model.lns import Lns

NUM_CLUSTERS = 8
WIN_SHORT    = 0
WIN_LONG     = 1
RATIO_MAX    = 255


def log_code(ratio: float) -> int:
    """Q5.10 log2 of a ratio, rounded to nearest."""
    return int(np.floor(np.log2(ratio) * 1024 + 0.5))


@dataclass
class LimitSettings:
    """Active limit settings in engineering units (watts, amperes, ratios)."""
    enable: bool       = True
    limit: tuple       = (100.0, 80.0)
    alpha: tuple       = (1.0 / 4, 1.0 / 32)
    current_max: float = 60.0
    weight: tuple      = (1.0 / 8,) * NUM_CLUSTERS
    gain_coef: int     = 64
    gain_shift: int    = 7
    ratio_min: int     = 8
    ratio_max: int     = 40
    ratio_hot: int     = 24
    ratio_ext: int     = 20
    ratio_safe: int    = 10

    # ------------------------------------------------------------------------
    # Words as the controller sees them
    # ------------------------------------------------------------------------
    def log_keep(self, window: int) -> Lns:
        return Lns.from_value(1.0 - self.alpha[window])

    def log_alpha(self, window: int) -> Lns:
        """log2(1 - 2^KEEP), so a constant power is a fixed point of the average."""
        keep = self.log_keep(window)
        if keep.zero:
            return lns.ONE
        return Lns.from_log2(float(np.log2(1.0 - 2.0 ** keep.log2)))

    def limit_word(self, window: int) -> Lns:
        return Lns.from_value(self.limit[window])

    def weight_word(self, cluster: int) -> Lns:
        return Lns.from_value(self.weight[cluster])

    def current_word(self) -> Lns:
        return Lns.from_value(self.current_max)

    def low(self) -> int:
        return log_code(self.ratio_min)

    def high(self, hot=False, ext=False, safe=False) -> int:
        value = log_code(self.ratio_max)
        if hot:
            value = min(value, log_code(self.ratio_hot))
        if ext:
            value = min(value, log_code(self.ratio_ext))
        if safe:
            value = min(value, log_code(self.ratio_safe))
        return value

    def registers(self) -> dict:
        """Register name to value for every limit setting."""
        words = {
            "LIMIT_CTRL": int(self.enable),
            "LIMIT_SHORT": self.limit_word(WIN_SHORT).pack(),
            "LIMIT_LONG": self.limit_word(WIN_LONG).pack(),
            "ALPHA_SHORT": self.log_alpha(WIN_SHORT).pack(),
            "ALPHA_LONG": self.log_alpha(WIN_LONG).pack(),
            "KEEP_SHORT": self.log_keep(WIN_SHORT).pack(),
            "KEEP_LONG": self.log_keep(WIN_LONG).pack(),
            "CURRENT_MAX": self.current_word().pack(),
            "LIMIT_GAIN": (self.gain_coef & 0xFF) | ((self.gain_shift & 0xF) << 8),
            "LOG_F_HOT": log_code(self.ratio_hot) & lns.LOG_MASK,
            "LOG_F_EXT": log_code(self.ratio_ext) & lns.LOG_MASK,
            "LOG_F_SAFE": log_code(self.ratio_safe) & lns.LOG_MASK,
            "LOG_F_MIN": self.low() & lns.LOG_MASK,
            "LOG_F_MAX": self.high() & lns.LOG_MASK,
        }
        for c in range(NUM_CLUSTERS):
            words[f"WEIGHT{c}"] = self.weight_word(c).pack()
        return words


WORD_REGISTERS = ("LIMIT_SHORT", "LIMIT_LONG", "ALPHA_SHORT", "ALPHA_LONG", "KEEP_SHORT",
                  "KEEP_LONG", "CURRENT_MAX", *[f"WEIGHT{c}" for c in range(NUM_CLUSTERS)])
LOG_REGISTERS  = ("LOG_F_MIN", "LOG_F_MAX", "LOG_F_HOT", "LOG_F_EXT", "LOG_F_SAFE")


class WordSettings(LimitSettings):
    """Limit settings held as the register words the controller reads."""

    def __init__(self, words: dict, logs: dict, enable: bool, gain_coef: int, gain_shift: int):
        super().__init__(enable=enable, limit=(words["LIMIT_SHORT"].value(),
                                               words["LIMIT_LONG"].value()),
                         current_max=words["CURRENT_MAX"].value(), gain_coef=gain_coef,
                         gain_shift=gain_shift)
        self.words = words
        self.logs = logs

    def log_keep(self, window):
        return self.words[("KEEP_SHORT", "KEEP_LONG")[window]]

    def log_alpha(self, window):
        return self.words[("ALPHA_SHORT", "ALPHA_LONG")[window]]

    def limit_word(self, window):
        return self.words[("LIMIT_SHORT", "LIMIT_LONG")[window]]

    def weight_word(self, cluster):
        return self.words[f"WEIGHT{cluster}"]

    def current_word(self):
        return self.words["CURRENT_MAX"]

    def low(self):
        return self.logs["LOG_F_MIN"]

    def high(self, hot=False, ext=False, safe=False):
        value = self.logs["LOG_F_MAX"]
        if hot:
            value = min(value, self.logs["LOG_F_HOT"])
        if ext:
            value = min(value, self.logs["LOG_F_EXT"])
        if safe:
            value = min(value, self.logs["LOG_F_SAFE"])
        return value


def limit_settings_from(regs) -> WordSettings:
    """Active limit settings of the register model."""
    words = {name: Lns.unpack(regs.active[regs.lookup(name).address]) for name in WORD_REGISTERS}
    logs = {name: regs.active_field(name, "LOG") for name in LOG_REGISTERS}
    return WordSettings(words, logs, bool(regs.active_field("LIMIT_CTRL", "ENABLE")),
                        regs.active_field("LIMIT_GAIN", "COEF"),
                        regs.active_field("LIMIT_GAIN", "SHIFT"))


@dataclass
class LimitState:
    average: list = field(default_factory=lambda: [lns.ZERO, lns.ZERO])
    log_f: list   = field(default_factory=lambda: [4096] * NUM_CLUSTERS)
    ratio: list   = field(default_factory=lambda: [16] * NUM_CLUSTERS)
    loaded: bool  = False


@dataclass
class LimitResult:
    average: list
    headroom: list
    exceeded: list
    error: list
    binding: Lns
    share: list
    budget: list
    clamped: list
    current_limited: list
    log_f: list
    ratio: list
    ratio_exact: list
    inexact: set      = field(default_factory=set)
    cap_tie: list     = field(default_factory=lambda: [False] * NUM_CLUSTERS)
    per_weight: Lns   = lns.ZERO
    boosted: Lns      = lns.ZERO
    overflow: bool    = False
    underflow: bool   = False
    lns_flags: list   = field(default_factory=list)
    step_over: list   = field(default_factory=lambda: [False] * NUM_CLUSTERS)
    step_under: list  = field(default_factory=lambda: [False] * NUM_CLUSTERS)
    ratio_over: list  = field(default_factory=lambda: [False] * NUM_CLUSTERS)
    ratio_under: list = field(default_factory=lambda: [False] * NUM_CLUSTERS)


# ============================================================================
# Word helpers
# ============================================================================
def greater(a: Lns, b: Lns) -> bool:
    """A > B as the controller compares words."""
    if a.zero or a.sign:
        return False
    return b.zero or b.sign or a.log > b.log


def positive(a: Lns) -> bool:
    return not a.zero and not a.sign


def rounded(average: Lns) -> Lns:
    """The 17-bit word of an extended average, rounded half up at 2^-10."""
    if average.zero:
        return lns.ZERO
    log = average.log + (average.ext >> (lns.EXT_BITS - 1))
    return Lns(False, average.sign, min(log, lns.LOG_MAX))


def stepped(log_f: int, ratio: Lns, coef: int, shift: int, low: int, high: int,
            ratio_over: bool = False, ratio_under: bool = False) -> int:
    """New log_f from a positive budget's ratio d_c and its DIV flags."""
    clamp = lambda x: min(max(x, low), high)
    if ratio_under:
        return clamp(low)
    if ratio_over:
        return high
    step, overflow, underflow = lns.scale(ratio, coef, shift)
    if underflow:
        return clamp(low)
    if overflow:
        return high
    moved = log_f + (0 if step.zero else step.log)
    return clamp(min(max(moved, lns.LOG_MIN), lns.LOG_MAX))


def _sum(words, add=lambda a, b: lns.add(a, b)[0]):
    """Pairwise tree of ADD, as the controller orders it."""
    level = list(words)
    while len(level) > 1:
        level = [add(level[2 * j], level[2 * j + 1]) for j in range(len(level) // 2)]
    return level[0]


# ============================================================================
# Bounds of the pool split
# ============================================================================
ADD_SPREAD = 2.0 ** lns.ULP


def _widen(low, high):
    """A value range grown by the one ulp an ADD or SUB result may be off by."""
    return (low * ADD_SPREAD if low < 0 else low / ADD_SPREAD,
            high * ADD_SPREAD if high > 0 else high / ADD_SPREAD)


def _add_range(a, b):
    if a == (0.0, 0.0):
        return b
    if b == (0.0, 0.0):
        return a
    return _widen(a[0] + b[0], a[1] + b[1])


def _sub_range(a: Lns, b: Lns):
    exact = a.value() - b.value()
    if a.zero or b.zero or exact == 0.0:
        return exact, exact
    return _widen(exact, exact)


def shifted_range(budget_die: Lns, share: list, power: list, clamped: list, weights: list):
    """Range of B' over every ADD and SUB result of items 28 to 51 within one ulp.

    A pool close to -B cancels in item 51, so a one-ulp step in R or W_u can
    move B' by many ulp and turn the cap test of an unclamped cluster.
    """
    pool = _sum([_sub_range(share[c], power[c]) if clamped[c] else (0.0, 0.0)
                 for c in range(NUM_CLUSTERS)], _add_range)
    free = _sum([(0.0, 0.0) if clamped[c] else (weights[c].value(), weights[c].value())
                 for c in range(NUM_CLUSTERS)], _add_range)
    if free == (0.0, 0.0):
        return budget_die.value(), budget_die.value()
    quotients = [p / w for p in pool for w in free]
    per_weight = (min(quotients), max(quotients))
    return _add_range((budget_die.value(), budget_die.value()), per_weight)


def _positive_logs(low, high):
    """Logs of the positive words that a value range holds, or None."""
    if high <= 0.0:
        return None
    first = lns.LOG_MIN if low <= 0.0 else int(np.ceil(np.log2(low) / lns.ULP - 1e-6))
    last = int(np.floor(np.log2(high) / lns.ULP + 1e-6))
    return (max(first, lns.LOG_MIN), min(last, lns.LOG_MAX)) if first <= last else None


def log_f_bounds(settings: LimitSettings, log_f: list, averages: list, die_power: Lns,
                 cluster_power: list, cluster_log_v: list, hot=None, critical=None, fault=None,
                 ext=False, manual=False) -> list:
    """Lowest and highest new log_f of every cluster over the ADD and SUB errors of the split.

    The run is taken from the averages the design stored, so B and the shares are
    exact, and every result of items 28 to 51 may be off by one ulp. Returns one
    (low, high) pair per cluster.
    """
    hot = hot or [False] * NUM_CLUSTERS
    critical = critical or [False] * NUM_CLUSTERS
    fault = fault or [False] * NUM_CLUSTERS
    word = lambda result: result[0]

    # Errors, binding window and die budget
    errors = [word(lns.div(settings.limit_word(window), rounded(averages[window])))
              for window in (WIN_SHORT, WIN_LONG)]
    if errors[0].zero or errors[1].zero:
        binding = errors[0] if errors[0].zero else errors[1]
    else:
        binding = errors[0] if errors[0].log <= errors[1].log else errors[1]
    budget_die = word(lns.mul(die_power, binding))
    over = binding.zero or binding.log < 0

    # Clamps before the split
    weights = [settings.weight_word(c) for c in range(NUM_CLUSTERS)]
    caps = [word(lns.mul(settings.current_word(), cluster_log_v[c])) for c in range(NUM_CLUSTERS)]
    share = [word(lns.mul(weights[c], budget_die)) for c in range(NUM_CLUSTERS)]
    low = settings.low()
    high = [settings.high(hot[c], ext, critical[c] or fault[c]) for c in range(NUM_CLUSTERS)]
    clamped = [manual or greater(cluster_power[c], caps[c]) or (log_f[c] >= high[c] and not over)
               or (log_f[c] <= low and greater(cluster_power[c], share[c]))
               for c in range(NUM_CLUSTERS)]
    free = [weights[c] for c in range(NUM_CLUSTERS) if not clamped[c]]
    empty = all(weight.zero for weight in free)
    shifted_low, shifted_high = shifted_range(budget_die, share, cluster_power, clamped, weights)

    def law(c, budget):
        clamp = lambda x: min(max(x, low), high[c])
        if manual or cluster_power[c].zero:
            return clamp(log_f[c])
        if greater(budget, caps[c]):
            budget = caps[c]
        if not positive(budget):
            return clamp(low)
        ratio, ratio_over, ratio_under = lns.div(budget, cluster_power[c])
        return stepped(log_f[c], ratio, settings.gain_coef, settings.gain_shift, low, high[c],
                       ratio_over, ratio_under)

    bounds = []
    for c in range(NUM_CLUSTERS):
        if clamped[c] or empty:
            value = law(c, word(lns.mul(weights[c], budget_die)))
            bounds.append((value, value))
            continue
        ends = []
        if shifted_low <= 0.0:
            ends.append(law(c, lns.ZERO))
        logs = _positive_logs(shifted_low, shifted_high)
        if logs is not None:
            ends += [law(c, word(lns.mul(weights[c], Lns(False, 0, log)))) for log in logs]
        bounds.append((min(ends), max(ends)))
    return bounds


class _Stages:
    """Stages of a run with a sum whose exact value falls between two words."""

    def __init__(self):
        self.inexact = set()

    @contextmanager
    def stage(self, name):
        outer = lns.inexact_sums
        lns.inexact_sums = []
        try:
            yield
        finally:
            if lns.inexact_sums:
                self.inexact.add(name)
            lns.inexact_sums = outer


# ============================================================================
# Controller
# ============================================================================
class LimitModel:
    """One run of the limit stage from the published powers.

    With a band set, every item whose flags could change with its operands
    moved by that many ulp is listed in `lns_flags` as not settled.
    """

    def __init__(self, settings: LimitSettings, state: LimitState = None, band: int = 0):
        self.settings = settings
        self.state = state or LimitState()
        self.band = band

    def step(self, die_power: Lns, cluster_power: list, cluster_log_v: list,
             hot=None, critical=None, fault=None, ext=False, manual=False) -> LimitResult:
        settings = self.settings
        state = self.state
        hot = hot or [False] * NUM_CLUSTERS
        critical = critical or [False] * NUM_CLUSTERS
        fault = fault or [False] * NUM_CLUSTERS
        flags = [False, False]
        trace = []

        def op(function, *args, item=None, **kwargs):
            word, overflow, underflow = function(*args, **kwargs)
            flags[0] |= overflow
            flags[1] |= underflow
            settled = not self.band or lns.flags_settled(function, args, self.band, **kwargs)
            if item is not None and (overflow or underflow or not settled):
                trace.append((item, overflow, underflow, settled))
            return word

        # Term and weight sums alternate, so each tree takes every other item
        def tree(words, first):
            items = iter(range(first, first + 14, 2))
            return _sum(words, lambda a, b: op(lns.add, a, b, item=next(items)))

        # Averages
        stages = _Stages()
        averages = []
        for window in (WIN_SHORT, WIN_LONG):
            kept = op(lns.mul, state.average[window], settings.log_keep(window), extended=True,
                      item=1 + 2 * window)
            fresh = op(lns.mul, settings.log_alpha(window), die_power, item=2 + 2 * window)
            with stages.stage("average"):
                average = op(lns.add, kept, fresh, extended=True, item=13 + window)
            if not state.loaded:
                average = Lns(die_power.zero, die_power.sign, die_power.log, 0)
                stages.inexact.discard("average")
            averages.append(average)
        state.average = averages
        state.loaded = True

        # Errors, headroom and the binding window
        errors, headroom, exceeded = [], [], []
        for window in (WIN_SHORT, WIN_LONG):
            limit = settings.limit_word(window)
            errors.append(op(lns.div, limit, rounded(averages[window]), item=15 + window))
            with stages.stage("headroom"):
                room = op(lns.sub, limit, rounded(averages[window]), item=17 + window)
            headroom.append(room)
            exceeded.append(not room.zero and room.sign == 1)
        if errors[0].zero or errors[1].zero:
            binding = errors[0] if errors[0].zero else errors[1]
        else:
            binding = errors[0] if errors[0].log <= errors[1].log else errors[1]
        budget_die = op(lns.mul, die_power, binding, item=19)

        # Shares, clamps and the pool
        caps = [op(lns.mul, settings.current_word(), cluster_log_v[c], item=5 + c)
                for c in range(NUM_CLUSTERS)]
        current_limited = [greater(cluster_power[c], caps[c]) for c in range(NUM_CLUSTERS)]
        low = [settings.low()] * NUM_CLUSTERS
        high = [settings.high(hot[c], ext, critical[c] or fault[c]) for c in range(NUM_CLUSTERS)]
        share = [op(lns.mul, settings.weight_word(c), budget_die, item=20 + c)
                 for c in range(NUM_CLUSTERS)]
        over = binding.zero or binding.log < 0
        clamped = [manual or current_limited[c] or (state.log_f[c] >= high[c] and not over)
                   or (state.log_f[c] <= low[c] and greater(cluster_power[c], share[c]))
                   for c in range(NUM_CLUSTERS)]
        # Every term is requested, and an unclamped cluster stores the zero word
        terms = []
        for c in range(NUM_CLUSTERS):
            if clamped[c]:
                with stages.stage("pool"):
                    terms.append(op(lns.sub, share[c], cluster_power[c], item=28 + c))
            else:
                op(lns.sub, share[c], cluster_power[c], item=28 + c)
                terms.append(lns.ZERO)
        with stages.stage("pool"):
            pool = tree(terms, 36)
        with stages.stage("weight"):
            free_weight = tree([lns.ZERO if clamped[c] else settings.weight_word(c)
                                for c in range(NUM_CLUSTERS)], 37)

        # An empty unclamped weight divides the zero word, so r is zero with no flag
        dividend = lns.ZERO if free_weight.zero else pool
        per_weight = op(lns.div, dividend, free_weight, item=50)
        with stages.stage("shifted"):
            shifted = op(lns.add, budget_die, per_weight, item=51)
        # B' is unused with every cluster clamped and equals B with a zero pool
        if all(clamped) or pool.zero:
            stages.inexact -= {"pool", "weight", "shifted"}
        # Cap tests of unclamped clusters that the ADD error of the split can turn
        low_shifted, high_shifted = shifted_range(
            budget_die, share, cluster_power, clamped,
            [settings.weight_word(c) for c in range(NUM_CLUSTERS)])
        cap_tie = [False] * NUM_CLUSTERS
        budget = []
        for c in range(NUM_CLUSTERS):
            if not clamped[c] and not free_weight.zero:
                weight, cap = settings.weight_word(c).value(), caps[c].value()
                cap_tie[c] = weight * low_shifted <= cap < weight * high_shifted
            value = op(lns.mul, settings.weight_word(c), budget_die if clamped[c] else shifted,
                       item=52 + c)
            if greater(value, caps[c]):
                value = caps[c]
                clamped[c] = True
            budget.append(value)

        # Frequency law. Every ratio and step is requested, also where the law ignores it.
        step_over = [False] * NUM_CLUSTERS
        step_under = [False] * NUM_CLUSTERS
        ratio_over = [False] * NUM_CLUSTERS
        ratio_under = [False] * NUM_CLUSTERS
        for c in range(NUM_CLUSTERS):
            clamp = lambda x: min(max(x, low[c]), high[c])
            dividend = lns.ZERO if cluster_power[c].zero else budget[c]
            ratio = op(lns.div, dividend, cluster_power[c], item=60 + c)
            op(lns.scale, ratio, coef=settings.gain_coef, shift=settings.gain_shift, item=68 + c)
            if manual or cluster_power[c].zero:
                state.log_f[c] = clamp(state.log_f[c])
            elif not positive(budget[c]):
                state.log_f[c] = clamp(low[c])
            else:
                _, ratio_over[c], ratio_under[c] = lns.div(dividend, cluster_power[c])
                _, step_over[c], step_under[c] = lns.scale(ratio, settings.gain_coef,
                                                           settings.gain_shift)
                state.log_f[c] = stepped(state.log_f[c], ratio, settings.gain_coef,
                                         settings.gain_shift, low[c], high[c],
                                         ratio_over[c], ratio_under[c])

        exact = [2.0 ** (value / 1024.0) for value in state.log_f]
        state.ratio = [min(RATIO_MAX, int(np.floor(x + 0.5))) for x in exact]
        return LimitResult(averages, headroom, exceeded, errors, binding, share, budget, clamped,
                           current_limited, list(state.log_f), list(state.ratio), exact,
                           stages.inexact, cap_tie, per_weight, shifted, flags[0], flags[1],
                           trace, step_over, step_under, ratio_over, ratio_under)
