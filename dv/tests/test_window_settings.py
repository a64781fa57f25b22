# ============================================================================
# test_window_settings.py : activity exponent commits and clamped splits
# ============================================================================

from dataclasses import replace

import numpy as np

from model import lns
from model import power as power_model
from model.lns import Lns
from model.plant import ACTIVE_CYCLES, BLOCK_CYCLES, INC_MAX
from model.power import (ACTIVITY_MAX, CORES_PER_CLUSTER, LATE_CORE, NUM_CLUSTERS, NUM_CORES,
                         NUM_EVENTS, PowerSettings)
from model.regs import IRQ_LNS_OVERFLOW
from power_bench import (OP_POINTS, EventDriver, History, LimitChecker, commit, loop_settings,
                         manual_words, program, read_power)
from tb import ChbTest, test

SEED_RECALIBRATION = 0x5EED_7301
SEED_EXPONENT_STEP = 0x5EED_7302
SEED_TWO_COMMITS   = 0x5EED_7303

COUNT_MAX      = INC_MAX * ACTIVE_CYCLES
READ_CYCLE     = 4
COMMIT_CYCLE   = 150
EPOCHS_BEFORE  = 3
EPOCHS_AFTER   = 5
RESET_SETTINGS = PowerSettings(log_c=lns.ZERO, leak_a=lns.ZERO)
LATE_CLUSTER   = LATE_CORE // CORES_PER_CLUSTER

# One voltage code at every point and V' of exactly 1 V, so a cluster draws
# the same power at every ratio
FLAT_VCODE      = 64
FLAT_TABLE      = {f"OP_POINT{i}": ratio | (FLAT_VCODE << 8) for i, (ratio, _) in enumerate(OP_POINTS)}
LIGHT_COUNT     = 1280
LIGHT_SETTINGS  = PowerSettings(
    mantissa=[8] + [0] * (NUM_EVENTS - 1), shift=[0] * NUM_EVENTS, act_exponent=-13,
    volt_exponent=-7, volt_offset=FLAT_VCODE, log_c=lns.ONE, leak_a=lns.ZERO)
LIGHT_CLUSTER_W = 5.0
LIGHT_LIMIT_W   = 100.0
LOG_F_TOP       = 256
MANUAL_RATIO    = 16
IDLE_CLUSTER    = 3
LIMIT_EPOCHS    = 16
CLAMPED_RUNS    = 6


# ============================================================================
# Stimulus
# ============================================================================
def base_settings(rng, leak=True) -> PowerSettings:
    return PowerSettings(
        mantissa=[int(m) for m in rng.integers(1, 16, NUM_EVENTS)],
        shift=[int(s) for s in rng.integers(0, 7, NUM_EVENTS)],
        act_exponent=-10,
        volt_exponent=-8,
        volt_offset=100,
        leak_b_coef=int(rng.integers(10, 61)),
        leak_b_shift=6,
        leak_c_coef=int(rng.integers(0, 61)),
        leak_c_shift=4,
        log_c=Lns.from_log2(float(rng.uniform(-8.0, -7.0))),
        leak_a=Lns.from_log2(float(rng.uniform(-6.0, -3.0))) if leak else lns.ZERO,
    )


def steady_counts(rng) -> np.ndarray:
    """One row of counts for every core, at most half of full scale so no doubled sum saturates."""
    mix = rng.uniform(0.2, 0.5, NUM_EVENTS)
    row = np.rint(mix * COUNT_MAX / BLOCK_CYCLES) * BLOCK_CYCLES
    return np.tile(row.astype(np.int64), (NUM_CORES, 1))


def scale_log(settings: PowerSettings) -> int:
    """Exponent plus the common shift, the power of two a steady window is scaled by."""
    return settings.act_exponent + settings.shift[0]


def changed_registers(before: PowerSettings, after: PowerSettings) -> dict:
    old = before.registers()
    return {name: value for name, value in after.registers().items() if old[name] != value}


async def settled_temperatures(tb, codes, epochs=4):
    for _ in range(epochs):
        filtered = [(await tb.read(f"THERMAL_TEMP{c}")) & 0x3FF for c in range(NUM_CLUSTERS)]
        if filtered == list(codes):
            return filtered
        await tb.until_epoch_cycle(READ_CYCLE)
    raise AssertionError(f"filtered temperatures {filtered} did not settle to {list(codes)}")


# ============================================================================
# Exponent commits
# ============================================================================
def shifted(word: int, steps: int) -> int:
    """The LNS word multiplied by 2^steps."""
    value = Lns.unpack(word)
    if value.zero:
        return word
    return Lns(False, value.sign, value.log + steps * 1024).pack()


async def run_commits(test, tb, rng, before: PowerSettings, changes: list):
    """Commit each of `changes` in cycle 150 of consecutive epochs and check every window.

    Every mantissa stays and every shift moves by the same amount, so a steady
    window publishes the words of the first window scaled by a power of two.
    """
    for after in changes:
        assert after.mantissa == before.mantissa
        assert len({s - b for s, b in zip(after.shift, before.shift)}) == 1
    counts = steady_counts(rng)
    for settings in [before] + changes:
        assert power_model.activity(counts, settings).max() < ACTIVITY_MAX, "a sum saturates"
        assert power_model.activity(counts, settings).min() > 0, "a sum is zero"
    EventDriver(tb, lambda epoch: counts)

    temperatures = [int(t) for t in rng.integers(300, 600, NUM_CLUSTERS)]
    for c in range(NUM_CLUSTERS):
        tb.sensors.set_code(c, temperatures[c])
    history = History(RESET_SETTINGS)
    await program(tb, before.registers())
    history.set(await commit(tb), before)
    temperatures = await settled_temperatures(tb, temperatures)
    vcode = list(tb.regulators.vcode)

    # Windows weighted with the first settings only
    first = tb.epoch() + 3
    while tb.epoch() < first:
        await tb.until_epoch_cycle(READ_CYCLE)
    change_epoch = first + EPOCHS_BEFORE
    last = change_epoch + len(changes) + EPOCHS_AFTER

    readouts = {}
    errors = []
    active = before
    while tb.epoch() <= last:
        epoch = tb.epoch()
        await tb.until(tb.clock.cycle_of(epoch, READ_CYCLE))
        readouts[epoch] = await read_power(tb)
        if list(tb.regulators.vcode) != vcode:
            errors.append(f"epoch {epoch}: voltage codes moved to {list(tb.regulators.vcode)}")
        index = epoch - change_epoch
        if 0 <= index < len(changes):
            await tb.until(tb.clock.cycle_of(epoch, COMMIT_CYCLE))
            await program(tb, changed_registers(active, changes[index]))
            await tb.commit()
            active = changes[index]
            history.set(epoch + 1, active)
            assert tb.epoch() == epoch, "commit written after the boundary"
        await tb.until(tb.clock.cycle_of(epoch + 1, 0))

    reference = readouts[first]
    reference_scale = scale_log(history.at(first - 2))
    for epoch, readout in sorted(readouts.items()):
        window = epoch - 2
        window_settings = history.at(window)
        model = power_model.power(power_model.activity(counts, window_settings), vcode,
                                  temperatures, history.at(window + 1), window_settings)
        steps = scale_log(window_settings) - reference_scale
        words = readout.cluster + [readout.die]
        values = list(model.cluster) + [model.die]
        bounds = list(model.cluster_bound) + [model.die_bound]
        expected_words = [shifted(word, steps) for word in reference.cluster + [reference.die]]
        for index, (word, value, bound, expected) in enumerate(zip(words, values, bounds,
                                                                     expected_words)):
            name = "DIE_POWER" if index == NUM_CLUSTERS else f"CLUSTER_POWER{index}"
            error = power_model.ulp_error(word, value)
            if error > bound:
                errors.append(f"window {window} {name}: read 0x{word:05x} "
                              f"({Lns.unpack(word).value():.6g} W), model {value:.6g} W, "
                              f"{error:.2f} ulp > {bound}")
            if word != expected:
                errors.append(f"window {window} {name}: read 0x{word:05x}, expected 0x{expected:05x} "
                              f"(the word of window {first - 2} times 2^{steps})")
        test.logger.info(f"window {window} (exponent {window_settings.act_exponent}): cluster "
                         f"{LATE_CLUSTER} 0x{readout.cluster[LATE_CLUSTER]:05x}, die "
                         f"0x{readout.die:05x} ({Lns.unpack(readout.die).value():.4f} W, "
                         f"model {model.die:.4f})")
    overruns = await tb.read("POWER_OVERRUN_COUNT")
    assert overruns == 0, f"{overruns} power stage overruns"
    for line in errors[:24]:
        test.logger.error(line)
    assert not errors, f"{len(errors)} published words differ from the window exponent rule"


@test()
class WindowRecalibrationTest(ChbTest):
    """Every shift raised by 1 and ACT_EXPONENT lowered by 1 leave every published word unchanged."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_RECALIBRATION)
        before = base_settings(rng)
        after = replace(before, shift=[s + 1 for s in before.shift],
                        act_exponent=before.act_exponent - 1)
        await run_commits(self, tb, rng, before, [after])


@test()
class WindowExponentStepTest(ChbTest):
    """ACT_EXPONENT raised by 1 doubles every power on the boundary that ends epoch n + 2 only."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_EXPONENT_STEP)
        before = base_settings(rng, leak=False)
        after = replace(before, act_exponent=before.act_exponent + 1)
        await run_commits(self, tb, rng, before, [after])


@test()
class WindowExponentTwoCommitsTest(ChbTest):
    """ACT_EXPONENT committed on two consecutive boundaries converts each window with its own."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_TWO_COMMITS)
        before = base_settings(rng, leak=False)
        raised = replace(before, act_exponent=before.act_exponent + 1)
        lowered = replace(before, act_exponent=before.act_exponent - 2)
        await run_commits(self, tb, rng, before, [raised, lowered])


# ============================================================================
# Every cluster clamped
# ============================================================================
class IrqWatch:
    """Cycles in which irq is high."""

    def __init__(self, tb):
        self.tb = tb
        self.high = []
        tb.clock.listeners.append(self._sample)

    def _sample(self, cycle):
        if not self.tb.clock.in_reset and int(self.tb.dut.irq.value):
            self.high.append(cycle)


async def light_load(tb, idle_cluster=None):
    """Every core at the same steady activity, 5 W per cluster at any ratio."""
    counts = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
    counts[:, 0] = LIGHT_COUNT
    expected = np.full(NUM_CLUSTERS, LIGHT_CLUSTER_W)
    if idle_cluster is not None:
        first_core = idle_cluster * CORES_PER_CLUSTER
        counts[first_core:first_core + CORES_PER_CLUSTER, :] = 0
        expected[idle_cluster] = 0.0
    EventDriver(tb, lambda epoch: counts)
    await program(tb, LIGHT_SETTINGS.registers())
    await program(tb, FLAT_TABLE)
    await commit(tb)
    await tb.epochs(3)
    model = power_model.power(power_model.activity(counts, LIGHT_SETTINGS), [FLAT_VCODE] * NUM_CLUSTERS,
                              [0] * NUM_CLUSTERS, LIGHT_SETTINGS)
    assert np.allclose(model.cluster, expected), f"model cluster powers {model.cluster}"

    # The power stage alone must leave the status clear
    status = await tb.read("LNS_STATUS")
    assert status == 0, f"LNS_STATUS 0x{status:x} before the limit stage was enabled"
    await tb.write("IRQ_ENABLE", 1 << IRQ_LNS_OVERFLOW)


async def check_clamped_runs(test, tb, checker, irq, last_epoch, manual):
    """Every run with all clusters clamped keeps LNS_STATUS at the model flags and irq low."""
    errors = []
    expected_status = 0
    all_clamped = 0
    while tb.epoch() < last_epoch:
        readout, checked = await checker.epoch()
        status = await tb.read("LNS_STATUS")
        irq_status = await tb.read("IRQ_STATUS") >> IRQ_LNS_OVERFLOW & 1

        # The first run loads the averages and is not predicted
        model = checked.model if checked is not None else None
        if model is not None:
            expected_status |= int(model.overflow) | int(model.underflow) << 1
            budget_die = lns.mul(checked.die, model.binding)[0]
        if model is not None and all(model.clamped):
            all_clamped += 1
            assert model.per_weight.zero and model.boosted == budget_die, (
                f"run of epoch {readout.epoch}: model r {model.per_weight}, B' {model.boosted}, "
                f"B {budget_die}")
            if readout.clamped != 0xFF:
                errors.append(f"run of epoch {readout.epoch}: clamped 0x{readout.clamped:02x}, "
                              f"model has every cluster clamped")
            if not manual and readout.log_f != [checker.settings.at(readout.epoch).high()] * NUM_CLUSTERS:
                errors.append(f"run of epoch {readout.epoch}: log f {readout.log_f} below LOG_F_MAX")
        if status != expected_status:
            errors.append(f"run of epoch {readout.epoch}: LNS_STATUS 0x{status:x}, model "
                          f"0x{expected_status:x}, clamped 0x{readout.clamped:02x}")
        if irq_status:
            errors.append(f"run of epoch {readout.epoch}: IRQ_STATUS.LNS_OVERFLOW set")
    test.logger.info(f"{all_clamped} runs with every cluster clamped, irq high in "
                     f"{len(irq.high)} cycles")
    if irq.high:
        errors.append(f"irq high from cycle {irq.high[0]}, {len(irq.high)} cycles in all")
    if all_clamped < CLAMPED_RUNS:
        errors.append(f"only {all_clamped} runs had every cluster clamped")
    for line in errors[:24]:
        test.logger.error(line)
    assert expected_status == 0, f"the model raised LNS flags 0x{expected_status:x}"
    assert not errors, f"{len(errors)} errors with every cluster clamped"
    await checker.report()


def light_limit_settings():
    return loop_settings(limit=(LIGHT_LIMIT_W, LIGHT_LIMIT_W), alpha=(1.0 / 4, 1.0 / 16),
                         weight=(1.0 / NUM_CLUSTERS,) * NUM_CLUSTERS, gain_coef=64, gain_shift=7,
                         ratio_max=LOG_F_TOP, ratio_hot=LOG_F_TOP, ratio_ext=LOG_F_TOP)


@test()
class ClampedLightLoadTest(ChbTest):
    """A light load with every cluster at LOG_F_MAX keeps LNS_STATUS clear and irq low."""

    WATCHDOG_CYCLES = (LIMIT_EPOCHS + 16) * 320

    async def body(self, tb):
        await light_load(tb)
        irq = IrqWatch(tb)
        settings = light_limit_settings()
        await program(tb, settings.registers())
        start = await commit(tb)
        checker = LimitChecker(tb, settings, self.logger)
        await check_clamped_runs(self, tb, checker, irq, start + LIMIT_EPOCHS, manual=False)


async def clamped_manual(test, tb, idle_cluster=None):
    await light_load(tb, idle_cluster)
    irq = IrqWatch(tb)
    settings = light_limit_settings()
    await program(tb, settings.registers())
    await program(tb, manual_words(MANUAL_RATIO))
    start = await commit(tb)
    checker = LimitChecker(tb, settings, test.logger)
    for epoch in range(start, start + LIMIT_EPOCHS + 2):
        checker.flag(epoch, manual=True)
    await check_clamped_runs(test, tb, checker, irq, start + LIMIT_EPOCHS, manual=True)


@test()
class ClampedManualTest(ChbTest):
    """Manual mode with the controller enabled keeps LNS_STATUS clear and irq low."""

    WATCHDOG_CYCLES = (LIMIT_EPOCHS + 16) * 320

    async def body(self, tb):
        await clamped_manual(self, tb)


@test()
class ClampedManualIdleClusterTest(ChbTest):
    """Manual mode with an idle cluster of zero power keeps LNS_STATUS clear and irq low."""

    WATCHDOG_CYCLES = (LIMIT_EPOCHS + 16) * 320

    async def body(self, tb):
        await clamped_manual(self, tb, idle_cluster=IDLE_CLUSTER)
