# ============================================================================
# limit_reference.py : limit controller run model from its specification
# ============================================================================

import math
from dataclasses import dataclass, field

from unit.power.lns_float import (ESSENTIAL, EXT_SCALE, LOG_MAX, LOG_MIN, OP_ADD, OP_DIV, OP_MUL,
                                  OP_SCALE, OP_SUB, ZERO_WORD, antilog, lns_op, split, word)

CLUSTERS = 8

# Gap in front of every item, in list order. An item that reads a bank word waits 11 cycles
# after the request that produced it, and one that reads a flop 10.
GRANT_GAP = 10
GAPS = ([0] * 4 + [0] * 8 + [1, 0] + [8, 0, 0, 0] + [7] + [9] + [0] * 7 + [9] + [0] * 7
        + [4] + [0] * 7 + [7] + [0] * 3 + [9, 0] + [10] + [10] + [GRANT_GAP] + [0] * 7
        + [3] + [0] * 7 + [3] + [0] * 7)
FIRST_ITEM = 2
LNS_LATENCY = 8
ALOG_LATENCY = 3


@dataclass
class LimitConfig:
    enable: int = 1
    limit: list = field(default_factory=lambda: [ZERO_WORD, ZERO_WORD])
    log_alpha: list = field(default_factory=lambda: [ZERO_WORD, ZERO_WORD])
    log_keep: list = field(default_factory=lambda: [word(0, 0, 0), word(0, 0, 0)])
    current_max: int = ZERO_WORD
    weight: list = field(default_factory=lambda: [word(0, 0, 0)] * CLUSTERS)
    gain_coef: int = 0
    gain_shift: int = 0
    log_f_min: int = 0
    log_f_max: int = 8 * 1024
    log_f_hot: int = 4 * 1024
    log_f_ext: int = 4 * 1024
    log_f_safe: int = 4 * 1024


@dataclass
class LimitInputs:
    die_power: int
    cluster_power: list
    cluster_log_v: list
    hot: list = field(default_factory=lambda: [0] * CLUSTERS)
    critical: list = field(default_factory=lambda: [0] * CLUSTERS)
    fault: list = field(default_factory=lambda: [0] * CLUSTERS)
    ext_active: int = 0
    manual: int = 0


def greater(lhs, rhs):
    lhs_zero, lhs_sign, lhs_log = split(lhs)
    rhs_zero, rhs_sign, rhs_log = split(rhs)
    return not lhs_zero and not lhs_sign and (rhs_zero or rhs_sign or lhs_log > rhs_log)


def lns_flags(op, a, b, ext=0, a_ext=0, coef=0, shift=0):
    """(overflow, underflow) of one LNS request, from its result log before saturation."""
    a_zero, a_sign, a_log = split(a)
    b_zero, b_sign, b_log = split(b)
    if op in (OP_DIV, OP_SCALE):
        ext = 0
    top, bottom = LOG_MAX, LOG_MIN
    if op == OP_SCALE:
        if a_zero:
            return 0, 0
        log = a_log * coef
        if shift:
            log = (log + (1 << (shift - 1))) >> shift
    elif op == OP_DIV:
        if a_zero:
            return 0, 0
        if b_zero:
            return 1, 0
        log = a_log - b_log
    elif op in (OP_MUL, OP_ADD, OP_SUB):
        if a_zero or b_zero:
            return 0, 0
        la16 = a_log * EXT_SCALE + (a_ext if ext else 0)
        lb16 = b_log * EXT_SCALE
        top, bottom = LOG_MAX * EXT_SCALE + EXT_SCALE - 1, LOG_MIN * EXT_SCALE
        if op == OP_MUL:
            log = la16 + lb16
        else:
            # Only an effective sum near the top or a near cancellation leaves the range
            subtract = a_sign != (b_sign ^ int(op == OP_SUB))
            larger, r16 = max(la16, lb16), -abs(la16 - lb16)
            if (subtract and r16 == 0) or r16 <= ESSENTIAL * EXT_SCALE:
                return 0, 0
            term = 1.0 - 2.0 ** (r16 / 65536) if subtract else 1.0 + 2.0 ** (r16 / 65536)
            value = larger / 65536 + math.log2(term)
            if ext:
                log = math.floor(value * 65536 + 0.5)
            else:
                log = math.floor(value * 1024 + 0.5) * EXT_SCALE
    else:
        return 0, 0
    return int(log > top), int(log < bottom)


def round_average(average):
    value, ext = average
    zero, sign, log = split(value)
    if ext >> 5 and log != LOG_MAX:
        log += 1
    return word(zero, sign, log)


class LimitModel:

    def __init__(self, boot_ratio=16):
        self.average = [(ZERO_WORD, 0), (ZERO_WORD, 0)]
        self.loaded = False
        self.log_f = [4 * 1024] * CLUSTERS
        self.ratio = [boot_ratio] * CLUSTERS
        self.headroom = [ZERO_WORD, ZERO_WORD]
        self.exceeded = [0, 0]
        self.clamped = [0] * CLUSTERS
        self.current_limited = [0] * CLUSTERS
        self.published_clamped = [0] * CLUSTERS
        self.published_current_limited = [0] * CLUSTERS
        self.requests = []
        self.trace = {}

    def disable(self):
        self.loaded = False

    def issue(self, op, a, b, ext=0, a_ext=0, coef=0, shift=0):
        self.requests.append({"op": op, "ext": ext, "a": a, "a_ext": a_ext if ext else 0, "b": b,
                              "coef": coef & 0xFF, "shift": shift})
        return lns_op(op, a, b, ext, a_ext, coef, shift)

    def clamps(self, cfg, inputs, cluster):
        lower = cfg.log_f_min
        upper = cfg.log_f_max
        if inputs.hot[cluster]:
            upper = min(upper, cfg.log_f_hot)
        if inputs.ext_active:
            upper = min(upper, cfg.log_f_ext)
        if inputs.critical[cluster] or inputs.fault[cluster]:
            upper = min(upper, cfg.log_f_safe)
        return lower, upper

    def run(self, cfg, inputs, arrived=None, posted=None):
        """One run; returns the request list in order.

        For a run aborted at the boundary, arrived holds the numbers of the items whose results
        came before it and posted the clusters whose antilog results did. Other results have
        no effect.
        """
        self.requests = []

        def took(item):
            return arrived is None or item in arrived
        die = inputs.die_power
        power = inputs.cluster_power
        trace = self.trace = {}

        # Averages
        decay = []
        for w in range(2):
            decay.append(self.issue(OP_MUL, self.average[w][0], cfg.log_keep[w], 1,
                                    self.average[w][1]))
            decay.append(self.issue(OP_MUL, cfg.log_alpha[w], die))
        cap = []
        for c in range(CLUSTERS):
            cap.append(self.issue(OP_MUL, cfg.current_max, inputs.cluster_log_v[c])[0])
            if took(5 + c):
                self.current_limited[c] = int(greater(power[c], cap[c]))
        for w in range(2):
            res, res_ext = self.issue(OP_ADD, decay[2 * w][0], decay[2 * w + 1][0], 1,
                                      decay[2 * w][1])
            if took(13 + w):
                self.average[w] = (res, res_ext) if self.loaded else (die, 0)
        if took(14):
            self.loaded = True

        # Errors, headroom and budget
        error = [self.issue(OP_DIV, cfg.limit[w], round_average(self.average[w]))[0]
                 for w in range(2)]
        for w in range(2):
            headroom = self.issue(OP_SUB, cfg.limit[w], round_average(self.average[w]))[0]
            if took(17 + w):
                self.headroom[w] = headroom
                zero, sign, _ = split(headroom)
                self.exceeded[w] = int(sign and not zero)
        zero_s, _, log_s = split(error[0])
        zero_l, _, log_l = split(error[1])
        if zero_s:
            binding = error[0]
        elif zero_l:
            binding = error[1]
        else:
            binding = error[1] if log_l < log_s else error[0]
        budget = self.issue(OP_MUL, die, binding)[0]
        trace["budget"] = budget
        binding_zero, _, binding_log = split(binding)
        over_limit = binding_zero or binding_log < 0

        # Shares and clamps
        share = []
        for c in range(CLUSTERS):
            share.append(self.issue(OP_MUL, cfg.weight[c], budget)[0])
            lower, upper = self.clamps(cfg, inputs, c)
            if took(20 + c):
                self.clamped[c] = int(bool(inputs.manual) or bool(self.current_limited[c])
                                      or (self.log_f[c] >= upper and not over_limit)
                                      or (self.log_f[c] <= lower
                                          and greater(power[c], share[c])))
        trace["share"] = list(share)

        # Pool and unclamped weight, the two sums issued in alternation at each level
        term = []
        for c in range(CLUSTERS):
            res = self.issue(OP_SUB, share[c], power[c])[0]
            term.append(res if self.clamped[c] else ZERO_WORD)
        trace["term"] = list(term)
        pool_level = term
        weight_level = [ZERO_WORD if self.clamped[c] else cfg.weight[c] for c in range(CLUSTERS)]
        while len(pool_level) > 1:
            pool_next, weight_next = [], []
            for j in range(len(pool_level) // 2):
                pool_next.append(self.issue(OP_ADD, pool_level[2 * j], pool_level[2 * j + 1])[0])
                weight_next.append(self.issue(OP_ADD, weight_level[2 * j],
                                              weight_level[2 * j + 1])[0])
            pool_level, weight_level = pool_next, weight_next
        pool, unclamped = pool_level[0], weight_level[0]
        trace["pool"] = pool
        trace["unclamped_weight"] = unclamped
        # An empty unclamped weight divides the zero word, so r is zero and sets no flag
        ratio = self.issue(OP_DIV, ZERO_WORD if split(unclamped)[0] else pool, unclamped)[0]
        shifted = self.issue(OP_ADD, budget, ratio)[0]
        trace["pool_per_weight"] = ratio
        trace["shifted_budget"] = shifted

        # Budgets recomputed from the weights, with the current cap last
        grant = []
        for c in range(CLUSTERS):
            res = self.issue(OP_MUL, cfg.weight[c], budget if self.clamped[c] else shifted)[0]
            if greater(res, cap[c]):
                res = cap[c]
                if took(52 + c):
                    self.clamped[c] = 1
            grant.append(res)
        trace["grant"] = list(grant)

        # A zero cluster power divides the zero word, and the law then takes no step
        step = []
        trace["ratio_flags"] = []
        for c in range(CLUSTERS):
            dividend = ZERO_WORD if split(power[c])[0] else grant[c]
            step.append(self.issue(OP_DIV, dividend, power[c])[0])
            trace["ratio_flags"].append(lns_flags(OP_DIV, dividend, power[c]))
        trace["ratio"] = list(step)

        # Frequency law. A ratio below the range is no budget, one above it the largest upward
        # step, and a step beyond the range goes to the clamp in its direction.
        trace["gain"] = []
        trace["gain_flags"] = []
        for c in range(CLUSTERS):
            gain = self.issue(OP_SCALE, step[c], ZERO_WORD, coef=cfg.gain_coef,
                              shift=cfg.gain_shift)[0]
            overflow, underflow = lns_flags(OP_SCALE, step[c], ZERO_WORD, coef=cfg.gain_coef,
                                            shift=cfg.gain_shift)
            trace["gain"].append(gain)
            trace["gain_flags"].append((overflow, underflow))
            if not took(68 + c):
                continue
            lower, upper = self.clamps(cfg, inputs, c)
            grant_zero, grant_sign, _ = split(grant[c])
            gain_zero, _, gain_log = split(gain)
            ratio_overflow, ratio_underflow = trace["ratio_flags"][c]
            if inputs.manual or split(power[c])[0]:
                target = self.log_f[c]
            elif grant_zero or grant_sign or ratio_underflow:
                target = lower
            elif ratio_overflow:
                target = upper
            elif underflow:
                target = lower
            elif overflow:
                target = upper
            else:
                target = max(LOG_MIN, min(LOG_MAX, self.log_f[c] + (0 if gain_zero else gain_log)))
            self.log_f[c] = min(max(target, lower), upper)

        # Posted ratios
        for c in range(CLUSTERS):
            if posted is not None and c not in posted:
                continue
            value = antilog(word(0, 0, self.log_f[c]))
            self.ratio[c] = min(255, (value + (1 << 15)) >> 16)

        # Firmware sees the flags of completed runs only
        if arrived is None:
            self.published_clamped = list(self.clamped)
            self.published_current_limited = list(self.current_limited)
        return self.requests


def item_cycles(ready, start_cycle, lns_latency=LNS_LATENCY, alog_latency=ALOG_LATENCY):
    """Acceptance cycle of every LNS item and the cycle of the last antilog result.

    The antilog request of a cluster is presented in the cycle after its step result arrives.
    """
    cycle = start_cycle + FIRST_ITEM
    accepted = []
    for gap in GAPS:
        cycle += gap
        while not ready(cycle):
            cycle += 1
        accepted.append(cycle)
        cycle += 1
    return accepted, accepted[-1] + lns_latency + 1 + alog_latency
