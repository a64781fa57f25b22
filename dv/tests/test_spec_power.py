# ============================================================================
# test_spec_power.py : exact power model and limit rules at the top level
# ============================================================================

import json
from dataclasses import dataclass, replace
from pathlib import Path

import numpy as np

from model import lns
from model import power as power_model
from model.limit import LimitModel, LimitSettings, LimitState, log_f_bounds, positive
from model.lns import Lns
from model.power import NUM_CLUSTERS, NUM_CORES, NUM_EVENTS, PowerSettings
from power_bench import (CORES, INPUT_NAMES, LIMIT_POST_CYCLE, RAILS, TEMPERATURES, EventDriver,
                         InputTrace, commit, manual_words, program, read_limit)
from tb import LATE, NEVER, NORMAL, ChbTest, test
from tb.stages import LNS_LATENCY, item_cycles

CASES = json.loads((Path(__file__).parent / "cases" / "spec_power.json").read_text())

# Every power below is built from powers of two and exact products, so the
# block must give exactly the model word. Sums of unequal words are avoided
# wherever a result feeds a compare, and the model records any that remain.

BOOT_LOG_F        = 4096
THERMAL_SHIFT_0   = 0x00040000
LNS_OVERFLOW      = 1
LNS_UNDERFLOW     = 2
IRQ_EXCEEDED      = 1 << 7
IRQ_LNS_OVERFLOW  = 1 << 10
IRQ_LNS_UNDERFLOW = 1 << 11
IRQ_LNS_FLAGS     = IRQ_LNS_OVERFLOW | IRQ_LNS_UNDERFLOW

# A source in cycle t is in IRQ_STATUS from t + 1 and drives irq in t + 2
IRQ_DELAY         = 2

EPOCH_LAST        = 319

# Read cycles of a limit run
POWER_READ_CYCLE  = 8
RATIO_READ_CYCLE  = 150
STATUS_READ_CYCLE = LIMIT_POST_CYCLE + 2

# The antilog result is within one unit of a 13-bit significand, so a ratio
# that lies this close to a half may round either way
RATIO_HALF_BAND   = 2.0 ** -12


# ============================================================================
# Stimulus
# ============================================================================
def cluster_counts(counts) -> np.ndarray:
    """Counts of event 0 per core, the same for the four cores of a cluster."""
    table = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
    table[:, 0] = np.repeat(np.asarray(counts, dtype=np.int64), NUM_CORES // NUM_CLUSTERS)
    return table


def word_of(log) -> Lns:
    return Lns(False, 0, int(log))


def limit_power_settings() -> PowerSettings:
    case = CASES["limit_power"]
    return PowerSettings(
        mantissa=[case["mantissa"]] + [0] * (NUM_EVENTS - 1), act_exponent=case["act_exponent"],
        volt_exponent=case["volt_exponent"], volt_offset=case["volt_offset"],
        log_c=word_of(case["log_c"]), leak_a=lns.ZERO)


def ratio_of(code) -> float:
    """Ratio whose Q5.10 log is exactly `code`."""
    return float(2.0 ** (code / 1024.0))


def limit_settings(case, **changes) -> LimitSettings:
    base = dict(limit=(64.0, 64.0), alpha=(1.0, 1.0), current_max=case.get("current_max", 1000.0),
                weight=(1.0 / NUM_CLUSTERS,) * NUM_CLUSTERS, gain_coef=case["gain_coef"],
                gain_shift=case["gain_shift"], ratio_min=ratio_of(case["log_f_min"]),
                ratio_max=ratio_of(case["log_f_max"]), ratio_hot=ratio_of(case["log_f_max"]),
                ratio_ext=ratio_of(case["log_f_max"]), ratio_safe=ratio_of(case["log_f_max"]))
    base.update(changes)
    return LimitSettings(**base)


# ============================================================================
# Power readout
# ============================================================================
async def read_powers(tb):
    epoch = tb.epoch()
    cluster = [Lns.unpack(await tb.read(f"CLUSTER_POWER{c}")) for c in range(NUM_CLUSTERS)]
    die = Lns.unpack(await tb.read("DIE_POWER"))
    assert tb.epoch() == epoch, "power readout crossed a boundary"
    return die, cluster


async def settled_powers(tb, epochs=6):
    """Published powers once two epochs in a row show the same words.

    The first window weighted with new settings closes in the epoch of the
    commit and is published at the end of the next one.
    """
    await tb.epochs(1)
    previous = None
    for _ in range(epochs):
        await tb.until_epoch_cycle(POWER_READ_CYCLE)
        powers = await read_powers(tb)
        if powers == previous:
            return powers
        previous = powers
    raise AssertionError(f"published powers did not settle in {epochs} epochs")


async def read_ratios(tb):
    applied = await tb.read("DVFS_RATIO_LO") | (await tb.read("DVFS_RATIO_HI") << 32)
    return [applied >> (8 * c) & 0xFF for c in range(NUM_CLUSTERS)]


def fine_log(word: Lns) -> int:
    return (word.log << lns.EXT_BITS) + word.ext


def describe(word: Lns) -> str:
    return f"0x{word.pack():05x} ({word.value():.6g})"


# ============================================================================
# Exact limit runs
# ============================================================================
class ExactLimit:
    """Predicts each limit run from the powers it reads, starting from the boot state.

    With alpha 1 each average is the die power word. With no sum between two
    words on the way, every other status field is exact as well. With
    `split_bounds` set, a run whose only such sums are those of the pool split
    (items 36 to 51) is still predicted when no ADD or SUB error of the split
    can move any log_f or cap test, as `log_f_bounds` finds them.
    """

    SPLIT_STAGES = {"pool", "weight", "shifted"}

    def __init__(self, tb, log, average_band=0, split_bounds=False):
        self.tb = tb
        self.log = log
        self.average_band = average_band
        self.split_bounds = split_bounds
        self.state = LimitState()
        self.errors = []
        self.runs = 0
        self.posted = None
        self.check_ratios = True

        # The DVFS model cannot follow targets posted by the limit stage
        tb.dvfs.start(compare_model=False)

    @property
    def vcodes(self):
        """Rail codes read by the power run of each epoch since reset."""
        return self.tb.irq.stages.reads.rail_codes()

    def check(self, label, got, want):
        if got != want:
            self.errors.append(f"{label}: read {got}, model {want}")

    async def run(self, epoch, settings: LimitSettings, before_status=None, **flags):
        tb = self.tb
        await tb.until(tb.clock.cycle_of(epoch, POWER_READ_CYCLE))
        die, cluster = await read_powers(tb)

        # Voltage logs of the previous power run
        vcodes = self.vcodes.get(epoch - 1, tb.regulators.vcode)
        volts = [voltage_word(vcodes[c]) for c in range(NUM_CLUSTERS)]

        # Ratios of the previous run
        if self.posted is not None and self.check_ratios:
            await tb.until(tb.clock.cycle_of(epoch, RATIO_READ_CYCLE))
            self.compare_ratios(epoch - 1, await read_ratios(tb), flags)
        if before_status is not None:
            await before_status()

        loading = not self.state.loaded
        log_f_before = list(self.state.log_f)
        result = LimitModel(settings, self.state).step(die, cluster, volts, **flags)
        inexact = result.inexact - {"headroom"}
        if self.split_bounds and inexact and inexact <= self.SPLIT_STAGES:
            bounds = log_f_bounds(settings, log_f_before, result.average, die, cluster, volts,
                                  **flags)
            moved = [c for c in range(NUM_CLUSTERS)
                     if bounds[c] != (result.log_f[c], result.log_f[c]) or result.cap_tie[c]]
            self.log.info(f"run of epoch {epoch}: split sums between two words, log f bounds "
                          f"{bounds}, open clusters {moved}")
            if not moved:
                inexact = set()
        assert not inexact, (f"run of epoch {epoch}: the scenario leaves a sum between two words "
                             f"in {sorted(inexact)}, so no exact prediction exists")

        await tb.until(tb.clock.cycle_of(epoch, STATUS_READ_CYCLE))
        readout = await read_limit(tb)
        label = f"run of epoch {epoch}"
        for window in range(2):
            band = 0 if loading or settings.log_keep(window).zero else self.average_band
            self.compare_average(f"{label} average[{window}]", readout.average[window],
                                 result.average[window], band)
            self.compare_headroom(f"{label} headroom[{window}]", readout.headroom[window],
                                  result.headroom[window], "headroom" in result.inexact)
        self.check(f"{label} exceeded", readout.exceeded,
                   sum(int(bit) << w for w, bit in enumerate(result.exceeded)))
        self.check(f"{label} clamped", f"0x{readout.clamped:02x}",
                   f"0x{sum(int(bit) << c for c, bit in enumerate(result.clamped)):02x}")
        self.check(f"{label} current_limited", f"0x{readout.current_limited:02x}",
                   f"0x{sum(int(bit) << c for c, bit in enumerate(result.current_limited)):02x}")
        self.check(f"{label} log_f", readout.log_f, result.log_f)
        self.check(f"{label} finish cycle", readout.finish_cycle, LIMIT_POST_CYCLE)
        self.log.info(f"{label}: die {die.value():.4g} W, error {result.binding.value():.4g}, "
                      f"log f {readout.log_f}, clamped 0x{readout.clamped:02x}")
        self.posted = (result.ratio, result.ratio_exact)
        self.runs += 1
        return result, readout

    def resync(self, readout):
        """Continue from the state the block read out, after a run that was not predicted."""
        self.state = LimitState(average=list(readout.average), log_f=list(readout.log_f),
                                loaded=True)
        self.posted = None

    def compare_average(self, label, got: Lns, want: Lns, band):
        """An extended sum is within 16 units of 2^-16 of its inputs, and the error of the
        kept average adds at most 16 / alpha units."""
        if band == 0 or got.zero or want.zero or got.sign != want.sign:
            self.check(label, f"0x{got.pack_ext():06x}", f"0x{want.pack_ext():06x}")
        elif abs(fine_log(got) - fine_log(want)) > band:
            self.errors.append(f"{label}: read 0x{got.pack_ext():06x}, model "
                               f"0x{want.pack_ext():06x} within {band} units of 2^-16")

    def compare_headroom(self, label, got: Lns, want: Lns, rounded):
        """A difference that falls between two words is within one ulp of it."""
        if not rounded or want.zero:
            self.check(label, describe(got), describe(want))
        elif got.zero or got.sign != want.sign or abs(got.log - want.log) > 1:
            self.errors.append(f"{label}: read {describe(got)}, model {describe(want)} "
                               f"within one ulp")

    def compare_ratios(self, epoch, applied, flags):
        ratios, exact = self.posted
        for c in range(NUM_CLUSTERS):
            if flags.get("hot") and flags["hot"][c]:
                continue
            near_half = abs(exact[c] - np.floor(exact[c]) - 0.5) <= RATIO_HALF_BAND * exact[c]
            allowed = {ratios[c]}
            if near_half and exact[c] < 255:
                allowed |= {int(np.floor(exact[c])), int(np.floor(exact[c])) + 1}
            if applied[c] not in allowed:
                self.errors.append(f"ratio of cluster {c} posted by the run of epoch {epoch}: "
                                   f"applied {applied[c]}, model {ratios[c]} "
                                   f"(2^(log f / 1024) = {exact[c]:.4f})")

    def report(self, runs):
        for line in self.errors[:24]:
            self.log.error(line)
        assert self.runs >= runs, f"only {self.runs} limit runs were checked, planned {runs}"
        assert not self.errors, f"{len(self.errors)} limit fields differ from the model"


def voltage_word(vcode) -> Lns:
    case = CASES["limit_power"]
    volts = (vcode + case["volt_offset"]) * 2.0 ** case["volt_exponent"]
    return Lns.from_log2(float(np.log2(volts)))


async def start_limit(tb, counts):
    """Program the power model, wait for its powers, then return them."""
    EventDriver(tb, lambda epoch: cluster_counts(counts))
    await program(tb, limit_power_settings().registers())
    await commit(tb)
    return await settled_powers(tb)


async def enable(tb, settings: LimitSettings) -> int:
    """Commit the limit settings early in an epoch. Returns the epoch of the first run."""
    await tb.until_epoch_cycle(POWER_READ_CYCLE + 40)
    await program(tb, settings.registers())
    await tb.commit()
    return tb.epoch() + 1


async def change(tb, settings: LimitSettings, names):
    """Stage new limit settings in this epoch, active from the next one."""
    words = settings.registers()
    await program(tb, {name: words[name] for name in names})
    await tb.commit()


def staging(tb, settings: LimitSettings, names):
    """A `before_status` hook of `ExactLimit.run` that stages `settings`, or None."""
    if settings is None:
        return None

    async def stage():
        await change(tb, settings, names)

    return stage


# ============================================================================
# Power model
# ============================================================================
def leakage_run(phase, temperatures, vcodes, core_vcodes=None):
    """Leakage run with zero activity, taken at the highest core code of each cluster.

    Returns the cluster and die words with the overflow and underflow of the run.
    """
    settings = PowerSettings(
        mantissa=[0] * NUM_EVENTS, act_exponent=0, log_c=lns.ONE, leak_a=word_of(phase["leak_a"]),
        leak_b_coef=phase["b_coef"], leak_b_shift=phase["b_shift"],
        leak_c_coef=phase["c_coef"], leak_c_shift=phase["c_shift"])
    run = power_model.run(np.zeros(NUM_CORES), vcodes, temperatures, settings,
                          core_vcode=core_vcodes)
    over = any(overflow for _, overflow, _, _ in run.flags)
    under = any(underflow for _, _, underflow, _ in run.flags)
    return run.cluster, run.die, over, under


def leakage_word(phase, temperature, vcode, volts: Lns = None) -> (Lns, bool, bool):
    """Leakage power of a cluster whose cores all sit at its rail code, with the flags of
    its requests. The leakage current LEAK_A x 2^(bT) x 2^(cV) / V' is taken back to a
    power by V' of the rail, by default the raw code (no offset, exponent 0)."""
    volts = power_model.converted(vcode, 0) if volts is None else volts
    leak_a = word_of(phase["leak_a"])
    t_term, t_over, t_under = lns.scale(word_of(temperature), phase["b_coef"], phase["b_shift"])
    v_term, v_over, v_under = lns.scale(word_of(vcode), phase["c_coef"], phase["c_shift"])
    u_word, u_over, u_under = lns.mul(leak_a, t_term)
    g_word, g_over, g_under = lns.mul(u_word, v_term)
    h_word, h_over, h_under = lns.div(g_word, volts)
    p_word, p_over, p_under = lns.mul(h_word, volts)
    over = t_over or v_over or u_over or g_over or h_over or p_over
    under = t_under or v_under or u_under or g_under or h_under or p_under
    return p_word, over, under


def die_word(cluster):
    level = list(cluster)
    flags = [False, False]
    while len(level) > 1:
        sums = [lns.add(level[2 * j], level[2 * j + 1]) for j in range(len(level) // 2)]
        flags = [flags[0] or any(s[1] for s in sums), flags[1] or any(s[2] for s in sums)]
        level = [s[0] for s in sums]
    return level[0], flags


async def start_leakage_case(tb):
    """Sensor codes of the leakage case and no activity on any core."""
    case = CASES["leakage"]
    await tb.write("THERMAL_CTRL", THERMAL_SHIFT_0)
    for c in range(NUM_CLUSTERS):
        tb.sensors.set_code(c, case["temperatures"][c])
    EventDriver(tb, lambda epoch: np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64))
    return case


@test()
class PowerLeakageExactTest(ChbTest):
    """Leakage terms with zero activity: SCALE rounding, raw codes, saturation and LNS flags."""

    WATCHDOG_CYCLES = 60 * 320

    async def body(self, tb):
        case = await start_leakage_case(tb)
        temperatures = case["temperatures"]

        errors = []
        for phase in case["phases"]:
            settings = PowerSettings(
                mantissa=[0] * NUM_EVENTS, act_exponent=0, log_c=word_of(case["log_c"]),
                leak_a=word_of(phase["leak_a"]), leak_b_coef=phase["b_coef"],
                leak_b_shift=phase["b_shift"], leak_c_coef=phase["c_coef"],
                leak_c_shift=phase["c_shift"])
            await program(tb, settings.registers())
            start = await commit(tb)
            await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)
            await tb.write("IRQ_STATUS", IRQ_LNS_OVERFLOW | IRQ_LNS_UNDERFLOW)
            assert tb.epoch_cycle() < 24, "flags cleared after the run began"
            filtered = [(await tb.read(f"THERMAL_TEMP{c}")) & 0x3FF for c in range(NUM_CLUSTERS)]
            assert filtered == temperatures, f"filtered temperatures {filtered}"
            vcodes = list(tb.regulators.vcode)
            assert vcodes == [case["vcode"]] * NUM_CLUSTERS, f"applied voltage codes {vcodes}"

            # The first run on the new settings publishes at the end of its epoch
            await tb.until(tb.clock.cycle_of(start + 1, POWER_READ_CYCLE))
            die, cluster = await read_powers(tb)
            status = await tb.read("LNS_STATUS")
            irq = await tb.read("IRQ_STATUS")

            expected, expected_die, over, under = leakage_run(phase, temperatures, vcodes)
            flags = LNS_OVERFLOW * over | LNS_UNDERFLOW * under

            name = phase["name"]
            for c in range(NUM_CLUSTERS):
                if cluster[c] != expected[c]:
                    errors.append(f"{name}: CLUSTER_POWER{c} {describe(cluster[c])}, model "
                                  f"{describe(expected[c])} at temperature {temperatures[c]}")
            exact_die = (all(word == expected[0] for word in expected) or expected_die.zero
                         or expected_die.log == lns.LOG_MAX)
            tolerance = 0 if exact_die else 2
            if die.zero != expected_die.zero or abs(die.log - expected_die.log) > tolerance:
                errors.append(f"{name}: DIE_POWER {describe(die)}, model {describe(expected_die)}")
            if status != flags:
                errors.append(f"{name}: LNS_STATUS 0x{status:x}, model 0x{flags:x}")
            if bool(irq & IRQ_LNS_OVERFLOW) != over or bool(irq & IRQ_LNS_UNDERFLOW) != under:
                errors.append(f"{name}: IRQ_STATUS 0x{irq:04x} with LNS_STATUS model 0x{flags:x}")
            self.logger.info(f"{name}: clusters " + " ".join(describe(w) for w in cluster)
                             + f", die {describe(die)}, LNS_STATUS 0x{status:x}")
        for line in errors:
            self.logger.error(line)
        assert not errors, f"{len(errors)} leakage results differ from the model"


def converted(value: float, exponent: int) -> Lns:
    """Log converter result for a power of two, saturated as the converter saturates."""
    log = int(np.log2(value) + exponent) * 1024
    if log > lns.LOG_MAX:
        return Lns(False, 0, lns.LOG_MAX)
    return lns.ZERO if log < lns.LOG_MIN else Lns(False, 0, log)


def dynamic_cluster(activity: list, volts: Lns, log_c: Lns) -> Lns:
    """Cluster power of four log activities with every core at the rail, in the order of the
    run: core currents A x C x V', their sum and the product with V' of the rail."""
    factor, _, _ = lns.mul(log_c, volts)
    core = [lns.mul(word, factor)[0] for word in activity]
    first, _, _ = lns.add(core[0], core[1])
    second, _, _ = lns.add(core[2], core[3])
    dynamic, _, _ = lns.add(first, second)
    current, _, _ = lns.add(dynamic, lns.ZERO)
    return lns.mul(current, volts)[0]


def dynamic_run(activity: list, vcode: int, settings: PowerSettings) -> (list, Lns):
    """Cluster and die words from exact log activities, every core at its rail code."""
    run = power_model.run(np.zeros(NUM_CORES), [vcode] * NUM_CLUSTERS, [0] * NUM_CLUSTERS,
                          settings, log_a=activity)
    return run.cluster, run.die


@test()
class PowerVoltageRangeTest(ChbTest):
    """VOLT_OFFSET plus the code as a 9-bit sum, conversions out of range and late exponents."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["voltage"]
        counts = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        counts[:, 0] = case["count"]
        EventDriver(tb, lambda epoch: counts)
        log_c = word_of(case["log_c"])

        errors = []
        previous = None
        for phase in case["phases"]:
            settings = PowerSettings(
                mantissa=[8] + [0] * (NUM_EVENTS - 1), act_exponent=phase["act_exponent"],
                volt_exponent=phase["volt_exponent"], volt_offset=phase["volt_offset"],
                log_c=log_c, leak_a=lns.ZERO)
            await program(tb, settings.registers())
            start = await commit(tb)
            vcode = tb.regulators.vcode[0]
            assert list(tb.regulators.vcode) == [vcode] * NUM_CLUSTERS
            code = vcode + phase["volt_offset"]

            # A voltage that is no power of two converts to within one ulp and enters twice, as
            # the core voltage and the rail voltage
            bound = 0 if float(np.log2(code)).is_integer() else 2

            # Every sum of the window before the commit takes the old exponent, also those of
            # cores 29 to 31 that arrive after the boundary
            windows = [(start + 2, [phase["act_exponent"]] * NUM_CORES)]
            if previous is not None:
                windows.insert(0, (start + 1, [previous["act_exponent"]] * NUM_CORES))
            for epoch, exponents in windows:
                await tb.until(tb.clock.cycle_of(epoch, POWER_READ_CYCLE))
                die, cluster = await read_powers(tb)
                activity = [converted(8 * case["count"], exponent) for exponent in exponents]
                expected, expected_die = dynamic_run(activity, vcode, settings)
                exact_die = len(set(expected)) == 1 or expected_die.log == lns.LOG_MAX
                name = f"{phase['name']}, window {epoch - 2}"
                self.logger.info(f"{name}: code {code}, clusters "
                                 + " ".join(describe(word) for word in cluster)
                                 + f", die {describe(die)}")
                pairs = list(zip(cluster, expected, [bound] * NUM_CLUSTERS))
                pairs.append((die, expected_die, bound if exact_die else bound + 2))
                for index, (word, want, allowed) in enumerate(pairs):
                    if word.zero != want.zero or abs(word.log - want.log) > allowed:
                        label = "DIE_POWER" if index == NUM_CLUSTERS else f"CLUSTER_POWER{index}"
                        errors.append(f"{name}: {label} {describe(word)}, model {describe(want)} "
                                      f"(code plus offset {code})")
            previous = phase
        for line in errors:
            self.logger.error(line)
        assert not errors, f"{len(errors)} powers differ from the model"


@test()
class PowerSampledCodesTest(ChbTest):
    """Rail codes, core codes and temperatures that change around the cycles a run reads them."""

    WATCHDOG_CYCLES = 30 * 320

    # Inputs that change within this many cycles after their read cycle count as just missed
    SPAN = 8

    async def body(self, tb):
        case = CASES["sampled"]
        old_temperatures, new_temperatures = case["temperatures"], case["new_temperatures"]
        await tb.write("THERMAL_CTRL", THERMAL_SHIFT_0)
        for c in range(NUM_CLUSTERS):
            tb.sensors.set_code(c, old_temperatures[c])
        EventDriver(tb, lambda epoch: np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64))
        settings = PowerSettings(
            mantissa=[0] * NUM_EVENTS, log_c=lns.ONE, leak_a=word_of(case["leak_a"]),
            leak_b_coef=case["b_coef"], leak_b_shift=case["b_shift"],
            leak_c_coef=case["c_coef"], leak_c_shift=case["c_shift"])
        await program(tb, settings.registers())
        await program(tb, {f"OP_POINT{index}": ratio | (vcode << 8)
                           for index, (ratio, vcode) in enumerate(case["table"])})
        await program(tb, manual_words(case["ratio"]))
        await commit(tb)
        await tb.epochs(2)
        trace = InputTrace(tb)

        # The codes are followed on the pins, so the ports are checked for order only
        tb.dvfs.start(compare_model=False)

        # The rail raise starts in the epoch before the run. Each regulator answers it late,
        # so that the visit in cycle c or c + 8 of the run epoch takes the answer. The
        # core step follows the rail by one drain wait.
        await tb.until_epoch_cycle(100)
        run = tb.epoch() + 2
        for c in range(NUM_CLUSTERS):
            tb.regulators.set_mode(c, LATE, case["rail_delays"][c])
        await program(tb, manual_words(case["new_ratio"]))
        await tb.commit()

        # Hotter sensors between the temperature reads of the clusters
        def heat():
            for c in range(NUM_CLUSTERS):
                tb.sensors.set_code(c, new_temperatures[c])

        tb.sensors.at(tb.clock.cycle_of(run, case["temperature_cycle"]), heat)
        await tb.until(tb.clock.cycle_of(run, POWER_READ_CYCLE + 40))
        for c in range(NUM_CLUSTERS):
            tb.regulators.set_mode(c, NORMAL)

        errors = []
        for epoch in (run - 1, run, run + 1):
            await tb.until(tb.clock.cycle_of(epoch + 1, POWER_READ_CYCLE))
            die, cluster = await read_powers(tb)
            reads = tb.irq.stages.reads.run(epoch)
            expected, expected_die, _, _ = leakage_run(case, reads.temperature, reads.vcode,
                                                       reads.core_vcode)
            self.logger.info(f"run of epoch {epoch}: rails {reads.vcode}, highest cores "
                             f"{power_model.highest_codes(reads.core_vcode)}, temperatures "
                             f"{reads.temperature}")
            for c in range(NUM_CLUSTERS):
                if cluster[c] != expected[c]:
                    errors.append(f"run of epoch {epoch}: CLUSTER_POWER{c} {describe(cluster[c])}, "
                                  f"model {describe(expected[c])} from rail {reads.vcode[c]}, "
                                  f"cores {reads.core_vcode[4 * c:4 * c + 4]} and temperature "
                                  f"{reads.temperature[c]}")
            tolerance = 0 if len(set(expected)) == 1 else 2
            if die.zero != expected_die.zero or abs(die.log - expected_die.log) > tolerance:
                errors.append(f"run of epoch {epoch}: DIE_POWER {describe(die)}, model "
                              f"{describe(expected_die)}")

            # Scenario: the run epoch reads inputs on both sides of a change
            if epoch != run:
                continue
            for kind, name in enumerate(INPUT_NAMES):
                before, after = trace.around_reads(run, kind, self.SPAN)
                self.logger.info(f"{name} changes up to their read cycle {before}, within "
                                 f"{self.SPAN} cycles after it {after}")
                assert before and after, (
                    f"no {name} changed both before and just after its read cycle in epoch {run}")
            boundary = trace.at(run - 1, EPOCH_LAST)
            sampled, _, _, _ = leakage_run(case, boundary[TEMPERATURES], boundary[RAILS],
                                           boundary[CORES])
            assert sampled != expected, "codes of cycle 319 give the same words as those read"

        for line in errors:
            self.logger.error(line)
        assert not errors, f"{len(errors)} powers used codes or temperatures other than those read"


# ============================================================================
# Limit controller
# ============================================================================
def split_settings(case, phase, die: Lns) -> LimitSettings:
    limits = []
    for window, log in enumerate(phase["limit_logs"]):
        if log is None:
            limits.append(0.0)
            continue
        sign = -1.0 if window == 0 and phase.get("short_sign") else 1.0
        limits.append(sign * ratio_of(die.log + log))
    weights = tuple(ratio_of(log) for log in case["weight_logs"])
    return limit_settings(case, limit=tuple(limits), weight=weights)


@test()
class LimitSplitExactTest(ChbTest):
    """Binding window, headroom and exceeded, weighted shares and the SCALE step, run by run."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["split"]
        die, _ = await start_limit(tb, case["counts"])
        phases = case["phases"]
        settings = split_settings(case, phases[0], die)
        first = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        await tb.write("IRQ_STATUS", IRQ_EXCEEDED)

        epoch = first
        rises = []
        for index, phase in enumerate(phases):
            settings = split_settings(case, phase, die)
            for run in range(phase["runs"]):
                staged = None
                last = run == phase["runs"] - 1 and index + 1 < len(phases)
                if last:
                    staged = split_settings(case, phases[index + 1], die)

                stage = staging(tb, staged, ["LIMIT_SHORT", "LIMIT_LONG"])
                before = (await tb.read("LIMIT_STATE")) & 0x3
                result, readout = await checker.run(epoch, settings, before_status=stage)

                # The interrupt source is the rise of an exceeded bit, not its level
                irq = bool(await tb.read("IRQ_STATUS") & IRQ_EXCEEDED)
                rose = bool(readout.exceeded & ~before)
                rises.append((epoch, before, readout.exceeded, irq))
                if irq != rose:
                    checker.errors.append(f"run of epoch {epoch}: exceeded 0b{before:02b} to "
                                          f"0b{readout.exceeded:02b}, LIMIT_EXCEEDED status {irq}")
                await tb.write("IRQ_STATUS", IRQ_EXCEEDED)
                epoch += 1
        self.logger.info("exceeded before, after and interrupt by run: " + str(rises))
        checker.report(sum(phase["runs"] for phase in phases))
        assert any(item[3] for item in rises), "no exceeded rise was seen"


@test()
class LimitReturnedShareTest(ChbTest):
    """Equal weights: hot clusters at their cap with no power return their shares to the rest."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["returned"]
        hot = [c in case["hot_clusters"] for c in range(NUM_CLUSTERS)]
        await tb.write("THERMAL_CTRL", THERMAL_SHIFT_0)
        await tb.write("THERMAL_HOT", case["hot_set"] | (case["hot_clear"] << 16))
        for c in range(NUM_CLUSTERS):
            if hot[c]:
                tb.sensors.set_code(c, case["hot_code"])
        die, cluster = await start_limit(tb, case["counts"])
        assert [word.zero for word in cluster] == hot, "only the hot clusters may draw no power"
        state = await tb.read("THERMAL_STATE")
        assert state & 0xFF == sum(1 << c for c in case["hot_clusters"]), (
            f"THERMAL_STATE 0x{state:08x}")

        limit = ratio_of(die.log + case["limit_log"])
        settings = limit_settings(case, limit=(limit, limit), ratio_hot=ratio_of(case["log_f_hot"]))
        first = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        returned = 0
        for run in range(case["runs"]):
            result, readout = await checker.run(first + run, settings, hot=hot)
            share = result.budget[NUM_CLUSTERS - 1].value() / result.share[NUM_CLUSTERS - 1].value()
            returned += share > 1.5
        checker.report(case["runs"])
        ratios = await read_ratios(tb)
        assert ratios[NUM_CLUSTERS - 1] == 255, f"ratio of a cluster at log f 8.0: {ratios}"
        assert returned >= 2, "the model never returned a share, so the case checks nothing"


@test()
class LimitSingleWeightTest(ChbTest):
    """One weighted cluster takes the die budget less what the unweighted clusters draw."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["single"]
        await start_limit(tb, case["counts"])
        weights = tuple(1.0 if c == case["weighted"] else 0.0 for c in range(NUM_CLUSTERS))
        settings = limit_settings(case, limit=(case["limit"], case["limit"]), weight=weights)
        first = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        for run in range(case["runs"]):
            result, readout = await checker.run(first + run, settings)
            budgets = [word.value() for word in result.budget]
            self.logger.info(f"model budgets {budgets}")
        checker.report(case["runs"])
        weighted = case["weighted"]
        assert readout.log_f[weighted] > BOOT_LOG_F, "the weighted cluster never rose"


@test()
class LimitClampExtremesTest(ChbTest):
    """Crossed and negative clamps, saturated law, ratio 255, current cap and gain sign."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["clamps"]
        die, _ = await start_limit(tb, case["counts"])
        phases = []
        for phase in case["phases"]:
            log = phase.get("limit_log", case["limit_log"])
            limit = 0.0 if log is None else ratio_of(die.log + log)
            phases.append(limit_settings(phase, limit=(limit, limit)))
        first = await enable(tb, phases[0])
        checker = ExactLimit(tb, self.logger)

        epoch = first
        seen = {}
        names = ["LIMIT_SHORT", "LIMIT_LONG", "LIMIT_GAIN", "LOG_F_MIN", "LOG_F_MAX", "LOG_F_HOT",
                 "LOG_F_EXT", "LOG_F_SAFE", "CURRENT_MAX"]
        for index, phase in enumerate(case["phases"]):
            for run in range(phase["runs"]):
                staged = None
                if run == phase["runs"] - 1 and index + 1 < len(phases):
                    staged = phases[index + 1]

                _, readout = await checker.run(epoch, phases[index],
                                               before_status=staging(tb, staged, names))
                seen[phase["name"]] = readout
                epoch += 1
        await tb.until(tb.clock.cycle_of(epoch, RATIO_READ_CYCLE))
        checker.compare_ratios(epoch - 1, await read_ratios(tb), {})
        checker.report(sum(phase["runs"] for phase in case["phases"]))
        assert seen["saturated law"].log_f == [lns.LOG_MAX] * NUM_CLUSTERS
        assert seen["current over the cap"].current_limited == 0xFF
        capped = seen["budget over the cap"]
        assert capped.current_limited == 0 and capped.clamped == 0xFF
        assert seen["zero budget under crossed clamps"].log_f == [5120] * NUM_CLUSTERS
        assert seen["negative gain"].log_f < seen["zero budget under crossed clamps"].log_f
        # An underflowed step goes to LOG_F_MIN from above it
        floor = next(phase["log_f_min"] for phase in case["phases"]
                     if phase["name"] == "step underflow")
        assert min(seen["negative gain"].log_f) > floor
        assert seen["step underflow"].log_f == [floor] * NUM_CLUSTERS


async def fault_bits(tb):
    return (await tb.read("DVFS_STATE")) >> 8 & 0xFF


@test()
class LimitSampledFlagsTest(ChbTest):
    """Hot and fault flags are sampled in cycle 0 and cap log f by LOG_F_HOT and LOG_F_SAFE."""

    WATCHDOG_CYCLES = 60 * 320

    async def body(self, tb):
        case = CASES["flags"]
        await tb.write("THERMAL_CTRL", THERMAL_SHIFT_0)
        await tb.write("THERMAL_HOT", case["hot_set"] | (case["hot_clear"] << 16))
        await program(tb, {"DVFS_CAP_RATIO": case["dvfs_caps"],
                           "DVFS_TIMEOUT": case["dvfs_timeout"], "DVFS_DRAIN": case["dvfs_drain"]})
        die, _ = await start_limit(tb, case["counts"])
        limit = ratio_of(die.log + case["limit_log"])
        settings = limit_settings(case, limit=(limit, limit), ratio_hot=ratio_of(case["log_f_hot"]),
                                  ratio_safe=ratio_of(case["log_f_safe"]))
        epoch = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        cool = [False] * NUM_CLUSTERS
        hot = [True] * NUM_CLUSTERS

        # Sensors hot in mid-run
        for _ in range(case["runs_cool"] - 1):
            await checker.run(epoch, settings, hot=cool)
            epoch += 1

        async def heat():
            await tb.until(tb.clock.cycle_of(epoch, case["flag_cycle"]))
            tb.sensors.set_all(case["hot_code"])

        _, cooled = await checker.run(epoch, settings, before_status=heat, hot=cool)
        epoch += 1
        state = await tb.read("THERMAL_STATE")
        assert state & 0xFF == 0xFF, f"THERMAL_STATE 0x{state:08x}, not every sensor hot"

        # Faults only rise here, so equal reads on either side of cycle 0 give its sample.
        # The status read ends after the boundary, so the earlier read is taken before it.
        faults = {}

        async def faults_before_boundary():
            faults["before"] = await fault_bits(tb)

        # PLLs stop locking in mid-run
        async def stop_plls():
            await tb.until(tb.clock.cycle_of(epoch, case["flag_cycle"]))
            for c in range(NUM_CLUSTERS):
                tb.plls.set_mode(c, NEVER)
            await faults_before_boundary()

        _, capped = await checker.run(epoch, settings, before_status=stop_plls, hot=hot)
        epoch += 1
        checker.check_ratios = False

        # Runs whose cycle 0 may have seen part of the faults are not predicted
        faulted_runs = 0
        readout = capped
        for _ in range(case["fault_epochs"]):
            await tb.until(tb.clock.cycle_of(epoch, 1))
            after = await fault_bits(tb)
            if faults["before"] != after:
                await tb.until(tb.clock.cycle_of(epoch, STATUS_READ_CYCLE - 8))
                await faults_before_boundary()
                await tb.until(tb.clock.cycle_of(epoch, STATUS_READ_CYCLE))
                checker.resync(await read_limit(tb))
            else:
                fault = [bool(after >> c & 1) for c in range(NUM_CLUSTERS)]
                _, readout = await checker.run(epoch, settings, before_status=faults_before_boundary,
                                               hot=hot, fault=fault)
                faulted_runs += all(fault)
            epoch += 1
            if faulted_runs >= case["faulted_runs"]:
                break
        checker.report(case["runs_cool"] + 1)
        self.logger.info(f"log f before the hot cap {cooled.log_f}, under it {capped.log_f}, "
                         f"with every cluster faulted {readout.log_f}")
        assert cooled.log_f[0] > case["log_f_hot"], "the run that saw hot rise was already capped"
        assert capped.log_f == [case["log_f_hot"]] * NUM_CLUSTERS
        assert faulted_runs >= case["faulted_runs"], (
            f"only {faulted_runs} runs with every cluster faulted")
        assert readout.log_f == [case["log_f_safe"]] * NUM_CLUSTERS


@test()
class LimitEnableReloadTest(ChbTest):
    """ENABLE low holds every limit output, and the next run loads the averages from P_die."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["reload"]
        counts = list(case["counts"])
        die, _ = await start_limit(tb, counts)
        limit = ratio_of(die.log + case["limit_log"])
        settings = limit_settings(case, limit=(limit, limit), alpha=(case["alpha"],) * 2)
        disabled = replace(settings, enable=False)
        epoch = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger, average_band=case["average_band"])
        for _ in range(case["runs_before"] - 1):
            await checker.run(epoch, settings)
            epoch += 1

        # Controller off, die power halved
        async def stop():
            await change(tb, disabled, ["LIMIT_CTRL"])
            counts[:] = case["new_counts"]

        _, held = await checker.run(epoch, settings, before_status=stop)
        epoch += 1
        checker.state.loaded = False
        hold_errors = []
        for index in range(case["hold_epochs"]):
            await tb.until(tb.clock.cycle_of(epoch, RATIO_READ_CYCLE))
            checker.compare_ratios(epoch - 1, await read_ratios(tb), {})
            if index == case["hold_epochs"] - 1:
                await change(tb, settings, ["LIMIT_CTRL"])
            await tb.until(tb.clock.cycle_of(epoch, STATUS_READ_CYCLE))
            readout = await read_limit(tb)
            if replace(readout, epoch=held.epoch) != held:
                hold_errors.append(f"epoch {epoch} with ENABLE low: {readout}, held {held}")
            epoch += 1

        # Runs after ENABLE rises
        runs = []
        for _ in range(case["runs_after"]):
            result, readout = await checker.run(epoch, settings)
            runs.append(readout)
            epoch += 1
        for line in hold_errors:
            self.logger.error(line)
        checker.report(case["runs_before"] + case["runs_after"])
        assert not hold_errors, f"{len(hold_errors)} epochs moved the limit state with ENABLE low"
        reloaded = runs[0].average
        self.logger.info(f"averages before the stop {held.average}, after it {reloaded}")
        assert reloaded[0] != held.average[0], "the die power did not change while disabled"


@dataclass
class WordAlphaSettings(LimitSettings):
    """Limit settings with KEEP and ALPHA given as their own logs."""
    keep_log: int  = 0
    alpha_log: int = 0

    def log_keep(self, window: int) -> Lns:
        return word_of(self.keep_log)

    def log_alpha(self, window: int) -> Lns:
        return word_of(self.alpha_log)


@test()
class LimitDieExtremesTest(ChbTest):
    """A die with no power, then a saturated die whose average rounds at LNS_LOG_MAX."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["extremes"]
        counts = list(case["idle_counts"])
        EventDriver(tb, lambda epoch: cluster_counts(counts))
        power = replace(limit_power_settings(), log_c=word_of(case["log_c"]))
        await program(tb, power.registers())
        await commit(tb)
        die, _ = await settled_powers(tb)
        assert die.zero, f"idle die publishes {describe(die)}"

        base = limit_settings(case, limit=(case["limit"], case["limit"]))
        settings = WordAlphaSettings(**base.__dict__, keep_log=case["keep_log"],
                                     alpha_log=case["alpha_log"])
        epoch = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)
        quiet = await tb.read("LNS_STATUS")

        async def load():
            counts[:] = case["counts"]

        # Idle die
        idle = None
        flags = []
        for run in range(case["idle_runs"]):
            staged = load if run == case["idle_runs"] - 1 else None
            _, idle = await checker.run(epoch, settings, before_status=staged)
            flags.append(await tb.read("LNS_STATUS"))
            epoch += 1
        saturated = []
        for _ in range(case["saturated_runs"]):
            _, readout = await checker.run(epoch, settings)
            saturated.append(readout)
            epoch += 1
        checker.report(case["idle_runs"] + case["saturated_runs"])
        top = Lns(False, 0, lns.LOG_MAX, (1 << lns.EXT_BITS) - 1)
        self.logger.info(f"idle log f {idle.log_f}, averages of the saturated runs "
                         + " ".join(f"0x{r.average[0].pack_ext():06x}" for r in saturated))
        assert idle.log_f == [case["log_f_min"]] * NUM_CLUSTERS
        assert quiet == 0 and flags == [LNS_OVERFLOW] * case["idle_runs"], (
            f"LNS_STATUS 0x{quiet:x} before the idle runs and {flags} after them, "
            f"expected 0 and overflow alone")
        assert saturated[-1].average[0] == top, "the average never saturated with its extension"


@test()
class LimitOverLimitPoolTest(ChbTest):
    """Over the limit, clusters at the upper clamp stay unclamped and take the negative pool."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["over"]
        await start_limit(tb, case["counts"])
        phases = [limit_settings({**case, **phase}, limit=(case["limit"], case["limit"]))
                  for phase in case["phases"]]
        epoch = await enable(tb, phases[0])
        checker = ExactLimit(tb, self.logger)
        seen = {}
        for index, phase in enumerate(case["phases"]):
            for run in range(phase["runs"]):
                staged = None
                if run == phase["runs"] - 1 and index + 1 < len(phases):
                    staged = phases[index + 1]

                result, readout = await checker.run(
                    epoch, phases[index],
                    before_status=staging(tb, staged, ["LOG_F_MIN", "LOG_F_MAX"]))
                seen.setdefault(phase["name"], []).append((result, readout))
                epoch += 1
        checker.report(sum(phase["runs"] for phase in case["phases"]))

        # Scenario preconditions
        result, readout = seen["over the limit at the upper clamp"][0]
        assert result.binding.log < 0 and readout.clamped == 0, "the case is not over the limit"
        result, readout = seen["negative pool taken at the upper clamp"][0]
        light = range(NUM_CLUSTERS // 2, NUM_CLUSTERS)
        assert not any(positive(result.budget[c]) for c in light), (
            "the light clusters kept a positive budget")
        assert [readout.log_f[c] for c in light] == [case["phases"][1]["log_f_min"]] * len(light)


@test()
class LimitVoltageLogTest(ChbTest):
    """The current cap pairs each cluster power with the voltage log of the same power run."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["voltage_log"]
        await program(tb, {f"OP_POINT{index}": ratio | (vcode << 8)
                           for index, (ratio, vcode) in enumerate(case["table"])})
        await program(tb, manual_words(case["high_ratio"]))
        die, cluster = await start_limit(tb, case["counts"])
        assert tb.regulators.vcode == [case["high_vcode"]] * NUM_CLUSTERS, (
            f"rails at {tb.regulators.vcode}")
        settings = limit_settings(case, limit=(case["limit"], case["limit"]))
        epoch = await enable(tb, settings)
        checker = ExactLimit(tb, self.logger)
        checker.check_ratios = False
        manual = {"manual": True}

        async def lower():
            await program(tb, manual_words(case["low_ratio"]))
            await tb.commit()

        limited = []
        for run in range(case["runs"]):
            staged = lower if run == case["lower_after"] else None
            _, readout = await checker.run(epoch, settings, before_status=staged, **manual)
            limited.append((epoch, checker.vcodes.get(epoch - 1), readout.current_limited))
            epoch += 1
        self.logger.info("run, rails of its powers and current_limited: " + str(limited))
        checker.report(case["runs"])

        # Run across the rail lowering
        high, low = [case["high_vcode"]] * NUM_CLUSTERS, [case["low_vcode"]] * NUM_CLUSTERS
        crossing = [epoch for epoch, _, _ in limited
                    if checker.vcodes.get(epoch - 1) == high and checker.vcodes.get(epoch) == low]
        assert crossing, "no run read the powers of the high rails after they lowered"


# ============================================================================
# Interrupt cycle of the LNS flags
# ============================================================================
@test()
class LnsFlagCycleTest(ChbTest):
    """irq rises two cycles after the LNS response that overflows, in the limit and power runs."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = await start_leakage_case(tb)
        temperatures = case["temperatures"]
        await tb.write("IRQ_ENABLE", IRQ_LNS_FLAGS)
        errors = []

        async def first_rise(epoch):
            """Clear the flags at the start of `epoch` and return its first irq rise."""
            await tb.until(tb.clock.cycle_of(epoch, 1))
            await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)
            await tb.write("IRQ_STATUS", IRQ_LNS_FLAGS)
            cleared = tb.cycle
            await tb.until(tb.clock.cycle_of(epoch + 1, 0))
            return next((cycle for cycle, level in tb.ports.irq_log if level and cycle > cleared),
                        None)

        # Limit run on a die with no power: items 15 and 16 divide by a zero average
        limit = LimitSettings(limit=(64.0, 64.0), alpha=(1.0, 1.0))
        await program(tb, limit.registers())
        run = max(await commit(tb), 2) + 1
        rise = await first_rise(run)
        expected = tb.clock.cycle_of(run, item_cycles(True)[15] + LNS_LATENCY + IRQ_DELAY)
        self.logger.info(f"limit run: irq rose in cycle {rise}, expected {expected}")
        if rise != expected:
            errors.append(f"limit run of epoch {run}: irq rose in cycle {rise}, expected {expected} "
                          f"(epoch cycle {tb.clock.epoch_cycle(expected)})")

        # Power run with a leakage product over LNS_LOG_MAX
        phase = next(item for item in case["phases"] if item["name"] == "overflow")
        settings = PowerSettings(
            mantissa=[0] * NUM_EVENTS, act_exponent=0, log_c=word_of(case["log_c"]),
            leak_a=word_of(phase["leak_a"]), leak_b_coef=phase["b_coef"],
            leak_b_shift=phase["b_shift"], leak_c_coef=phase["c_coef"],
            leak_c_shift=phase["c_shift"])
        await program(tb, {**settings.registers(), "LIMIT_CTRL": 0})
        run = await commit(tb)
        model = power_model.run(np.zeros(NUM_CORES), list(tb.regulators.vcode), temperatures,
                                settings)
        first = min(offset for offset, overflow, _, _ in model.flags if overflow)
        rise = await first_rise(run)
        expected = tb.clock.cycle_of(run, power_model.RUN_START + first + LNS_LATENCY + IRQ_DELAY)
        self.logger.info(f"power run: irq rose in cycle {rise}, expected {expected}")
        if rise != expected:
            errors.append(f"power run of epoch {run}: irq rose in cycle {rise}, expected {expected} "
                          f"(epoch cycle {tb.clock.epoch_cycle(expected)})")

        for line in errors:
            self.logger.error(line)
        tb.irq.check()
        assert not errors, f"{len(errors)} interrupt cycles differ from the specification"
