# ============================================================================
# test_closed_loop.py : power capping against the plant
# ============================================================================

from dataclasses import replace
from fractions import Fraction

import cocotb
import numpy as np

from model import lns
from model.limit import LimitSettings, log_code
from model.lns import Lns
from model.plant import Plant, PlantConfig
from model.power import NUM_CLUSTERS, NUM_CORES
from power_bench import (RATIO_MAX, RATIO_MIN, SETTLE_BAND, SHORT_OVER_BAND,
                         TARGET_SETTLE_EPOCHS, TARGET_SHORT_OVER_EPOCHS, LimitChecker,
                         PlantDriver, cluster_activity, commit, longest_over, loop_settings,
                         op_table_words, plant_settings, program, settle_epochs, start_plant)
from tb import ChbTest, test

SEED_CLOSED_LOOP = 0x5EED_7301
SEED_POOL        = 0x5EED_7302
SEED_NEGATIVE    = 0x5EED_7303

IRQ_LIMIT_EXCEEDED = 7

# ============================================================================
# Firmware choices
# ============================================================================
# The short limit sits only 5% above the long one and its window reacts
# within two epochs, so it caps the overshoot of the slow long-window loop.
# The gain of 19/128 keeps the loop damped with its three-epoch delay from
# activity to applied frequency.
LIMIT_LONG_W   = 80.0
LIMIT_SHORT_W  = 84.0
ALPHA_SHORT    = 1.0 / 2
ALPHA_LONG     = 1.0 / 32
GAIN_COEF      = 19
GAIN_SHIFT     = 7

ACTIVITY_LOW   = 0.40
ACTIVITY_HIGH  = 1.00
ACTIVITY_NOISE = 0.02
EPOCHS_BEFORE  = 100
EPOCHS_AFTER   = 240

# Cluster 0 at full activity draws 15 W at ratio 34, the shared floor, against
# a 5 W share of 100 W. At 70% activity the other clusters settle between the
# floor and the maximum. At 62% they reach the maximum ratio under their share.
POOL_FLOOR_RATIO     = 34
POOL_OPEN_ACTIVITY   = 0.70
POOL_CAPPED_ACTIVITY = 0.62
POOL_EPOCHS          = 220


def step_settings() -> LimitSettings:
    return LimitSettings(
        limit=(LIMIT_SHORT_W, LIMIT_LONG_W), alpha=(ALPHA_SHORT, ALPHA_LONG),
        current_max=1000.0, weight=(1.0 / NUM_CLUSTERS,) * NUM_CLUSTERS,
        gain_coef=GAIN_COEF, gain_shift=GAIN_SHIFT, ratio_min=RATIO_MIN, ratio_max=RATIO_MAX,
        ratio_hot=RATIO_MAX, ratio_ext=RATIO_MAX, ratio_safe=RATIO_MIN)


def fraction(text) -> float:
    return float(Fraction(text))


def plusarg(name, default, parse, valid):
    """Value of +name=value, or the default when it is not given."""
    text = cocotb.plusargs.get(name)
    if text is None:
        return default
    value = parse(str(text))
    if not valid(value):
        raise ValueError(f"+{name}={text} is out of range")
    return value


def chosen_settings() -> LimitSettings:
    """Step settings with the +loop_* plusargs in place of the firmware choices above."""
    short = plusarg("loop_limit_short", LIMIT_SHORT_W, fraction, lambda x: x > 0)
    long = plusarg("loop_limit_long", LIMIT_LONG_W, fraction, lambda x: x > 0)
    alpha_short = plusarg("loop_alpha_short", ALPHA_SHORT, fraction, lambda x: 0 < x <= 1)
    alpha_long = plusarg("loop_alpha_long", ALPHA_LONG, fraction, lambda x: 0 < x <= 1)
    coef = plusarg("loop_gain_coef", GAIN_COEF, int, lambda x: -128 <= x <= 127)
    shift = plusarg("loop_gain_shift", GAIN_SHIFT, int, lambda x: 0 <= x <= 15)
    return replace(step_settings(), limit=(short, long), alpha=(alpha_short, alpha_long),
                   gain_coef=coef, gain_shift=shift)


def settings_text(settings: LimitSettings) -> str:
    alpha = [Fraction(x).limit_denominator(1 << 12) for x in settings.alpha]
    return (f"LIMIT_SHORT {settings.limit[0]:g} W, LIMIT_LONG {settings.limit[1]:g} W, "
            f"ALPHA_SHORT {alpha[0]}, ALPHA_LONG {alpha[1]}, "
            f"gain {settings.gain_coef}/{1 << settings.gain_shift}")


def core_spread(seed) -> np.ndarray:
    """Per-core activity scale, so clusters cross ratio steps at different times."""
    spread = np.linspace(0.85, 1.15, NUM_CORES)
    np.random.default_rng(seed).shuffle(spread)
    return spread


async def read_averages(tb):
    short = Lns.unpack_ext(await tb.read("AVERAGE_SHORT")).value()
    long = Lns.unpack_ext(await tb.read("AVERAGE_LONG")).value()
    return short, long


@test()
class ClosedLoopStepTest(ChbTest):
    """Activity steps from 40% to 100% with the limit controller in charge."""

    WATCHDOG_CYCLES = (EPOCHS_BEFORE + EPOCHS_AFTER + 20) * 320

    async def body(self, tb):
        settings = chosen_settings()
        limit_short, limit_long = settings.limit
        spread = core_spread(SEED_CLOSED_LOOP)
        plant = Plant(PlantConfig(activity_noise=ACTIVITY_NOISE), seed=SEED_CLOSED_LOOP)
        plant.activity[:] = np.minimum(ACTIVITY_LOW * spread, 1.0)
        driver = PlantDriver(tb, plant)
        tb.dvfs.start(compare_model=False)
        await program(tb, plant_settings(plant.config).registers())
        await program(tb, op_table_words())
        await program(tb, settings.registers())
        await commit(tb)

        shorts, longs = [], []
        step_epoch = tb.epoch() + EPOCHS_BEFORE
        while tb.epoch() < step_epoch + EPOCHS_AFTER:
            await tb.until_epoch_cycle(4)
            short, long = await read_averages(tb)
            if tb.epoch() == step_epoch:
                exceeded_before = await tb.read("IRQ_STATUS") >> IRQ_LIMIT_EXCEEDED & 1
                plant.activity[:] = np.minimum(ACTIVITY_HIGH * spread, 1.0)
            if tb.epoch() >= step_epoch:
                shorts.append(short)
                longs.append(long)
            if tb.epoch() % 20 == 0:
                plant_die = driver.results[tb.epoch()]["die"]
                self.logger.info(f"epoch {tb.epoch()}: plant {plant_die:.1f} W, "
                                 f"short {short:.2f} W, long {long:.2f} W, "
                                 f"ratios {list(tb.plls.ratio)}")

        exceeded_after = await tb.read("IRQ_STATUS") >> IRQ_LIMIT_EXCEEDED & 1

        # Both figures are logged ahead of every check, so a miss still reports them
        settle = settle_epochs(longs, limit_long, SETTLE_BAND)
        over = longest_over(shorts, limit_short, SHORT_OVER_BAND)
        settled = (f"within 2% of its limit from {settle} epochs after the step"
                   if settle is not None else
                   f"not within 2% of its limit in the last epoch of {EPOCHS_AFTER}")
        self.logger.info(f"closed loop with {settings_text(settings)}: long window {settled} "
                         f"(target at most {TARGET_SETTLE_EPOCHS}), short window over by 5% "
                         f"for at most {over} epochs (target at most {TARGET_SHORT_OVER_EPOCHS})")
        assert not exceeded_before, "LIMIT_EXCEEDED raised while under both limits"
        assert exceeded_after, "LIMIT_EXCEEDED not raised after the step"
        assert settle is not None and settle <= TARGET_SETTLE_EPOCHS, (
            f"long-window average did not settle within 2% in {TARGET_SETTLE_EPOCHS} epochs")
        assert over <= TARGET_SHORT_OVER_EPOCHS, (
            f"short window ran over by more than 5% for {over} epochs")
        tb.dvfs.check()


async def pool_run(test, tb, other_activity):
    """Cluster 0 pinned at the floor over its share, the rest by weight."""
    weights = (0.05,) + (0.95 / 7,) * 7
    settings = loop_settings(weight=weights, ratio_min=POOL_FLOOR_RATIO)
    activity = cluster_activity([1.0] + [other_activity] * 7)
    _, _, start = await start_plant(tb, activity, SEED_POOL, settings)
    checker = LimitChecker(tb, settings, test.logger)

    longs = []
    floor_log_f, floor_clamped = set(), set()
    while tb.epoch() < start + POOL_EPOCHS:
        readout, checked = await checker.epoch()
        longs.append(readout.average[1].value())
        if checked is not None and tb.epoch() > start + 20:
            floor_log_f.add(readout.log_f[0])
            floor_clamped.add(readout.clamped & 1)
            power0 = checked.cluster[0].value()

    settle = settle_epochs(longs, settings.limit[1], SETTLE_BAND)
    share0 = weights[0] * settings.limit[1]
    test.logger.info(f"cluster 0 draws {power0:.2f} W against a share of {share0:.2f} W")
    test.logger.info(f"long average {longs[-1]:.2f} W, within 2% of {settings.limit[1]} W after "
                     f"{settle} epochs (target at most {TARGET_SETTLE_EPOCHS}), "
                     f"log f {readout.log_f}, clamped 0x{readout.clamped:02x}")
    assert floor_log_f == {log_code(POOL_FLOOR_RATIO)}, "cluster 0 left its minimum frequency"
    assert floor_clamped == {1}, "cluster 0 not marked clamped"
    assert power0 > 3 * share0, "cluster 0 is not over its share"
    await checker.report()
    assert settle is not None and settle <= TARGET_SETTLE_EPOCHS, (
        "long-window average did not settle within 2% of its limit")


@test()
class ClosedLoopPoolTest(ChbTest):
    """Review rule 1: the negative pool is spread over clusters below their maximum."""

    WATCHDOG_CYCLES = (POOL_EPOCHS + 20) * 320

    async def body(self, tb):
        await pool_run(self, tb, POOL_OPEN_ACTIVITY)


@test()
class ClosedLoopPoolCappedTest(ChbTest):
    """Review rule 1 with every other cluster at its maximum ratio."""

    WATCHDOG_CYCLES = (POOL_EPOCHS + 20) * 320

    async def body(self, tb):
        await pool_run(self, tb, POOL_CAPPED_ACTIVITY)


# ============================================================================
# Budgets at or below zero
# ============================================================================
# At ratio 34 an activity of 0.79 draws about 12 W and 0.11 about 2 W. With a
# 64 W budget and equal weights each share is 8 W, so clusters 0 to 5 return
# -4 W each and clusters 6 and 7 are left with about -4 W.
NEGATIVE_FLOOR_RATIO   = 34
NEGATIVE_HEAVY         = 0.79
NEGATIVE_LIGHT         = 0.11
NEGATIVE_LIMIT_W       = 64.0
NEGATIVE_PINNED_EPOCHS = 10
NEGATIVE_EPOCHS        = 16


@test()
class ClosedLoopNegativeBudgetTest(ChbTest):
    """DR-15: clusters left with a negative budget go straight to the minimum ratio."""

    WATCHDOG_CYCLES = (NEGATIVE_PINNED_EPOCHS + NEGATIVE_EPOCHS + 20) * 320

    async def body(self, tb):
        floor = log_code(NEGATIVE_FLOOR_RATIO)
        pinned = loop_settings(limit=(NEGATIVE_LIMIT_W * 1.05, NEGATIVE_LIMIT_W),
                               ratio_min=NEGATIVE_FLOOR_RATIO, ratio_max=NEGATIVE_FLOOR_RATIO)
        opened = replace(pinned, ratio_max=RATIO_MAX)
        activity = cluster_activity([NEGATIVE_HEAVY] * 6 + [NEGATIVE_LIGHT] * 2)

        # Every cluster is held at the floor until its power is published
        _, driver, start = await start_plant(tb, activity, SEED_NEGATIVE, pinned)
        checker = LimitChecker(tb, pinned, self.logger)
        while tb.epoch() < start + NEGATIVE_PINNED_EPOCHS:
            await checker.epoch()

        # The upper clamp opens and the light clusters must stay at the floor
        await program(tb, {"LOG_F_MAX": opened.high() & lns.LOG_MASK})
        opened_from = await commit(tb)
        checker.settings.set(opened_from, opened)
        opened_cycle = tb.cycle

        negative = 0
        while tb.epoch() < opened_from + NEGATIVE_EPOCHS:
            readout, checked = await checker.epoch()
            if checked is None:
                continue
            budgets = [word.value() for word in checked.model.budget]
            powers = [word.value() for word in checked.cluster]
            self.logger.info(f"run of epoch {checked.epoch}: powers "
                             + " ".join(f"{p:.2f}" for p in powers) + ", model budgets "
                             + " ".join(f"{b:.2f}" for b in budgets) + f", log f {readout.log_f}")
            for cluster in range(NUM_CLUSTERS):
                if budgets[cluster] <= 0.0:
                    negative += cluster >= 6
                    assert readout.log_f[cluster] == floor, (
                        f"run of epoch {checked.epoch}: cluster {cluster} with budget "
                        f"{budgets[cluster]:.2f} W at log f {readout.log_f[cluster]}, "
                        f"minimum {floor}")

        assert negative >= 2 * (NEGATIVE_EPOCHS - 4), (
            f"clusters 6 and 7 had a negative model budget in only {negative} checked runs")
        raised = [(shake.req_cycle, shake.cluster, shake.payload[0]) for shake in tb.plls.log
                  if shake.cluster >= 6 and shake.req_cycle > opened_cycle
                  and shake.payload[0] > NEGATIVE_FLOOR_RATIO]
        assert not raised, f"PLL requests above the floor for clusters 6 and 7: {raised[:4]}"
        self.logger.info(f"plant die power {driver.results[tb.epoch() - 1]['die']:.1f} W "
                         f"against a {NEGATIVE_LIMIT_W} W budget")
        await checker.report()
