# ============================================================================
# test_spec_edges.py : settings at the ends of their ranges
# ============================================================================

import json
import random
from contextlib import contextmanager
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np

from model import lns
from model import power as power_model
from model.dvfs import (BOOT_CORE_VCODE, BOOT_RATIO, CODE_MAX, UNCERTAIN_STEP, core_target, cores_of,
                        dvfs_settings_from, need)
from model.limit import LimitModel, LimitSettings, LimitState
from model.lns import Lns
from model.power import NUM_CLUSTERS, NUM_CORES, NUM_EVENTS, PowerSettings
from model.regs import IRQ_ALL, RW, RWS
from model.telemetry import antilog_results
from power_bench import (LIMIT_POST_CYCLE, POWER_FINISH_CYCLE, EventDriver, commit, program,
                         read_limit)
import test_spec_power as spec_power
from test_fast_path import DROOP_STATUS, THERMAL_STATUS
from test_fast_path import finish as fast_finish
from test_spec_dvfs import (DVFS_STATUS, commit_field, expiry_visit, finish, fixed, program_dvfs,
                            rail_steps, read_bytes, set_manual_ratios, start_checkers, table_settings,
                            wait_fall, wait_quiet, wait_request)
from test_spec_power import (ExactLimit, cluster_counts, die_word, dynamic_cluster, enable,
                             leakage_word, limit_power_settings, settled_powers, word_of)
from tb import LATE, NEVER, NORMAL, ChbTest, test

CASES = json.loads((Path(__file__).parent / "cases" / "spec_edges.json").read_text())

SEED_ZERO_BOUNDS = 0x5EED_0E01
SEED_FAST_EDGES  = 0x5EED_0E02
SEED_EDGES_MEET  = 0x5EED_0E03
SEED_ALL_ONES    = 0x5EED_0E04
SEED_ALL_ZEROS   = 0x5EED_0E05

LNS_OVERFLOW       = 1
LNS_UNDERFLOW      = 2
IRQ_EXCEEDED       = 1 << 7
IRQ_LNS_OVERFLOW   = 1 << 10
LNS_TOP            = lns.LOG_MAX
COUNTER_MODULUS    = 1 << 64
TIMESTAMP_MASK     = (1 << 32) - 1
MARGIN_CLEAN       = 63
BOOT_LOG_F         = 4096
THERMAL_RESET      = 0x03FE_03FE
EXTENDED_ADD_UNITS = 16

# Heartbeat reads fall after the energy updates of cycles 3 to 10
HEARTBEAT_CYCLE    = 20

# A voltage that is no power of two converts to within one ulp and enters squared
VOLTAGE_SQUARE_ULP = 2


# ============================================================================
# Heartbeat
# ============================================================================
@dataclass
class Beat:
    epoch: int
    setup: int
    stamp: int
    power: list
    energy: list
    power_state: int


async def beat(tb) -> Beat:
    await tb.until_epoch_cycle(HEARTBEAT_CYCLE)
    epoch = tb.epoch()
    stamp = await tb.read("TIMESTAMP")
    setup = tb.apb.last.cycle - 1
    power = [await tb.read(f"CLUSTER_POWER{c}") for c in range(NUM_CLUSTERS)]
    energy = []
    for c in range(NUM_CLUSTERS):
        low = await tb.read(f"ENERGY_LO{c}")
        energy.append(low | (await tb.read(f"ENERGY_HI{c}")) << 32)
    state = await tb.read("POWER_STATE")
    assert tb.epoch() == epoch, "heartbeat readout crossed a boundary"
    return Beat(epoch, setup, stamp, power, energy, state)


async def keeps_publishing(tb, errors, epochs=2):
    """The timestamp, the power runs and every energy counter advance each epoch.

    Each step of a counter is the antilog of the power published at the
    boundary before it. Returns the beats read.
    """
    beats = [await beat(tb) for _ in range(epochs + 1)]
    for before, after in zip(beats, beats[1:]):
        label = f"epochs {before.epoch} to {after.epoch}"
        if after.epoch != before.epoch + 1:
            errors.append(f"{label}: heartbeat reads are not one epoch apart")
        expected = (after.setup - tb.clock.release_cycle) & TIMESTAMP_MASK
        if after.stamp != expected:
            errors.append(f"{label}: TIMESTAMP {after.stamp}, expected {expected}")
        if (after.stamp - before.stamp) & TIMESTAMP_MASK != after.setup - before.setup:
            errors.append(f"{label}: TIMESTAMP moved {after.stamp - before.stamp} in "
                          f"{after.setup - before.setup} cycles")
        for c in range(NUM_CLUSTERS):
            step = (after.energy[c] - before.energy[c]) % COUNTER_MODULUS
            allowed = antilog_results(after.power[c])
            if step not in allowed:
                errors.append(f"{label}: ENERGY{c} stepped by {step} for power "
                              f"0x{after.power[c]:05x}, expected one of {allowed}")
    for item in beats:
        done, overrun = item.power_state & 0x1FF, item.power_state >> 16 & 1
        if done != POWER_FINISH_CYCLE or overrun:
            errors.append(f"epoch {item.epoch}: POWER_STATE finish cycle {done}, overrun "
                          f"{overrun}, expected {POWER_FINISH_CYCLE} and 0")
    for name in ("POWER_OVERRUN_COUNT", "LIMIT_OVERRUN_COUNT"):
        count = await tb.read(name)
        if count:
            errors.append(f"{name} {count}, expected 0")
    return beats


def report(test, errors):
    for line in errors[:30]:
        test.logger.error(line)
    assert not errors, f"{len(errors)} mismatches"


# ============================================================================
# Limit settings given as register words
# ============================================================================
LIMIT_RESET_WORDS = {
    "LIMIT_CTRL": 0, "LIMIT_SHORT": 0x10000, "LIMIT_LONG": 0x10000, "ALPHA_SHORT": 0x10000,
    "ALPHA_LONG": 0x10000, "KEEP_SHORT": 0x00000, "KEEP_LONG": 0x00000, "CURRENT_MAX": 0x10000,
    "LIMIT_GAIN": 0, "LOG_F_HOT": 0x1000, "LOG_F_EXT": 0x1000, "LOG_F_SAFE": 0x1000,
    "LOG_F_MIN": 0x0000, "LOG_F_MAX": 0x2000,
    **{f"WEIGHT{c}": 0x00000 for c in range(NUM_CLUSTERS)},
}


def signed_log(word) -> int:
    word &= lns.LOG_MASK
    return word - (1 << lns.LOG_BITS) if word >> (lns.LOG_BITS - 1) else word


@dataclass
class WordLimitSettings(LimitSettings):
    """Limit settings held as the words firmware writes, reset values by default."""
    words: dict = field(default_factory=lambda: dict(LIMIT_RESET_WORDS))

    def __post_init__(self):
        self.enable = bool(self.words["LIMIT_CTRL"] & 1)
        gain = self.words["LIMIT_GAIN"]
        self.gain_coef = (gain & 0xFF) - ((gain & 0x80) << 1)
        self.gain_shift = gain >> 8 & 0xF

    def changed(self, **words):
        return WordLimitSettings(words={**self.words, **words})

    def word(self, name) -> Lns:
        return Lns.unpack(self.words[name])

    def limit_word(self, window):
        return self.word(("LIMIT_SHORT", "LIMIT_LONG")[window])

    def log_keep(self, window):
        return self.word(("KEEP_SHORT", "KEEP_LONG")[window])

    def log_alpha(self, window):
        return self.word(("ALPHA_SHORT", "ALPHA_LONG")[window])

    def current_word(self):
        return self.word("CURRENT_MAX")

    def weight_word(self, cluster):
        return self.word(f"WEIGHT{cluster}")

    def low(self):
        return signed_log(self.words["LOG_F_MIN"])

    def high(self, hot=False, ext=False, safe=False):
        value = signed_log(self.words["LOG_F_MAX"])
        for flag, name in ((hot, "LOG_F_HOT"), (ext, "LOG_F_EXT"), (safe, "LOG_F_SAFE")):
            if flag:
                value = min(value, signed_log(self.words[name]))
        return value

    def registers(self):
        return dict(self.words)


async def run_phases(tb, checker, first, phases):
    """Run each (name, settings, runs) phase, staging the next one in the last run."""
    epoch = first
    seen = {}
    for index, (name, settings, runs) in enumerate(phases):
        for run in range(runs):
            staged = phases[index + 1][1] if run == runs - 1 and index + 1 < len(phases) else None

            async def stage(staged=staged):
                if staged is not None:
                    await program(tb, staged.registers())
                    await tb.commit()

            result, readout = await checker.run(epoch, settings, before_status=stage)
            seen.setdefault(name, []).append((result, readout))
            epoch += 1
    return seen, epoch


def model_flags(seen) -> int:
    """LNS_STATUS bits the model runs raise."""
    flags = 0
    for runs in seen.values():
        for result, _ in runs:
            flags |= LNS_OVERFLOW * result.overflow | LNS_UNDERFLOW * result.underflow
    return flags


# ============================================================================
# Limit controller
# ============================================================================
@test()
class LimitResetWordsEnabled(ChbTest):
    """ENABLE alone over reset words, then every limit word at the largest code."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["reset_words"]
        errors = []
        await tb.write("IRQ_ENABLE", IRQ_EXCEEDED | IRQ_LNS_OVERFLOW)
        await start_limit_words(tb, case["counts"])
        reset = WordLimitSettings().changed(LIMIT_CTRL=1)
        top = reset.changed(**{name: int(word, 16) for name, word in case["top_words"].items()})
        first = await enable(tb, reset)
        checker = ExactLimit(tb, self.logger)
        await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)

        phases = [("reset words", reset, case["reset_runs"]), ("largest codes", top, case["top_runs"])]
        seen, _ = await run_phases(tb, checker, first, phases)
        status = await tb.read("LNS_STATUS")
        irq = await tb.read("IRQ_STATUS")
        await keeps_publishing(tb, errors)
        checker.report(case["reset_runs"] + case["top_runs"])

        # Zero limits and a zero current cap leave no budget, so every cluster sits at LOG_F_MIN
        _, readout = seen["reset words"][-1]
        if readout.log_f != [0] * NUM_CLUSTERS or readout.exceeded != 0x3:
            errors.append(f"reset words: log f {readout.log_f}, exceeded {readout.exceeded}")
        if readout.current_limited != 0xFF or readout.clamped != 0xFF:
            errors.append(f"reset words: current_limited 0x{readout.current_limited:02x}, clamped "
                          f"0x{readout.clamped:02x}, expected 0xff and 0xff")
        _, readout = seen["largest codes"][-1]
        if readout.log_f != [LNS_TOP] * NUM_CLUSTERS or readout.exceeded:
            errors.append(f"largest codes: log f {readout.log_f}, exceeded {readout.exceeded}")
        if not irq & IRQ_EXCEEDED:
            errors.append(f"IRQ_STATUS 0x{irq:04x} without LIMIT_EXCEEDED")
        if status != model_flags(seen):
            errors.append(f"LNS_STATUS 0x{status:x}, model 0x{model_flags(seen):x}")
        ratios = await read_ratios(tb)
        if ratios != [255] * NUM_CLUSTERS:
            errors.append(f"applied ratios {ratios} at log f {LNS_TOP}, expected 255")
        report(self, errors)


async def start_limit_words(tb, counts):
    EventDriver(tb, lambda epoch: cluster_counts(counts))
    await program(tb, limit_power_settings().registers())
    await commit(tb)
    return await settled_powers(tb)


async def read_ratios(tb):
    applied = await tb.read("DVFS_RATIO_LO") | (await tb.read("DVFS_RATIO_HI") << 32)
    return [applied >> (8 * c) & 0xFF for c in range(NUM_CLUSTERS)]


@test()
class LimitZeroWeightsThenEqualClamps(ChbTest):
    """Every WEIGHTn zero leaves an empty unclamped weight, then LOG_F_MIN equal to LOG_F_MAX."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["zero_weights"]
        errors = []
        die, _ = await start_limit_words(tb, case["counts"])
        words = {name: int(word, 16) for name, word in case["words"].items()}
        words["LIMIT_SHORT"] = words["LIMIT_LONG"] = die.pack()
        empty = WordLimitSettings().changed(**words)
        equal = empty.changed(**{name: int(word, 16) for name, word in case["equal_words"].items()})
        first = await enable(tb, empty)
        checker = ExactLimit(tb, self.logger)
        await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)

        phases = [("zero weights", empty, case["empty_runs"]),
                  ("equal clamps", equal, case["equal_runs"])]
        seen, _ = await run_phases(tb, checker, first, phases)
        status = await tb.read("LNS_STATUS")
        await keeps_publishing(tb, errors)
        checker.report(case["empty_runs"] + case["equal_runs"])

        low = signed_log(words["LOG_F_MIN"])
        for _, readout in seen["zero weights"]:
            if readout.log_f != [low] * NUM_CLUSTERS:
                errors.append(f"zero weights: log f {readout.log_f}, expected LOG_F_MIN {low}")
        pinned = signed_log(int(case["equal_words"]["LOG_F_MAX"], 16))
        _, readout = seen["equal clamps"][-1]
        if readout.log_f != [pinned] * NUM_CLUSTERS or readout.clamped != 0xFF:
            errors.append(f"equal clamps: log f {readout.log_f}, clamped 0x{readout.clamped:02x}, "
                          f"expected {pinned} and 0xff")
        if status != model_flags(seen):
            errors.append(f"LNS_STATUS 0x{status:x}, model 0x{model_flags(seen):x}, with item 50 "
                          f"dividing the zero word by the zero word")
        ratios = await read_ratios(tb)
        expected = round(2.0 ** (pinned / 1024))
        if ratios != [expected] * NUM_CLUSTERS:
            errors.append(f"applied ratios {ratios}, expected {expected} at log f {pinned}")
        report(self, errors)


# ============================================================================
# Every core at the highest activity
# ============================================================================
@contextmanager
def voltage_words(word_of_code):
    """Let ExactLimit take the voltage logs of this test's power settings.

    ExactLimit computes them from the settings of its own test cases, so the
    function it calls is swapped for the duration of one test.
    """
    saved = spec_power.voltage_word
    spec_power.voltage_word = word_of_code
    try:
        yield
    finally:
        spec_power.voltage_word = saved


def saturated_settings(case) -> PowerSettings:
    return PowerSettings(
        mantissa=[case["mantissa"]] * NUM_EVENTS, shift=[case["shift"]] * NUM_EVENTS,
        act_exponent=case["act_exponent"], volt_exponent=case["volt_exponent"],
        volt_offset=case["volt_offset"], leak_b_coef=case["b_coef"], leak_b_shift=case["b_shift"],
        leak_c_coef=case["c_coef"], leak_c_shift=case["c_shift"],
        log_c=Lns.unpack(int(case["log_c"], 16)), leak_a=Lns.unpack(int(case["leak_a"], 16)))


def expected_cluster_word(settings: PowerSettings, window_sum, vcode, temperature):
    """Cluster power word by the operations of the run, with the flags they raise. Every core
    sits at the rail code, so the core and rail voltages are one word."""
    activity = Lns.from_log2(float(np.log2(window_sum)) + settings.act_exponent)
    code = vcode + settings.volt_offset
    volts = Lns.from_log2(float(np.log2(code)) + settings.volt_exponent)
    results = []

    def op(function, *words, **options):
        results.append(function(*words, **options))
        return results[-1][0]

    factor = op(lns.mul, settings.log_c, volts)
    core = [op(lns.mul, activity, factor) for _ in range(4)]
    dynamic = op(lns.add, op(lns.add, core[0], core[1]), op(lns.add, core[2], core[3]))
    leak = lns.ZERO
    if not settings.leak_a.zero:
        t_term = op(lns.scale, word_of(temperature), settings.leak_b_coef, settings.leak_b_shift)
        v_term = op(lns.scale, word_of(vcode), settings.leak_c_coef, settings.leak_c_shift)
        power = op(lns.mul, op(lns.mul, settings.leak_a, t_term), v_term)
        leak = op(lns.div, lns.ZERO if volts.zero else power, volts)
    word = op(lns.mul, op(lns.add, dynamic, leak), volts)
    over = any(result[1] for result in results)
    under = any(result[2] for result in results)
    return word, volts, over, under


@test()
class SaturatedActivityEveryCore(ChbTest):
    """Every core at increment 7 on every event and every power word at the largest code."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["saturated"]
        errors = []
        tb.cores.set_events([[7] * NUM_EVENTS for _ in range(NUM_CORES)])
        settings = saturated_settings(case)
        await program(tb, settings.registers())
        await commit(tb)
        die, cluster = await settled_powers(tb)
        vcodes = list(tb.regulators.vcode)
        temperatures = [(await tb.read(f"THERMAL_TEMP{c}")) & 0x3FF for c in range(NUM_CLUSTERS)]

        # Sums saturate at 2^24 - 1, and every product after them at LNS_LOG_MAX
        window_sum = min(power_model.ACTIVITY_MAX, 320 * 7 * NUM_EVENTS
                         * (case["mantissa"] << case["shift"]))
        expected = [expected_cluster_word(settings, window_sum, vcodes[c], temperatures[c])
                    for c in range(NUM_CLUSTERS)]
        expected_die, (die_over, _) = die_word([item[0] for item in expected])
        for c in range(NUM_CLUSTERS):
            if cluster[c] != expected[c][0]:
                errors.append(f"CLUSTER_POWER{c} 0x{cluster[c].pack():05x}, model "
                              f"0x{expected[c][0].pack():05x}")
        if die != expected_die:
            errors.append(f"DIE_POWER 0x{die.pack():05x}, model 0x{expected_die.pack():05x}")
        power_over = die_over or any(item[2] for item in expected)
        status = await tb.read("LNS_STATUS")
        if bool(status & LNS_OVERFLOW) != power_over:
            errors.append(f"LNS_STATUS 0x{status:x} after saturated power runs")

        # Energy steps of nearly 2^32 carry into the high word every epoch
        await keeps_publishing(tb, errors, epochs=case["energy_epochs"])

        # Limit runs on a saturated die
        words = {name: int(word, 16) for name, word in case["limit_words"].items()}
        limit = WordLimitSettings().changed(**words)
        volts = {vcodes[c]: expected[c][1] for c in range(NUM_CLUSTERS)}
        with voltage_words(lambda vcode: volts[vcode]):
            first = await enable(tb, limit)
            checker = ExactLimit(tb, self.logger)
            seen, _ = await run_phases(tb, checker, first, [("saturated", limit, case["limit_runs"])])
        checker.report(case["limit_runs"])
        _, readout = seen["saturated"][-1]
        top = Lns(False, 0, LNS_TOP)
        if readout.average != [top, top] or readout.exceeded:
            errors.append(f"averages {readout.average}, exceeded {readout.exceeded}, expected "
                          f"the largest word with extension 0 and nothing exceeded")
        report(self, errors)


# ============================================================================
# Operating-point table at its ends
# ============================================================================
def table_of(rows):
    return [tuple(row) for row in rows]


async def dvfs_counts(tb, errors, label):
    """Timeouts and faults must stay at zero while every answer is inside its bound."""
    timeouts = await tb.read("DVFS_TIMEOUT_COUNT")
    state = await tb.read("DVFS_STATE")
    if timeouts or state >> 8 & 0xFFFF:
        errors.append(f"{label}: DVFS_TIMEOUT_COUNT {timeouts}, DVFS_STATE 0x{state:08x}, "
                      f"expected no timeout and no fault")


async def move_all(tb, errors, ratios, label, limit):
    since = tb.cycle
    await set_manual_ratios(tb, ratios, commit=False)
    await tb.commit_and_wait()
    await wait_quiet(tb, errors, limit=limit)
    applied = await read_bytes(tb, "DVFS_RATIO")
    if applied != list(ratios):
        errors.append(f"{label}: applied ratios {applied}, expected {list(ratios)}")
    return since


@test()
class TableEndsLargestBounds(ChbTest):
    """Ratios 0 and 255 at codes 0 and 255, slew 7 and every timeout at 0xFFFF, late answers."""

    WATCHDOG_CYCLES = 120 * 320

    async def body(self, tb):
        case = CASES["table_ends"]
        errors = []
        table = table_of(case["table"])
        settings = table_settings(table)
        late = case["late_cycles"]
        power = PowerSettings(mantissa=[case["mantissa"]] + [0] * (NUM_EVENTS - 1),
                              act_exponent=case["act_exponent"], volt_exponent=case["volt_exponent"],
                              volt_offset=case["volt_offset"], log_c=Lns.unpack(int(case["log_c"], 16)),
                              leak_a=lns.ZERO)
        EventDriver(tb, lambda epoch: cluster_counts([case["count"]] * NUM_CLUSTERS))
        await program(tb, power.registers())
        start_checkers(tb)

        # Bottom of the table with the largest bounds
        since = tb.cycle
        await program_dvfs(tb, [0] * NUM_CLUSTERS, table=table, volt_timeout=0xFFFF,
                           pll_timeout=0xFFFF, drain=0xFFFF, slew=7)
        await wait_quiet(tb, errors)
        # Trims and dropout stay at 0, so every core steps to the table need
        first = [("freq", 0), ("core", need(settings, 0)), ("volt", need(settings, 0))]
        for cluster in range(NUM_CLUSTERS):
            steps = rail_steps(tb, cluster, since)
            if steps != first:
                errors.append(f"cluster {cluster} to the first point: requests {steps}, "
                              f"expected {first}")
        vcodes = await read_bytes(tb, "DVFS_VCODE")
        if vcodes != [0] * NUM_CLUSTERS:
            errors.append(f"codes {vcodes} at ratio 0, expected {need(settings, 0)}")

        # Top of the table, half the rails and half the PLLs answering late
        for cluster in range(NUM_CLUSTERS // 2):
            tb.regulators.set_mode(cluster, LATE, late)
            tb.plls.set_mode(cluster + NUM_CLUSTERS // 2, LATE, late)
        since = await move_all(tb, errors, [255] * NUM_CLUSTERS, "last point", 6 * late)
        last = [("volt", need(settings, 255)), ("core", need(settings, 255)), ("freq", 255)]
        for cluster in range(NUM_CLUSTERS):
            steps = rail_steps(tb, cluster, since)
            if steps != last:
                errors.append(f"cluster {cluster} to the last point: requests {steps}, "
                              f"expected {last}")
        vcodes = await read_bytes(tb, "DVFS_VCODE")
        if vcodes != [255] * NUM_CLUSTERS:
            errors.append(f"codes {vcodes} at ratio 255, expected {need(settings, 255)}")
        await dvfs_counts(tb, errors, "slew 7, timeouts 0xFFFF")

        # Code 255 plus VOLT_OFFSET 255 is the largest nine-bit sum
        await tb.epochs(2)
        _, cluster = await spec_power.read_powers(tb)
        window_sum = case["count"] * case["mantissa"]
        for c in range(NUM_CLUSTERS):
            want = expected_cluster_word(power, window_sum, 255, 0)[0]
            if cluster[c].zero or abs(cluster[c].log - want.log) > VOLTAGE_SQUARE_ULP:
                errors.append(f"CLUSTER_POWER{c} 0x{cluster[c].pack():05x} on code 255 with "
                              f"offset 255, model 0x{want.pack():05x}")

        # Slew 7 alone carries a full-range lower past the late answers
        await commit_field(tb, "DVFS_TIMEOUT", "VOLT", 0)
        await move_all(tb, errors, [0] * NUM_CLUSTERS, "back to the first point", 6 * late)
        await dvfs_counts(tb, errors, "VOLT_TIMEOUT 0 and slew 7")

        # VOLT_TIMEOUT 0xFFFF plus a small step at slew 0 needs a 17-bit bound
        await tb.write("DVFS_TIMEOUT", 0xFFFF_FFFF)
        await tb.write_field("DVFS_CTRL", "VOLT_SLEW", 0)
        await move_all(tb, errors, [1] * NUM_CLUSTERS, "one step up", 6 * late)
        await dvfs_counts(tb, errors, "VOLT_TIMEOUT 0xFFFF and slew 0")

        errors.extend(await tb.compare_status(DVFS_STATUS))
        await keeps_publishing(tb, errors)
        finish(self, tb, errors)


@test()
class ZeroBoundsEveryCluster(ChbTest):
    """VOLT_TIMEOUT, PLL_TIMEOUT and DRAIN_TIME of 0 at slew 0 on all eight clusters at once."""

    WATCHDOG_CYCLES = 120 * 320

    async def body(self, tb):
        case = CASES["zero_bounds"]
        errors = []
        rng = random.Random(SEED_ZERO_BOUNDS)
        table = table_of(case["table"])
        start_checkers(tb)
        await program_dvfs(tb, [16] * NUM_CLUSTERS, table=table, volt_timeout=0, pll_timeout=0,
                           drain=0, slew=0)

        # Answers from prompt to never, with the targets moving under them
        behaviours = [(NORMAL, None), (LATE, case["late_cycles"]), (NEVER, None)]
        for _ in range(case["moves"]):
            for cluster in range(NUM_CLUSTERS):
                mode, delay = rng.choice(behaviours)
                tb.regulators.set_mode(cluster, mode, delay)
                mode, delay = rng.choice(behaviours)
                tb.plls.set_mode(cluster, mode, delay)
            ratios = [rng.choice(case["ratios"]) for _ in range(NUM_CLUSTERS)]
            await set_manual_ratios(tb, ratios)
            await tb.cycles(rng.randrange(*case["dwell_cycles"]))
            if rng.random() < 0.5:
                await tb.write("DVFS_FAULT", 0xFF)
        timeouts = await tb.read("DVFS_TIMEOUT_COUNT")
        faults = await tb.read("IRQ_STATUS") >> 8 & 1

        # Prompt answers and the fault clear must bring every cluster to its target
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.set_mode(cluster, NORMAL)
            tb.plls.set_mode(cluster, NORMAL)
            tb.regulators.release_stuck(cluster)
            tb.plls.release_stuck(cluster)
        await tb.write("DVFS_TIMEOUT", (40 << 16) | 40)
        await tb.write("DVFS_DRAIN", 20)
        await tb.commit_and_wait()
        await wait_quiet(tb, errors, limit=8 * case["late_cycles"])
        await tb.write("DVFS_FAULT", 0xFF)
        await wait_quiet(tb, errors, limit=8 * case["late_cycles"])
        applied = await read_bytes(tb, "DVFS_RATIO")
        vcodes = await read_bytes(tb, "DVFS_VCODE")
        settings = table_settings(table)
        wanted = [need(settings, ratio) for ratio in ratios]
        if applied != ratios or vcodes != wanted:
            errors.append(f"after the clear: ratios {applied} on codes {vcodes}, expected {ratios} "
                          f"on {wanted}")
        if timeouts < case["timeouts_min"] or not faults:
            errors.append(f"{timeouts} timeouts and fault status {faults}: the bounds of 0 were "
                          f"never reached, so the case checks nothing")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        await keeps_publishing(tb, errors)
        finish(self, tb, errors)


# ============================================================================
# Fast path at the ends of its settings
# ============================================================================
def fast_words(edge, ext_out_select=0xF) -> dict:
    margin = (edge["emerg"] << 8) | edge["warn"]
    level = edge["level"]
    thermal = edge["thermal"] | (edge["thermal"] << 16)
    words = {f"MARGIN_THRESHOLD{c}": margin for c in range(NUM_CLUSTERS)}
    words.update({
        "MARGIN_DEBOUNCE": edge["debounce"],
        "DROOP_LEVEL": (level << 8) | (level << 4) | level,
        "DROOP_TIMING": (edge["dwell"] << 16) | edge["hold"],
        "DROOP_SLOT": edge["slot_len"],
        "THERMAL_HOT": thermal,
        "THERMAL_CRIT": thermal,
        "THERMAL_CTRL": ((edge["invalid_limit"] << 16) | (ext_out_select << 8) | (1 << 4)
                         | edge["filter_shift"]),
    })
    return words


async def fast_path_edges(test, tb, edge, directed=None):
    errors = []
    rng = random.Random(SEED_FAST_EDGES)
    codes = [edge["warn"] - 1, edge["warn"], edge["warn"] + 1, 0, MARGIN_CLEAN, MARGIN_CLEAN]
    codes = [code for code in codes if 0 <= code <= MARGIN_CLEAN]
    temperatures = [edge["thermal"] - 1, edge["thermal"], edge["thermal"] + 1, 0, 1023]
    temperatures = [code for code in temperatures if 0 <= code <= 1023]

    # Filters loaded at the threshold first, so a large shift starts next to it
    tb.sensors.set_all(edge["thermal"])
    await tb.write("THERMAL_CTRL", 0)
    await tb.cycles(2 * NUM_CLUSTERS)
    await tb.write("DVFS_CAP_RATIO", CASES["fast_edges"]["cap_ratio"])
    await tb.commit_and_wait()
    await program(tb, {**fast_words(edge), "IRQ_ENABLE": 0x1F})
    tb.fast_path.start()
    tb.release.start()
    tb.dvfs.start()
    tb.irq.start()

    for index in range(CASES["fast_edges"]["events"]):
        choice = rng.random()
        if choice < 0.5:
            cluster = rng.randrange(NUM_CLUSTERS)
            for core in range(4 * cluster, 4 * cluster + 4):
                tb.cores.set_margin(core, rng.choice(codes))
        elif choice < 0.75:
            sensor = rng.randrange(NUM_CLUSTERS)
            tb.sensors.set_code(sensor, rng.choice(temperatures), int(rng.random() > 0.1))
        elif choice < 0.85:
            tb.sensors.set_ext_throttle(rng.randrange(2))
        elif choice < 0.9:
            await tb.write("SENSOR_INVALID", rng.getrandbits(8))
        elif choice < 0.95:
            await tb.read("DROOP_LOG_POP")
        else:
            errors.extend(await tb.compare_status(DROOP_STATUS + THERMAL_STATUS))
        await tb.cycles(rng.randrange(1, 48))
    tb.cores.set_all_margin(MARGIN_CLEAN)
    tb.sensors.set_ext_throttle(0)
    if directed is not None:
        await directed(tb, errors)

    # Every ended event is one log entry or one drop, read back against the model
    await tb.cycles(64)
    await tb.read("DROOP_LOG_DROPS")
    for _ in range((await tb.read("DROOP_LOG_COUNT")) + 1):
        await tb.read("DROOP_LOG_POP")
    tb.telemetry.check()
    await tb.cycles(64)
    errors.extend(await tb.compare_status(DROOP_STATUS + THERMAL_STATUS))
    test.logger.info(f"{tb.release.steps} release steps, {len(tb.fast_path.model.events)} droop "
                     f"events")
    if not tb.fast_path.model.events:
        errors.append("no droop event was seen, so the case checks nothing")
    await keeps_publishing(tb, errors)
    fast_finish(test, tb, errors)
    tb.dvfs.check()


@test()
class FastPathSmallestSettings(ChbTest):
    """DEBOUNCE, HOLD, DWELL, SLOT_LEN, FILTER_SHIFT and INVALID_LIMIT of 0, thresholds equal."""

    WATCHDOG_CYCLES = 80 * 320

    async def body(self, tb):
        await fast_path_edges(self, tb, CASES["fast_edges"]["smallest"])


@test()
class FastPathLargestSettings(ChbTest):
    """Every fast-path count at its largest value, levels at 7 and thresholds equal."""

    WATCHDOG_CYCLES = 80 * 320

    async def body(self, tb):
        await fast_path_edges(self, tb, CASES["fast_edges"]["largest"], largest_counts)


async def largest_counts(tb, errors):
    """Runs as long as the largest DEBOUNCE, INVALID_LIMIT and DWELL, on one cluster each."""
    case = CASES["fast_edges"]["counts"]
    debounce_cluster, sensor = case["debounce_cluster"], case["sensor"]
    dwell_cluster = case["dwell_cluster"]

    # Sensors one code under the thresholds, so no critical holds a level
    cool = CASES["fast_edges"]["largest"]["thermal"] - 1
    tb.sensors.set_all(cool)
    await tb.write("SENSOR_INVALID", 0xFF)

    # A warning-only code held past 255 cycles
    await tb.write(f"MARGIN_THRESHOLD{debounce_cluster}", case["warn_only_threshold"])
    for core in range(4 * debounce_cluster, 4 * debounce_cluster + 4):
        tb.cores.set_margin(core, case["warning_code"])
    await tb.cycles(case["debounce_cycles"])
    if not tb.fast_path.model.warning[debounce_cluster]:
        errors.append(f"the model never debounced cluster {debounce_cluster}, so the case "
                      f"checks nothing")
    for core in range(4 * debounce_cluster, 4 * debounce_cluster + 4):
        tb.cores.set_margin(core, MARGIN_CLEAN)
    await tb.cycles(case["debounce_cycles"])

    # 255 invalid samples in a row set the latch, a clear restarts the count
    await tb.write("SENSOR_INVALID", 0xFF)
    tb.sensors.set_code(sensor, 0, valid=1)
    await tb.cycles(case["invalid_cycles"])
    await tb.write("SENSOR_INVALID", 1 << sensor)
    await tb.cycles(case["invalid_cycles"])
    if not tb.fast_path.model.sensors[sensor].invalid_latch:
        errors.append(f"sensor {sensor} never latched invalid, so the case checks nothing")
    tb.sensors.set_code(sensor, cool, valid=1)
    await tb.write("SENSOR_INVALID", 1 << sensor)

    # HOLD 0 and DWELL 0xFFFF give one step at the first visit and none for 65,535 visits
    await tb.write("DROOP_TIMING", 0xFFFF << 16)
    await tb.write("DROOP_SLOT", 0)
    since = tb.cycle
    for core in range(4 * dwell_cluster, 4 * dwell_cluster + 4):
        tb.cores.set_margin(core, 0)
    await tb.cycles(4)
    for core in range(4 * dwell_cluster, 4 * dwell_cluster + 4):
        tb.cores.set_margin(core, MARGIN_CLEAN)
    await tb.cycles(case["dwell_cycles"])
    levels = [codes[4 * dwell_cluster] for cycle, codes in tb.ports.throttle_log if cycle > since]
    falls = sum(1 for before, after in zip(levels, levels[1:]) if after < before)
    if tb.ports.cluster_throttle(dwell_cluster) != [6] * 4 or falls != 1:
        errors.append(f"cluster {dwell_cluster} throttle {levels} after the emergency, expected one "
                      f"step from 7 to 6 under DWELL 0xFFFF")


# ============================================================================
# Table writes and commits in the boundary cycle
# ============================================================================
def raised(table, ratio, step):
    return [(r, v + step if r >= ratio else v) for r, v in table]


def ctrl_model(tb, cycle):
    return int(tb.regs.commit_pending_in(cycle)) | int(tb.regs.table_pending_in(cycle)) << 1


async def ctrl_expect(tb, errors, expected, what):
    value = await tb.read("CTRL")
    setup = tb.apb.last.cycle - 1
    model = ctrl_model(tb, setup)
    if value != expected or model != expected:
        errors.append(f"CTRL {what}: read 0x{value:x}, specified 0x{expected:x}, model 0x{model:x}")


async def write_in(tb, cycle, name, value, hold_from=None):
    register = tb.regs.lookup(name)
    await tb.apb.write_accepted_in(cycle, register.address, value, hold_from=hold_from)
    tb.regs.apb_write(register.address, value, 0xF, cycle)


def rails_since(tb, since):
    return [[code for rail, code in rail_steps(tb, cluster, since) if rail == "volt"]
            for cluster in range(NUM_CLUSTERS)]


@test()
class TableWritesOnTableCommitEdge(ChbTest):
    """An OP_POINT write or a COMMIT in cycle 319 of the edge that loads a pending table."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["table_edge"]
        errors = []
        ratio = case["ratio"]
        base = table_of(case["table"])
        start_checkers(tb)
        await program_dvfs(tb, [ratio] * NUM_CLUSTERS, table=base)
        await wait_quiet(tb, errors)

        # Table commit pending, and one more OP_POINT write accepted in its boundary cycle
        first = raised(base, ratio, case["steps"][0])
        late = raised(base, ratio, case["steps"][1])
        index = [r for r, _ in base].index(ratio)
        await tb.until_epoch_cycle(case["write_cycle"])
        for entry, (r, v) in enumerate(first):
            await tb.write(f"OP_POINT{entry}", (v << 8) | r)
        await tb.commit()
        await ctrl_expect(tb, errors, 0x3, "with a table commit pending")
        since = tb.cycle
        boundary = tb.boundary_cycle()
        r, v = late[index]
        await write_in(tb, boundary, f"OP_POINT{index}", (v << 8) | r)
        await tb.until(boundary + 2)
        await ctrl_expect(tb, errors, 0x0, "after the table commit")
        await tb.cycles(case["settle_cycles"])
        expected = [first[index][1]]

        # The OP_POINT write of cycle 319 counts as written since that table commit
        await tb.commit()
        await ctrl_expect(tb, errors, 0x3, "after COMMIT with an OP_POINT write from cycle 319")
        await tb.epochs(1)
        await tb.cycles(case["settle_cycles"])
        await ctrl_expect(tb, errors, 0x0, "after the second table commit")
        expected.append(late[index][1])

        # COMMIT in cycle 319 of the edge that makes the pending table commit
        final = raised(late, ratio, case["steps"][2] - case["steps"][1])
        await tb.write(f"OP_POINT{index}", (final[index][1] << 8) | ratio)
        await tb.commit()
        boundary = tb.boundary_cycle()
        await write_in(tb, boundary, "CTRL", 1)
        await tb.until(boundary + 2)
        await ctrl_expect(tb, errors, 0x1, "after COMMIT in the boundary cycle of a table commit")
        await tb.epochs(1)
        await tb.cycles(case["settle_cycles"])
        await ctrl_expect(tb, errors, 0x0, "after the main commit of that COMMIT")
        expected.append(final[index][1])

        for cluster, codes in enumerate(rails_since(tb, since)):
            if codes != expected:
                errors.append(f"cluster {cluster} voltage requests {codes}, expected {expected}")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        await keeps_publishing(tb, errors)
        finish(self, tb, errors)


# ============================================================================
# Ratio 0 posted by the limit stage, down to a rail at code 0
# ============================================================================
@test()
class LimitPostsRatioZero(ChbTest):
    """LOG_F_MIN and LOG_F_MAX at the most negative log give ratio 0, code 0 and a zero V'."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["ratio_zero"]
        errors = []
        power = PowerSettings(mantissa=[case["mantissa"]] + [0] * (NUM_EVENTS - 1),
                              act_exponent=case["act_exponent"], volt_exponent=case["volt_exponent"],
                              volt_offset=0, log_c=Lns.unpack(int(case["log_c"], 16)),
                              leak_a=Lns.unpack(int(case["leak_a"], 16)))
        table = table_of(case["table"])
        EventDriver(tb, lambda epoch: cluster_counts([case["count"]] * NUM_CLUSTERS))
        await program(tb, power.registers())
        await program(tb, {f"OP_POINT{i}": (v << 8) | r for i, (r, v) in enumerate(table)})
        await commit(tb)
        await settled_powers(tb)

        words = {name: int(word, 16) for name, word in case["limit_words"].items()}
        settings = WordLimitSettings().changed(**words)

        def volts(vcode):
            if vcode == 0:
                return lns.ZERO
            return Lns.from_log2(float(np.log2(vcode)) + case["volt_exponent"])

        with voltage_words(volts):
            first = await enable(tb, settings)
            checker = ExactLimit(tb, self.logger)
            await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)
            seen, _ = await run_phases(tb, checker, first, [("ratio 0", settings, case["runs"])])
        checker.report(case["runs"])
        status = await tb.read("LNS_STATUS")
        if status != model_flags(seen):
            errors.append(f"LNS_STATUS 0x{status:x}, model 0x{model_flags(seen):x}")

        # Rails at the first point of the table, where only leakage is left
        await tb.until_epoch_cycle(spec_power.POWER_READ_CYCLE)
        ratios = await read_ratios(tb)
        vcodes = await read_bytes(tb, "DVFS_VCODE")
        if ratios != [0] * NUM_CLUSTERS or vcodes != [table[0][1]] * NUM_CLUSTERS:
            errors.append(f"ratios {ratios} on codes {vcodes}, expected 0 on {table[0][1]}")
        die, cluster = await spec_power.read_powers(tb)
        expected = zero_code_run(power, cluster_counts([case["count"]] * NUM_CLUSTERS), vcodes)
        if cluster != expected.cluster or die != expected.die:
            errors.append(f"powers on code 0: clusters {[hex(w.pack()) for w in cluster]}, die "
                          f"0x{die.pack():05x}, model {[hex(w.pack()) for w in expected.cluster]} "
                          f"and 0x{expected.die.pack():05x}")
        # A zero cluster power is not over a zero cap, so the last run limits no cluster
        result, readout = seen["ratio 0"][-1]
        limited = sum(int(bit) << c for c, bit in enumerate(result.current_limited))
        if readout.current_limited != limited or readout.log_f != [lns.LOG_MIN] * NUM_CLUSTERS:
            errors.append(f"last run: current_limited 0x{readout.current_limited:02x}, log f "
                          f"{readout.log_f}, model 0x{limited:02x} and {lns.LOG_MIN}")
        await keeps_publishing(tb, errors)
        report(self, errors)


def zero_code_run(settings: PowerSettings, counts, vcodes):
    """Power run with every core at its rail code. B_COEF is 0 in every caller, so the
    temperature term is 1 and the sensor codes are left at 0."""
    sums = power_model.activity(counts, settings)
    return power_model.run(sums, vcodes, [0] * NUM_CLUSTERS, settings)


# ============================================================================
# Activity exponent at -32 and +31 on consecutive boundaries
# ============================================================================
@test()
class ActivityExponentEnds(ChbTest):
    """ACT_EXPONENT committed between -32 and +31, each window converted with its own."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["exponent_ends"]
        errors = []
        exponents = case["exponents"]
        settings = PowerSettings(mantissa=[case["mantissa"]] + [0] * (NUM_EVENTS - 1),
                                 shift=[case["shift"]] + [0] * (NUM_EVENTS - 1),
                                 act_exponent=exponents[0], volt_exponent=case["volt_exponent"],
                                 volt_offset=case["volt_offset"],
                                 log_c=Lns.unpack(int(case["log_c"], 16)), leak_a=lns.ZERO)
        EventDriver(tb, lambda epoch: cluster_counts([case["count"]] * NUM_CLUSTERS))
        await program(tb, settings.registers())
        first = await commit(tb)
        window_sum = case["count"] * case["mantissa"] << case["shift"]
        volts = Lns.from_log2(float(np.log2((tb.regulators.vcode[0] + case["volt_offset"])
                                            * 2.0 ** case["volt_exponent"])))

        def expected(exponent):
            activity = Lns.from_log2(float(np.log2(window_sum)) + exponent)
            word = dynamic_cluster([activity] * 4, volts, settings.log_c)
            return word, die_word([word] * NUM_CLUSTERS)[0]

        # The exponent of window first + i is committed in the epoch before it
        active = {first: exponents[0]}
        for index, exponent in enumerate(exponents[1:], start=1):
            await tb.until_epoch_cycle(case["commit_cycle"])
            epoch = tb.epoch()
            await tb.write("POWER_SCALE", PowerSettings(act_exponent=exponent,
                                                        volt_exponent=case["volt_exponent"],
                                                        volt_offset=case["volt_offset"]).scale_word())
            await tb.commit()
            active[epoch + 1] = exponent
            await self.check_window(tb, errors, epoch - 2, active, expected)
        for _ in range(2):
            await tb.until_epoch_cycle(case["commit_cycle"])
            await self.check_window(tb, errors, tb.epoch() - 2, active, expected)
        await keeps_publishing(tb, errors)
        report(self, errors)

    async def check_window(self, tb, errors, window, active, expected):
        """Powers published for `window`, read in the epoch two after it."""
        known = [epoch for epoch in active if epoch <= window]
        if not known:
            return
        exponent = active[max(known)]
        want, want_die = expected(exponent)
        die, cluster = await spec_power.read_powers(tb)
        self.logger.info(f"window {window} at ACT_EXPONENT {exponent}: clusters "
                         + " ".join(f"0x{word.pack():05x}" for word in cluster)
                         + f", die 0x{die.pack():05x}")
        for c in range(NUM_CLUSTERS):
            if cluster[c] != want:
                errors.append(f"window {window}, ACT_EXPONENT {exponent}: CLUSTER_POWER{c} "
                              f"0x{cluster[c].pack():05x}, model 0x{want.pack():05x}")
        if die != want_die:
            errors.append(f"window {window}, ACT_EXPONENT {exponent}: DIE_POWER "
                          f"0x{die.pack():05x}, model 0x{want_die.pack():05x}")


# ============================================================================
# Manual mode committed in the boundary cycle
# ============================================================================
@test()
class ManualCommitInBoundaryCycle(ChbTest):
    """MANUAL_ENABLE committed in cycle 319 reaches the limit run one epoch later."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["manual_boundary"]
        errors = []
        die, _ = await start_limit_words(tb, case["counts"])
        words = {name: int(word, 16) for name, word in case["limit_words"].items()}
        words["LIMIT_SHORT"] = words["LIMIT_LONG"] = Lns(False, 0, die.log + case["limit_log"]).pack()
        settings = WordLimitSettings().changed(**words)
        await program(tb, {"MANUAL_RATIO_LO": 0x1010_1010, "MANUAL_RATIO_HI": 0x1010_1010})
        first = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        checker.check_ratios = False

        # Each step writes MANUAL_ENABLE early in its epoch and commits it then or in cycle 319
        sampled = {}
        manual = False
        epoch = first
        modes = []
        for step in case["steps"]:
            staged = step["commit"]

            # The status read from cycle 305 runs past cycle 319, so a boundary commit takes the
            # bus before it and the read waits behind the write
            boundary_commit = None

            async def stage(staged=staged, epoch=epoch):
                nonlocal boundary_commit
                await tb.write_field("DVFS_CTRL", "MANUAL_ENABLE", int(staged["manual"]))
                if not staged["in_boundary_cycle"]:
                    await tb.commit()
                    return
                hold = tb.clock.cycle_of(epoch, spec_power.STATUS_READ_CYCLE - 1)
                boundary_commit = cocotb.start_soon(
                    write_in(tb, tb.boundary_cycle(epoch), "CTRL", 1, hold_from=hold))

            manual = sampled.get(epoch, manual)
            _, readout = await checker.run(epoch, settings, manual=manual,
                                           before_status=stage if staged else None)
            modes.append((epoch, manual, readout.log_f[0], readout.clamped))
            if boundary_commit is not None:
                await boundary_commit
            if staged:
                delay = 2 if staged["in_boundary_cycle"] else 1
                sampled[epoch + delay] = staged["manual"]
            epoch += 1
        clamped = [mode for mode in modes if mode[1]]
        if not clamped or any(mode[3] != 0xFF for mode in clamped):
            errors.append(f"runs with manual mode sampled: {clamped}, expected every cluster "
                          f"clamped")
        self.logger.info("run, manual sampled, log f of cluster 0, clamped: " + str(modes))
        checker.report(len(modes))
        await keeps_publishing(tb, errors)
        report(self, errors)


# ============================================================================
# Idle die under zero limits
# ============================================================================
@test()
class IdleDieUnderZeroLimits(ChbTest):
    """Every core idle with LEAK_A zero and both limits zero, where 0 / 0 is zero without a flag."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["idle_zero"]
        errors = []
        die, cluster = await start_limit_words(tb, [0] * NUM_CLUSTERS)
        if not die.zero or not all(word.zero for word in cluster):
            errors.append(f"idle die publishes 0x{die.pack():05x}, so the case checks nothing")
        settings = WordLimitSettings().changed(LIMIT_CTRL=1)
        first = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)
        seen, _ = await run_phases(tb, checker, first, [("idle", settings, case["runs"])])
        status = await tb.read("LNS_STATUS")
        checker.report(case["runs"])
        for _, readout in seen["idle"]:
            if readout.log_f != [BOOT_LOG_F] * NUM_CLUSTERS or readout.exceeded:
                errors.append(f"idle run: log f {readout.log_f}, exceeded {readout.exceeded}, "
                              f"expected {BOOT_LOG_F} held without a step and nothing exceeded")
        if status != model_flags(seen):
            errors.append(f"LNS_STATUS 0x{status:x}, model 0x{model_flags(seen):x}, with a zero "
                          f"limit over a zero average")
        await keeps_publishing(tb, errors)
        report(self, errors)


# ============================================================================
# Every unit at an edge at once
# ============================================================================
@test()
class EdgesMeetInOneRun(ChbTest):
    """Full-range limit law, table ends with zero bounds, smallest fast path and 319 commits."""

    WATCHDOG_CYCLES = 80 * 320

    async def body(self, tb):
        case = CASES["meet"]
        errors = []
        rng = random.Random(SEED_EDGES_MEET)
        counts = {}

        # A cluster on the heavy count is driven towards LOG_F_MIN, below ratio 1, and climbs
        # back on the lighter counts. Random draws can put one cluster on the heavy count for
        # most of the run and leave its PLL idle, so the heavy count goes to each in turn.
        def counts_for(epoch):
            heavy = epoch % NUM_CLUSTERS
            counts[epoch] = [case["heavy_count"] if c == heavy else rng.choice(case["counts"])
                             for c in range(NUM_CLUSTERS)]
            return cluster_counts(counts[epoch])

        EventDriver(tb, counts_for)
        await program(tb, limit_power_settings().registers())
        tables = [table_of(rows) for rows in case["tables"]]
        await program(tb, {f"OP_POINT{i}": (v << 8) | r for i, (r, v) in enumerate(tables[0])})
        await program(tb, {"DVFS_TIMEOUT": 0, "DVFS_DRAIN": 0})
        # Smallest fast-path counts, with the thermal thresholds left above every sensor
        fast = {**fast_words(CASES["fast_edges"]["smallest"]), "IRQ_ENABLE": 0x1F}
        fast.update(THERMAL_HOT=THERMAL_RESET, THERMAL_CRIT=THERMAL_RESET)
        await program(tb, fast)
        words = {name: int(word, 16) for name, word in case["limit_words"].items()}
        await program(tb, WordLimitSettings().changed(**words).registers())
        await tb.commit_and_wait()
        tb.dvfs.start(compare_model=True, follow=True)
        tb.fast_path.start()
        tb.release.start()
        tb.irq.start()

        # Half the PLLs lock later than a bound of 0 allows
        for cluster in range(NUM_CLUSTERS // 2):
            tb.plls.delay[cluster] = case["slow_lock_cycles"]

        finishes = []
        for epoch_index in range(case["epochs"]):
            await tb.until_epoch_cycle(case["write_cycle"])
            for _ in range(case["margin_changes"]):
                cluster = rng.randrange(NUM_CLUSTERS)
                for core in range(4 * cluster, 4 * cluster + 4):
                    tb.cores.set_margin(core, rng.choice([0, 1, MARGIN_CLEAN]))
            if epoch_index % case["clear_every"] == 0:
                await tb.write("DVFS_FAULT", 0xFF)
            table_epoch = epoch_index % case["table_every"] == case["table_every"] - 1
            if table_epoch:
                table = tables[(epoch_index // case["table_every"] + 1) % len(tables)]
                for i, (r, v) in enumerate(table):
                    await tb.write(f"OP_POINT{i}", (v << 8) | r)

            await tb.until_epoch_cycle(case["read_cycle"])
            epoch = tb.epoch()
            finish = (await tb.read("LIMIT_FINISH")) & 0x1FF
            power = (await tb.read("POWER_STATE")) & 0x1FF
            finishes.append((epoch, power, finish))

            # The new table is committed in the boundary cycle
            if table_epoch:
                await write_in(tb, tb.boundary_cycle(epoch), "CTRL", 1)
        tb.cores.set_all_margin(MARGIN_CLEAN)

        late = [item for item in finishes[2:] if item[1:] != (POWER_FINISH_CYCLE, LIMIT_POST_CYCLE)]
        if late:
            errors.append(f"epochs whose power or limit stage did not finish in its cycle: {late[:8]}")
        moves = [len(tb.plls.handshakes(c)) for c in range(NUM_CLUSTERS)]
        timeouts = await tb.read("DVFS_TIMEOUT_COUNT")
        self.logger.info(f"PLL requests per cluster {moves}, table commits {tb.regs.table_commits}, "
                         f"timeouts {timeouts}")
        if tb.regs.table_commits < 2 or min(moves) < case["epochs"] // 4 or not timeouts:
            errors.append(f"{tb.regs.table_commits} table commits, PLL requests {moves} and "
                          f"{timeouts} timeouts, so the edges did not meet")
        await keeps_publishing(tb, errors)
        tb.dvfs.check()
        fast_finish(self, tb, errors)


# ============================================================================
# Averages at the ends of KEEP
# ============================================================================
def fine_log(word: Lns) -> int:
    return (word.log << lns.EXT_BITS) + word.ext


@test()
class AveragesAtKeepEnds(ChbTest):
    """KEEP of one ulp below 1.0 still moves the average every run, and KEEP of 2^-16 follows P."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["keep_ends"]
        errors = []
        counts = list(case["counts"])
        EventDriver(tb, lambda epoch: cluster_counts(counts))
        await program(tb, limit_power_settings().registers())
        await commit(tb)
        await settled_powers(tb)

        keep = [Lns.unpack(int(word, 16)) for word in case["keep"]]
        alpha = [Lns.from_log2(float(np.log2(1.0 - 2.0 ** word.log2))) for word in keep]
        words = {name: int(word, 16) for name, word in case["limit_words"].items()}
        words.update(KEEP_SHORT=keep[0].pack(), KEEP_LONG=keep[1].pack(),
                     ALPHA_SHORT=alpha[0].pack(), ALPHA_LONG=alpha[1].pack())
        first = await enable(tb, WordLimitSettings().changed(**words))
        counts[:] = case["step_counts"]

        previous = None
        moves = []
        for epoch in range(first, first + case["runs"]):
            await tb.until(tb.clock.cycle_of(epoch, spec_power.POWER_READ_CYCLE))
            die = Lns.unpack(await tb.read("DIE_POWER"))
            await tb.until(tb.clock.cycle_of(epoch, spec_power.STATUS_READ_CYCLE))
            average = [Lns.unpack_ext(await tb.read(name))
                       for name in ("AVERAGE_SHORT", "AVERAGE_LONG")]
            for window in range(2):
                if previous is None:
                    want = Lns(False, die.sign, die.log, 0)
                    allowed = 0
                else:
                    kept, _, _ = lns.mul(previous[window], keep[window], extended=True)
                    fresh, _, _ = lns.mul(alpha[window], die)
                    want, _, _ = lns.add(kept, fresh, extended=True)
                    allowed = EXTENDED_ADD_UNITS
                got = average[window]
                if got.zero or abs(fine_log(got) - fine_log(want)) > allowed:
                    errors.append(f"run of epoch {epoch}, window {window}: average "
                                  f"0x{got.pack_ext():06x}, model 0x{want.pack_ext():06x} from "
                                  f"the previous average and P_die 0x{die.pack():05x}")
            if previous is not None:
                moves.append(fine_log(previous[0]) - fine_log(average[0]))
            previous = average
        self.logger.info(f"short average moved by {moves} units of 2^-16 per run")
        if not any(moves):
            errors.append("the die power never stepped, so the case checks nothing")
        await keeps_publishing(tb, errors)
        report(self, errors)


# ============================================================================
# Voltage bounds at the ends of VOLT_SLEW
# ============================================================================
@test()
class VoltageBoundsAtSlewEnds(ChbTest):
    """A silent rail times out on D << VOLT_SLEW at slew 0 and 7, and its retry on 255 << slew."""

    WATCHDOG_CYCLES = 80 * 320

    async def body(self, tb):
        case = CASES["slew_ends"]
        errors = []
        cluster = case["cluster"]
        table = table_of(case["table"])
        settings = table_settings(table)
        ratios = [case["ratios"][0]] * NUM_CLUSTERS
        start_checkers(tb)
        await program_dvfs(tb, ratios, table=table, volt_timeout=0, slew=0)
        await wait_quiet(tb, errors)

        for slew, ratio, answer_retry in case["phases"]:
            await commit_field(tb, "DVFS_CTRL", "VOLT_SLEW", slew)
            low = need(settings, ratios[cluster])
            step = need(settings, ratio) - low
            tb.regulators.set_mode(cluster, NEVER)
            since = tb.cycle
            ratios[cluster] = ratio
            await set_manual_ratios(tb, ratios)

            # First attempt on the step, its retry on 255 while the rail is uncertain
            shake = await wait_request(tb, tb.regulators, cluster, since=since)
            fall = await wait_fall(tb, shake, limit=case["wait_limit"])
            if answer_retry:
                tb.regulators.set_mode(cluster, NORMAL)
            expiry = expiry_visit(tb, shake.req_cycle, fixed(step << slew))
            if fall != expiry + 1:
                errors.append(f"slew {slew}: request of {step} codes from cycle {shake.req_cycle} "
                              f"fell in cycle {fall}, expected {expiry + 1}")
            retry = await wait_request(tb, tb.regulators, cluster, since=fall + 1)
            retry_fall = await wait_fall(tb, retry, limit=case["wait_limit"])
            if not answer_retry:
                expiry = expiry_visit(tb, retry.req_cycle, fixed(UNCERTAIN_STEP << slew))
                if retry_fall != expiry + 1:
                    errors.append(f"slew {slew}: retry from cycle {retry.req_cycle} fell in cycle "
                                  f"{retry_fall}, expected {expiry + 1} on 255 codes")
                tb.regulators.set_mode(cluster, NORMAL)
                await tb.write("DVFS_FAULT", 1 << cluster)
            if retry.payload != shake.payload:
                errors.append(f"slew {slew}: retry payload {retry.payload}, first {shake.payload}")
            await wait_quiet(tb, errors, limit=case["wait_limit"])

        vcodes = await read_bytes(tb, "DVFS_VCODE")
        if vcodes[cluster] != need(settings, ratios[cluster]):
            errors.append(f"cluster {cluster} on code {vcodes[cluster]}, expected "
                          f"{need(settings, ratios[cluster])}")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        await keeps_publishing(tb, errors)
        finish(self, tb, errors)


# ============================================================================
# Every setting at all ones, then at all zeros
# ============================================================================
async def write_every_setting(tb, value, keep):
    """Write `value` to every RW and RWS register not in `keep`, then commit."""
    for register in tb.regs:
        if register.access in (RW, RWS) and register.name not in keep:
            await tb.write(register.name, value)
    for name, word in keep.items():
        await tb.write(name, word)
    await tb.commit_and_wait()


async def margin_traffic(tb, rng, codes, changes):
    for _ in range(changes):
        cluster = rng.randrange(NUM_CLUSTERS)
        for core in range(4 * cluster, 4 * cluster + 4):
            tb.cores.set_margin(core, rng.choice(codes))
        await tb.cycles(rng.randrange(1, 64))


def out_of_range_point(settings):
    """Ratios, rail codes and core codes reached from boot at the manual ratios.

    A bank that breaks the range rule (255 - 1 + 63 > 255) takes the rail to 255, fits no
    core step under 255 - 63 and leaves the frequency at the boot ratio.
    """
    ratios, vcodes, cores = [], [], []
    for cluster in range(NUM_CLUSTERS):
        ratio = settings["manual_ratio"][cluster]
        targets = [core_target(settings, ratio, core) for core in cores_of(cluster)]
        rail = min(CODE_MAX, max(need(settings, ratio),
                                 max(targets + [BOOT_CORE_VCODE]) + settings["dropout"]))
        stepped = all(code <= rail - settings["dropout"] for code in targets)
        held = targets if stepped else [BOOT_CORE_VCODE] * len(targets)
        raised = stepped and all(code + settings["dropout"] <= rail for code in targets)
        ratios.append(ratio if raised else BOOT_RATIO)
        vcodes.append(rail)
        cores.extend(held)
    return ratios, vcodes, cores


@test()
class EverySettingAllOnes(ChbTest):
    """Every writable field at its largest code, so LNS words are zero and manual ratios 255."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["all_ones"]
        errors = []
        rng = random.Random(SEED_ALL_ONES)

        # Trim -1 with dropout 63 leaves every core below its need at any ratio, so only the
        # dropout side of the supply check can hold
        tb.supply.check_need = False
        await write_every_setting(tb, 0xFFFF_FFFF, {"IRQ_ENABLE": IRQ_ALL})
        await margin_traffic(tb, rng, [0, 40, MARGIN_CLEAN], case["margin_changes"])
        await wait_quiet(tb, errors, limit=case["settle_cycles"])
        ratios = await read_bytes(tb, "DVFS_RATIO")
        vcodes = await read_bytes(tb, "DVFS_VCODE")
        cores = [await tb.read(f"DVFS_CORE_VCODE{n}") for n in range(NUM_CLUSTERS)]
        cores = [word >> (8 * i) & 0xFF for word in cores for i in range(4)]
        want_ratios, want_vcodes, want_cores = out_of_range_point(dvfs_settings_from(tb.regs))
        if ratios != want_ratios or vcodes != want_vcodes or cores != want_cores:
            errors.append(f"ratios {ratios} on codes {vcodes} with cores {cores}, expected "
                          f"{want_ratios} on {want_vcodes} with cores {want_cores}")

        # Zero power, zero limits and manual mode clamp every cluster at a LOG_F_MAX of -1
        settings = WordLimitSettings().changed(**{name: tb.regs.program[tb.regs.lookup(name).address]
                                                  for name in LIMIT_RESET_WORDS})
        for _ in range(case["runs"]):
            await tb.until_epoch_cycle(spec_power.POWER_READ_CYCLE)
            die, cluster = await spec_power.read_powers(tb)
            model = LimitModel(settings, LimitState(loaded=True))
            result = model.step(die, cluster, [lns.ONE] * NUM_CLUSTERS, manual=True)
            await tb.until_epoch_cycle(spec_power.STATUS_READ_CYCLE)
            readout = await read_limit(tb)
            seen = (readout.average, readout.headroom, readout.exceeded, readout.clamped,
                    readout.current_limited, readout.log_f, readout.finish_cycle)
            want = (result.average, result.headroom, 0, 0xFF, 0, result.log_f, LIMIT_POST_CYCLE)
            if not die.zero or seen != want:
                errors.append(f"epoch {readout.epoch}: die 0x{die.pack():05x}, limit status {seen}, "
                              f"model {want}")
        status = await tb.read("LNS_STATUS")
        if status:
            errors.append(f"LNS_STATUS 0x{status:x} with every LNS setting the zero word")
        errors.extend(await tb.compare_status(DVFS_STATUS + DROOP_STATUS + THERMAL_STATUS))
        await keeps_publishing(tb, errors)
        tb.dvfs.check()
        fast_finish(self, tb, errors)


@test()
class EverySettingAllZeros(ChbTest):
    """Every writable field at 0, so the table holds ratio 0 at code 0 and LNS words are 1.0."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["all_zeros"]
        errors = []
        rng = random.Random(SEED_ALL_ZEROS)
        await write_every_setting(tb, 0, {})
        await margin_traffic(tb, rng, [0, 1, MARGIN_CLEAN], case["margin_changes"])
        await wait_quiet(tb, errors, limit=case["settle_cycles"])
        ratios = await read_bytes(tb, "DVFS_RATIO")
        vcodes = await read_bytes(tb, "DVFS_VCODE")
        if ratios != [0] * NUM_CLUSTERS or vcodes != [0] * NUM_CLUSTERS:
            errors.append(f"ratios {ratios} on codes {vcodes}, expected the only point 0 on 0")

        # No activity and a zero V' on every rail and core, so every power is the zero word
        await tb.epochs(2)
        await tb.until_epoch_cycle(spec_power.POWER_READ_CYCLE)
        die, cluster = await spec_power.read_powers(tb)
        settings = power_model.power_settings_from(tb.regs)
        expected = zero_code_run(settings, np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64),
                                 vcodes)
        if cluster != expected.cluster or die != expected.die:
            errors.append(f"clusters {[hex(word.pack()) for word in cluster]}, die "
                          f"0x{die.pack():05x}, model {[hex(w.pack()) for w in expected.cluster]} "
                          f"and 0x{expected.die.pack():05x}")
        errors.extend(await tb.compare_status(DVFS_STATUS + DROOP_STATUS + THERMAL_STATUS))
        await keeps_publishing(tb, errors)
        tb.dvfs.check()
        fast_finish(self, tb, errors)


# ============================================================================
# Invalid sensors at the smallest INVALID_LIMIT under the limit stage
# ============================================================================
@test()
class InvalidLatchCapsLimit(ChbTest):
    """INVALID_LIMIT 0 latches on one sample, and the latch caps log f at LOG_F_SAFE."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["invalid_caps"]
        errors = []
        invalid = [c in case["invalid_sensors"] for c in range(NUM_CLUSTERS)]
        hot = [c in case["hot_sensors"] for c in range(NUM_CLUSTERS)]
        threshold = case["hot_code"] | case["hot_code"] << 16
        await program(tb, {"THERMAL_CTRL": 0, "THERMAL_HOT": threshold})
        await program(tb, {"DVFS_CAP_RATIO": int(case["dvfs_caps"], 16)})
        for c in range(NUM_CLUSTERS):
            if hot[c]:
                tb.sensors.set_code(c, case["hot_code"])
            if invalid[c]:
                tb.sensors.set_code(c, case["invalid_code"])
        die, _ = await start_limit_words(tb, case["counts"])
        state = await tb.read("THERMAL_STATE")
        latched = [bool(state >> (16 + c) & 1) for c in range(NUM_CLUSTERS)]
        critical = [bool(state >> (8 + c) & 1) for c in range(NUM_CLUSTERS)]
        hot_bits = sum(int(hot[c]) << c for c in range(NUM_CLUSTERS))
        if latched != invalid or critical != invalid or state & 0xFF != hot_bits:
            errors.append(f"THERMAL_STATE 0x{state:08x} before the runs, expected sensors "
                          f"{case['invalid_sensors']} invalid and critical, {case['hot_sensors']} hot")

        words = {name: int(word, 16) for name, word in case["limit_words"].items()}
        words["LIMIT_SHORT"] = words["LIMIT_LONG"] = Lns(False, 0, die.log + case["limit_log"]).pack()
        settings = WordLimitSettings().changed(**words)
        first = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)

        # Every sensor back to a cool valid code, so no cap is left and the pool stays empty
        async def restore():
            tb.sensors.set_all(case["restored_code"])
            await tb.write("SENSOR_INVALID", 0xFF)

        epoch = first
        capped = None
        for run in range(case["runs"]):
            last = run == case["runs"] - 1
            _, capped = await checker.run(epoch, settings, hot=hot, critical=invalid,
                                          before_status=restore if last else None)
            epoch += 1
        released = []
        for _ in range(case["released_runs"]):
            _, readout = await checker.run(epoch, settings)
            released.append(readout)
            epoch += 1
        checker.report(case["runs"] + case["released_runs"])

        safe, top = signed_log(words["LOG_F_SAFE"]), signed_log(words["LOG_F_HOT"])
        expected = [safe if invalid[c] else top if hot[c] else None for c in range(NUM_CLUSTERS)]
        for c in range(NUM_CLUSTERS):
            if expected[c] is not None and capped.log_f[c] != expected[c]:
                errors.append(f"cluster {c} at log f {capped.log_f[c]} under its cap, expected "
                              f"{expected[c]}")
        if not any(released[-1].log_f[c] > safe for c in range(NUM_CLUSTERS) if invalid[c]):
            errors.append(f"log f {released[-1].log_f} after the clear, the safe cap did not lift")
        await keeps_publishing(tb, errors)
        report(self, errors)


# ============================================================================
# Table write in the boundary cycle of a held table commit
# ============================================================================
@test()
class TableWriteInHeldBoundary(ChbTest):
    """An OP_POINT write in cycle 319 of a held table commit joins that commit when it lands."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["held_edge"]
        errors = []
        ratio, lowered, cluster = case["ratio"], case["lowered_ratio"], case["cluster"]
        base = table_of(case["table"])
        start_checkers(tb)
        ratios = [ratio] * NUM_CLUSTERS
        await program_dvfs(tb, ratios, table=base)
        await wait_quiet(tb, errors)

        # A slow voltage lower holds the table commit across the boundary
        tb.regulators.set_mode(cluster, LATE, case["late_cycles"])
        since = tb.cycle
        ratios[cluster] = lowered
        await set_manual_ratios(tb, ratios, commit=False)
        await tb.commit_and_wait()
        low = need(table_settings(base), lowered)
        await wait_request(tb, tb.regulators, cluster, payload=low, since=since)
        first = raised(base, ratio, case["steps"][0])
        index = [r for r, _ in base].index(ratio)
        for entry, (r, v) in enumerate(first):
            await tb.write(f"OP_POINT{entry}", (v << 8) | r)
        await tb.commit()
        boundary = tb.boundary_cycle()
        late = raised(base, ratio, case["steps"][1])
        await write_in(tb, boundary, f"OP_POINT{index}", (late[index][1] << 8) | ratio)
        await tb.until(boundary + 2)
        await ctrl_expect(tb, errors, 0x2, "with the table commit held over the boundary")

        # The lower lands, and the next boundary loads the table with the cycle-319 write
        await tb.epochs(1)
        await tb.cycles(case["settle_cycles"])
        await ctrl_expect(tb, errors, 0x0, "after the held table commit")
        if tb.regs.table_commits < 2:
            errors.append("the table commit did not land in the epoch after the lower")
        await tb.commit()
        await ctrl_expect(tb, errors, 0x1, "after COMMIT with no OP_POINT write since the table commit")
        await wait_quiet(tb, errors)
        for other, codes in enumerate(rails_since(tb, since)):
            expected = [low] if other == cluster else [late[index][1]]
            if codes != expected:
                errors.append(f"cluster {other} voltage requests {codes}, expected {expected}")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        await keeps_publishing(tb, errors)
        finish(self, tb, errors)
