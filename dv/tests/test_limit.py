# ============================================================================
# test_limit.py : limit controller at the top level
# ============================================================================

from collections import namedtuple

import cocotb

import numpy as np

from dataclasses import replace

from model import lns
from model.limit import log_code
from model.lns import Lns
from model.plant import PlantConfig
from model.power import NUM_CLUSTERS, NUM_CORES, NUM_EVENTS, PowerSettings
from model.dvfs import need
from power_bench import (OP_POINTS, RATIO_MAX, EventDriver, LimitChecker, cluster_activity, commit,
                         loop_settings, manual_words, plant_settings, program, start_plant)
from tb import ChbTest, test

SEED_AVERAGE  = 0x5EED_7201
SEED_SPLIT    = 0x5EED_7202
SEED_CURRENT  = 0x5EED_7204
SEED_CAPS     = 0x5EED_7205
SEED_COMMIT   = 0x5EED_7206
SEED_ENABLE   = 0x5EED_7207
SEED_IDLE     = 0x5EED_7208
SEED_MIDEPOCH = 0x5EED_7209
SEED_MANUAL   = 0x5EED_720A
SEED_HELD     = 0x5EED_720B
SEED_EXT_OUT  = 0x5EED_720C

DR13_BAND     = 0.003
EXT_OUT_LIMIT = 1 << 2

Sample = namedtuple("Sample", "epoch log_f limited clamped current")


# ============================================================================
# Tests
# ============================================================================
@test()
class LimitAverageTest(ChbTest):
    """DR-13: after a power step both averages converge within 0.3% of P at alpha 1/32."""

    EPOCHS_BEFORE   = 20
    EPOCHS_AFTER    = 200
    WATCHDOG_CYCLES = (EPOCHS_BEFORE + EPOCHS_AFTER + 20) * 320

    async def body(self, tb):
        settings = loop_settings(limit=(500.0, 400.0), alpha=(1.0 / 32, 1.0 / 32),
                                 gain_coef=0, gain_shift=0)
        low = np.linspace(0.3, 0.6, NUM_CORES)
        plant, _, start = await start_plant(tb, low, SEED_AVERAGE, settings)
        checker = LimitChecker(tb, settings, self.logger)

        step = start + self.EPOCHS_BEFORE
        die = None
        while tb.epoch() < step + self.EPOCHS_AFTER:
            readout, checked = await checker.epoch()
            if readout.epoch + 1 == step:
                plant.activity[:] = low * 1.4
            if checked is not None:
                die = checked.die

        target = die.value()
        for window, name in enumerate(("short", "long")):
            value = readout.average[window].value()
            offset = value / target - 1.0
            self.logger.info(f"{name} average {value:.4f} W against P {target:.4f} W, "
                             f"{100 * offset:+.3f}% (band 0.3%)")
            assert abs(offset) <= DR13_BAND, f"{name} average off P by {100 * offset:.3f}%"
        await checker.report()


@test()
class LimitSplitTest(ChbTest):
    """Averages, binding error and the budget split by weight, run by run."""

    EPOCHS = 60
    WATCHDOG_CYCLES = (EPOCHS + 20) * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_SPLIT)
        weights = rng.uniform(0.5, 2.0, NUM_CLUSTERS)
        weights = tuple(float(w) for w in weights / weights.sum())
        settings = loop_settings(limit=(70.0, 60.0), alpha=(1.0 / 4, 1.0 / 16), weight=weights,
                                 gain_coef=48, gain_shift=7)
        activity = cluster_activity(rng.uniform(0.4, 1.0, NUM_CLUSTERS))
        _, _, start = await start_plant(tb, activity, SEED_SPLIT, settings)
        checker = LimitChecker(tb, settings, self.logger)

        while tb.epoch() < start + self.EPOCHS:
            readout, checked = await checker.epoch()
        powers = [word.value() for word in checked.cluster]
        shares = [p / sum(powers) for p in powers]
        self.logger.info("weights " + " ".join(f"{w:.3f}" for w in weights))
        self.logger.info("shares  " + " ".join(f"{s:.3f}" for s in shares))
        await checker.report(exact_finish=True)


@test()
class LimitCurrentTest(ChbTest):
    """DR-06: one cluster over the current limit, the other seven at their caps."""

    EPOCHS = 80
    CURRENT_MAX = 10.0
    WATCHDOG_CYCLES = (EPOCHS + 20) * 320

    async def body(self, tb):
        settings = loop_settings(limit=(400.0, 300.0), current_max=self.CURRENT_MAX,
                                 gain_coef=32, gain_shift=7)
        activity = cluster_activity([1.0] + [0.2] * 7)
        _, _, start = await start_plant(tb, activity, SEED_CURRENT, settings)
        checker = LimitChecker(tb, settings, self.logger)

        history = []
        while tb.epoch() < start + self.EPOCHS:
            readout, checked = await checker.epoch()
            if checked is not None:
                current = checked.cluster[0].value() / checked.log_v[0].value()
                history.append(Sample(checked.epoch, readout.log_f[0],
                                      bool(readout.current_limited & 1), readout.clamped, current))

        assert any(sample.clamped >> 1 == 0x7F for sample in history[10:]), (
            "the seven other clusters never sat clamped at their caps")
        over_limit = self.CURRENT_MAX * 1.002
        assert any(sample.current > over_limit for sample in history), (
            "cluster 0 never exceeded the current limit")
        for previous, sample in zip(history, history[1:]):
            if sample.current > over_limit:
                assert sample.log_f <= previous.log_f, (
                    f"run of epoch {sample.epoch}: cluster 0 rose from log f {previous.log_f} "
                    f"to {sample.log_f} while over the current limit")
                assert sample.limited, f"run of epoch {sample.epoch}: current_limited not set"
        # One ratio step moves the current by several percent, so the cluster
        # dithers around the limit. Its mean over the last runs must sit at it.
        tail = [sample.current for sample in history[-30:]]
        mean = float(np.mean(tail))
        self.logger.info(f"cluster 0 current over the last 30 runs: mean {mean:.2f} A, "
                         f"max {max(tail):.2f} A, limit {self.CURRENT_MAX} A")
        self.logger.info("log f of cluster 0: "
                         + " ".join(str(sample.log_f) for sample in history[-30:]))
        assert mean <= self.CURRENT_MAX * 1.02, "cluster 0 stayed over the current limit"
        await checker.report()


@test()
class LimitCapsTest(ChbTest):
    """Hot, external, critical and manual caps on the log-frequency state."""

    WATCHDOG_CYCLES = 100 * 320
    RATIO_HOT = 20
    RATIO_EXT = 24

    async def body(self, tb):
        settings = loop_settings(limit=(400.0, 300.0), gain_coef=64, gain_shift=7,
                                 ratio_hot=self.RATIO_HOT, ratio_ext=self.RATIO_EXT)
        plant, _, start = await start_plant(tb, np.full(NUM_CORES, 0.3), SEED_CAPS, settings)
        code_per_c = plant.config.code_per_c
        checker = LimitChecker(tb, settings, self.logger)
        high = log_code(RATIO_MAX)

        async def run_until(epoch):
            readout = None
            while tb.epoch() < epoch:
                readout, _ = await checker.epoch()
            return readout

        # Under budget every cluster climbs to its maximum
        readout = await run_until(start + 20)
        assert readout.log_f == [high] * NUM_CLUSTERS, (
            f"log f did not reach the maximum: {readout.log_f}")
        assert readout.clamped == 0xFF

        # Sensor 2 hot caps cluster 2
        await tb.write("THERMAL_HOT", 500 | (480 << 16))
        await tb.until_epoch_cycle(200)
        plant.clusters[2].temperature_c = 600 / code_per_c
        for epoch in range(tb.epoch() + 1, tb.epoch() + 40):
            checker.flag(epoch, hot=[c == 2 for c in range(NUM_CLUSTERS)])
        readout = await run_until(tb.epoch() + 4)
        thermal = await tb.read("THERMAL_STATE")
        assert thermal & 0xFF == 1 << 2, f"THERMAL_STATE 0x{thermal:08x}, not sensor 2 alone hot"
        assert readout.log_f[2] == log_code(self.RATIO_HOT), f"hot cap: log f {readout.log_f[2]}"
        assert [f for c, f in enumerate(readout.log_f) if c != 2] == [high] * 7

        # External throttle caps every cluster
        await tb.write("THERMAL_CTRL", 0x00040003 | (1 << 4))
        await tb.until_epoch_cycle(200)
        tb.sensors.set_ext_throttle(1)
        first = tb.epoch() + 1
        for epoch in range(first, first + 40):
            checker.flag(epoch, hot=[c == 2 for c in range(NUM_CLUSTERS)], ext=True)
        readout = await run_until(first + 3)
        expected = [min(log_code(self.RATIO_EXT), log_code(self.RATIO_HOT) if c == 2 else high)
                    for c in range(NUM_CLUSTERS)]
        assert readout.log_f == expected, f"external cap: log f {readout.log_f}"

        # Sensor 5 critical takes cluster 5 to the safe frequency
        await tb.write("THERMAL_CRIT", 650 | (630 << 16))
        await tb.until_epoch_cycle(200)
        plant.clusters[5].temperature_c = 700 / code_per_c
        first = tb.epoch() + 1
        for epoch in range(first, first + 40):
            checker.flag(epoch, hot=[c in (2, 5) for c in range(NUM_CLUSTERS)], ext=True,
                         critical=[c == 5 for c in range(NUM_CLUSTERS)])
        readout = await run_until(first + 3)
        thermal = await tb.read("THERMAL_STATE")
        assert thermal >> 8 & 0xFF == 1 << 5, (
            f"THERMAL_STATE 0x{thermal:08x}, not sensor 5 alone critical")
        assert readout.log_f[5] == log_code(settings.ratio_safe), (
            f"safe cap: log f {readout.log_f[5]}")

        # Manual mode keeps log f inside its clamps and marks every cluster clamped
        tb.sensors.set_ext_throttle(0)
        plant.clusters[2].temperature_c = 300 / code_per_c
        plant.clusters[5].temperature_c = 300 / code_per_c
        held = list(readout.log_f)
        await program(tb, {"DVFS_CTRL": 1})
        manual_from = await commit(tb)
        for epoch in range(manual_from, manual_from + 40):
            checker.flag(epoch, manual=True)
        readout = await run_until(manual_from + 4)
        assert readout.log_f == held, f"manual mode moved log f: {readout.log_f}"
        assert readout.clamped == 0xFF
        await checker.report()


@test()
class LimitCommitTest(ChbTest):
    """A limit written early in an epoch applies from the next boundary only."""

    EPOCHS = 40
    WATCHDOG_CYCLES = (EPOCHS + 20) * 320

    async def body(self, tb):
        settings = loop_settings(limit=(70.0, 60.0), alpha=(1.0 / 4, 1.0 / 16))
        lowered = loop_settings(limit=(50.0, 40.0), alpha=(1.0 / 4, 1.0 / 16))
        _, _, start = await start_plant(tb, np.full(NUM_CORES, 0.6), SEED_COMMIT, settings)
        checker = LimitChecker(tb, settings, self.logger)

        while tb.epoch() < start + 20:
            readout, _ = await checker.epoch()

        # Both limits and the commit are accepted before the run divides by them
        change = readout.epoch + 1
        await tb.until(tb.clock.cycle_of(change, 2))
        await tb.write("LIMIT_SHORT", lowered.limit_word(0).pack())
        await tb.write("LIMIT_LONG", lowered.limit_word(1).pack())
        await tb.commit()
        written = tb.apb.transfers[-1].cycle
        assert tb.epoch_cycle(written) < 20, (
            f"commit accepted in epoch cycle {tb.epoch_cycle(written)}")
        checker.settings.set(change + 1, lowered)

        headroom = {}
        while tb.epoch() < start + self.EPOCHS:
            readout, checked = await checker.epoch()
            headroom[readout.epoch] = readout.headroom[1].value()
        self.logger.info(f"long headroom around the commit: epoch {change} "
                         f"{headroom[change]:.3f} W, "
                         f"epoch {change + 1} {headroom[change + 1]:.3f} W")
        await checker.report()


@test()
class LimitWrittenMidEpochTest(ChbTest):
    """Limits written and committed while a run is in flight apply from the next boundary."""

    LIMITS = [(70.0, 60.0), (50.0, 40.0), (80.0, 70.0), (60.0, 45.0)]
    EPOCHS_EACH = 6
    WATCHDOG_CYCLES = (12 + len(LIMITS) * EPOCHS_EACH + 20) * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_MIDEPOCH)
        settings = loop_settings(limit=self.LIMITS[0], alpha=(1.0 / 4, 1.0 / 16))
        _, _, start = await start_plant(tb, np.full(NUM_CORES, 0.6), SEED_MIDEPOCH, settings)
        checker = LimitChecker(tb, settings, self.logger)
        while tb.epoch() < start + 12:
            await checker.epoch()

        # The write lands between the power read and the status read of the checker
        written = []

        async def write_limits(epoch, cycle, new):
            await tb.until(tb.clock.cycle_of(epoch, cycle))
            await tb.write("LIMIT_SHORT", new.limit_word(0).pack())
            await tb.write("LIMIT_LONG", new.limit_word(1).pack())
            await tb.commit()
            written.append(tb.apb.last.cycle)

        for limit in self.LIMITS[1:]:
            change = tb.epoch() + 1
            new = loop_settings(limit=limit, alpha=(1.0 / 4, 1.0 / 16))
            cycle = int(rng.integers(130, 240))
            writer = cocotb.start_soon(write_limits(change, cycle, new))
            checker.settings.set(change + 1, new)
            while tb.epoch() < change + self.EPOCHS_EACH:
                await checker.epoch()
            await writer
            accepted = written[-1]
            self.logger.info(f"limits {limit} committed in epoch cycle {tb.epoch_cycle(accepted)}")
            assert tb.epoch(accepted) == change and tb.epoch_cycle(accepted) < 300, (
                f"commit accepted in cycle {tb.epoch_cycle(accepted)} of epoch "
                f"{tb.epoch(accepted)}, planned in epoch {change}")
        await checker.report()


@test()
class LimitEnableTest(ChbTest):
    """A disabled controller holds its state and reloads its averages when enabled again."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        settings = loop_settings(limit=(70.0, 60.0), alpha=(1.0 / 4, 1.0 / 16))
        disabled = replace(settings, enable=False)
        plant, _, start = await start_plant(tb, np.full(NUM_CORES, 0.6), SEED_ENABLE, settings)
        checker = LimitChecker(tb, settings, self.logger)

        async def switch(enable, new_settings):
            epoch = tb.epoch() + 1
            await tb.until(tb.clock.cycle_of(epoch, 2))
            await tb.write("LIMIT_CTRL", int(enable))
            await tb.commit()
            checker.settings.set(epoch + 1, new_settings)
            return epoch + 1

        while tb.epoch() < start + 12:
            await checker.epoch()
        off = await switch(False, disabled)
        plant.activity[:] = 0.8
        while tb.epoch() < off + 6:
            await checker.epoch()
        on = await switch(True, settings)
        while tb.epoch() < on + 6:
            await checker.epoch()

        self.logger.info(f"controller off from epoch {off}, on again from epoch {on}, "
                         f"{checker.holds} epochs held")
        assert checker.holds >= 5, f"only {checker.holds} disabled epochs were checked"
        await checker.report()


@test()
class LimitIdleTest(ChbTest):
    """A cluster with zero power keeps its log frequency."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        settings = loop_settings(limit=(70.0, 60.0), alpha=(1.0 / 4, 1.0 / 16))
        power_settings = replace(plant_settings(PlantConfig()), leak_a=lns.ZERO)
        activity = cluster_activity([0.8] * 7 + [0.0])
        _, _, start = await start_plant(tb, activity, SEED_IDLE, settings, power_settings)
        checker = LimitChecker(tb, settings, self.logger)

        held = set()
        while tb.epoch() < start + 24:
            readout, checked = await checker.epoch()
            if checked is not None:
                assert checked.cluster[7].zero, "cluster 7 published a non-zero power"
                held.add(readout.log_f[7])
        self.logger.info(f"log f of the idle cluster: {sorted(held)}, others {readout.log_f[:7]}")
        assert held == {4096}, f"idle cluster moved its log frequency: {sorted(held)}"
        await checker.report()


# ============================================================================
# A budget of exactly zero
# ============================================================================
# Every power below is a power of two, so each sum and difference on the way to
# the budgets is exact. Clusters 0 to 3 draw 16 W over a 12 A cap at 1 V and
# return 8 - 16 W each. The pool of -32 W over the weight 4/8 of clusters 4 to
# 7 gives each of them 8 - 8 W, which is the zero word.
ZERO_HEAVY_COUNT = 1024
ZERO_LIGHT_COUNT = 256
ZERO_SETTINGS = PowerSettings(
    mantissa=[8] + [0] * (NUM_EVENTS - 1), shift=[0] * NUM_EVENTS, act_exponent=-13,
    volt_exponent=-7, volt_offset=64, log_c=Lns.from_value(4.0), leak_a=lns.ZERO)


@test()
class LimitZeroBudgetTest(ChbTest):
    """DR-15: a split that leaves budgets of exactly zero takes those clusters to the minimum."""

    EPOCHS_OPEN = 8
    EPOCHS_ZERO = 8
    WATCHDOG_CYCLES = (EPOCHS_OPEN + EPOCHS_ZERO + 24) * 320

    async def body(self, tb):
        opened = loop_settings(limit=(256.0, 200.0), alpha=(1.0 / 2, 1.0 / 2), current_max=12.0,
                               ratio_min=8)
        settings = replace(opened, limit=(128.0, 64.0))
        counts = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        counts[:NUM_CORES // 2, 0] = ZERO_HEAVY_COUNT
        counts[NUM_CORES // 2:, 0] = ZERO_LIGHT_COUNT
        EventDriver(tb, lambda epoch: counts)

        # One voltage code for every ratio keeps V' at exactly 1
        await program(tb, ZERO_SETTINGS.registers())
        await program(tb, {f"OP_POINT{i}": ratio | (64 << 8) for i, (ratio, _) in enumerate(OP_POINTS)})
        await commit(tb)

        # The controller starts on published powers, so its averages hold P_die exactly
        await tb.epochs(3)
        await program(tb, opened.registers())
        start = await commit(tb)
        checker = LimitChecker(tb, opened, self.logger)
        while tb.epoch() < start + self.EPOCHS_OPEN:
            readout, _ = await checker.epoch()
        floor = settings.low()

        # The 64 W limit leaves clusters 4 to 7 with nothing, from a checked run on
        async def lower_limits(epoch):
            await tb.until(tb.clock.cycle_of(epoch, 150))
            await program(tb, {"LIMIT_SHORT": settings.limit_word(0).pack(),
                               "LIMIT_LONG": settings.limit_word(1).pack()})
            await tb.commit()

        zero_from = tb.epoch() + 2
        writer = cocotb.start_soon(lower_limits(zero_from - 1))
        checker.settings.set(zero_from, settings)
        zero_runs = 0
        while tb.epoch() < zero_from + self.EPOCHS_ZERO:
            before = readout
            readout, checked = await checker.epoch()
            if checked is None or checked.epoch < zero_from:
                continue
            if checked.epoch == zero_from:
                assert all(value > floor for value in before.log_f[4:]), (
                    f"clusters 4 to 7 already at the minimum before the split: {before.log_f}")
            powers = [word.value() for word in checked.cluster]
            budgets = [word.value() for word in checked.model.budget]
            self.logger.info(f"run of epoch {checked.epoch}: powers {powers}, model budgets "
                             f"{budgets}, log f {readout.log_f}")
            for cluster in range(4, NUM_CLUSTERS):
                assert checked.model.budget[cluster].zero, (
                    f"run of epoch {checked.epoch}: model budget of cluster {cluster} is "
                    f"{budgets[cluster]} W, not the zero word, so the split is not exact")
                assert readout.log_f[cluster] == floor, (
                    f"run of epoch {checked.epoch}: cluster {cluster} with a zero budget at "
                    f"log f {readout.log_f[cluster]}, minimum {floor}")
            zero_runs += 1
        await writer
        assert zero_runs >= self.EPOCHS_ZERO, f"only {zero_runs} zero splits were checked"
        await checker.report()


# ============================================================================
# Manual mode under a lowered maximum
# ============================================================================
OP_SETTINGS = {"op_ratio": [ratio for ratio, _ in OP_POINTS],
               "op_vcode": [vcode for _, vcode in OP_POINTS]}


@test()
class LimitManualClampTest(ChbTest):
    """RV-14: LOG_F_MAX lowered in manual mode clamps log f, and automatic mode resumes clamped."""

    RATIO_CLAMP     = 24
    MANUAL_RATIO    = 16
    WATCHDOG_CYCLES = 80 * 320

    async def body(self, tb):
        settings = loop_settings(limit=(400.0, 300.0), gain_coef=64, gain_shift=7)
        clamped = replace(settings, ratio_max=self.RATIO_CLAMP)
        _, _, start = await start_plant(tb, np.full(NUM_CORES, 0.3), SEED_MANUAL, settings)
        checker = LimitChecker(tb, settings, self.logger)
        high = log_code(RATIO_MAX)

        async def run_until(epoch):
            readout = None
            while tb.epoch() < epoch:
                readout, _ = await checker.epoch()
            return readout

        # Under budget every cluster climbs to the maximum
        readout = await run_until(start + 20)
        assert readout.log_f == [high] * NUM_CLUSTERS, f"log f below the maximum: {readout.log_f}"

        # Manual mode, then LOG_F_MAX lowered while it lasts
        await program(tb, manual_words(self.MANUAL_RATIO))
        manual_from = await commit(tb)
        for epoch in range(manual_from, manual_from + 60):
            checker.flag(epoch, manual=True)
        readout = await run_until(manual_from + 3)
        assert readout.log_f == [high] * NUM_CLUSTERS, f"manual mode moved log f: {readout.log_f}"
        await program(tb, {"LOG_F_MAX": clamped.high() & lns.LOG_MASK})
        clamp_from = await commit(tb)
        checker.settings.set(clamp_from, clamped)
        readout = await run_until(clamp_from + 2)
        assert readout.log_f == [clamped.high()] * NUM_CLUSTERS, (
            f"log f in manual mode under LOG_F_MAX {clamped.high()}: {readout.log_f}")

        # Automatic mode starts from the clamped target
        await program(tb, {"DVFS_CTRL": 0})
        auto_from = await commit(tb)
        left = tb.cycle
        for epoch in range(auto_from, manual_from + 60):
            checker.flags.pop(epoch, None)
        await run_until(auto_from + 6)
        limit_code = need(OP_SETTINGS, self.RATIO_CLAMP)
        early = [(shake.req_cycle, shake.cluster, shake.payload[0]) for shake in tb.plls.log
                 if shake.req_cycle is not None and shake.req_cycle >= left
                 and shake.payload[0] > self.RATIO_CLAMP]
        early += [(shake.req_cycle, shake.cluster, shake.payload[0]) for shake in tb.regulators.log
                  if shake.req_cycle is not None and shake.req_cycle >= left
                  and shake.payload[0] > limit_code]
        assert not early, (f"requests above ratio {self.RATIO_CLAMP} or code {limit_code} after "
                           f"manual mode ended in cycle {left}: {early[:8]}")
        assert list(tb.plls.ratio) == [self.RATIO_CLAMP] * NUM_CLUSTERS, (
            f"ratios {list(tb.plls.ratio)} in automatic mode, posted {self.RATIO_CLAMP}")
        await checker.report()


# ============================================================================
# Limit commit while a lower holds the table
# ============================================================================
HELD_CLUSTER = 2
HELD_RATIO   = 30
LOWER_RATIO  = 20
HELD_STEP    = 60
HELD_TABLE   = [(ratio, max(vcode, 50)) for ratio, vcode in OP_POINTS]


@test()
class LimitCommitWhileTableHeldTest(ChbTest):
    """RV-13: limits commit at the next boundary while a DVFS lower holds the table commit."""

    EPOCHS_AFTER    = 12
    WATCHDOG_CYCLES = 80 * 320

    async def body(self, tb):
        settings = loop_settings(limit=(70.0, 60.0), alpha=(1.0 / 4, 1.0 / 16))
        lowered = loop_settings(limit=(50.0, 40.0), alpha=(1.0 / 4, 1.0 / 16))
        plant, _, start = await start_plant(tb, np.full(NUM_CORES, 0.6), SEED_HELD, settings)
        checker = LimitChecker(tb, settings, self.logger)
        await program(tb, manual_words(HELD_RATIO))
        manual_from = await commit(tb)
        for epoch in range(manual_from, manual_from + 40):
            checker.flag(epoch, manual=True)
        while tb.epoch() < manual_from + 4:
            await checker.epoch()

        # Cluster 2 lowers slowly, and the table, the limits and COMMIT are written meanwhile
        plant.config.cycles_per_code = HELD_STEP
        ratios = [HELD_RATIO] * NUM_CLUSTERS
        ratios[HELD_CLUSTER] = LOWER_RATIO
        since = tb.cycle
        await program(tb, manual_words(ratios))
        await tb.commit()
        lower_code = need(OP_SETTINGS, LOWER_RATIO)
        found = {}

        async def write_during_lower():
            while True:
                shake = next((shake for shake in tb.regulators.handshakes(HELD_CLUSTER)
                              if shake.payload[0] == lower_code and shake.req_cycle > since), None)
                if shake is not None:
                    break
                await tb.cycles(1)
            found["lower"] = shake
            await tb.until(tb.clock.cycle_of(tb.epoch() + 1, 130))
            found["epoch"] = tb.epoch()
            await program(tb, {f"OP_POINT{index}": ratio | (vcode << 8)
                               for index, (ratio, vcode) in enumerate(HELD_TABLE)})
            await program(tb, {"LIMIT_SHORT": lowered.limit_word(0).pack(),
                               "LIMIT_LONG": lowered.limit_word(1).pack()})
            await tb.commit()
            found["written"] = tb.apb.last.cycle
            last_pending = tb.cycle
            while await tb.read_field("CTRL", "TABLE"):
                last_pending = tb.apb.last.cycle - 1
                await tb.cycles(16)
            found["pending"] = (last_pending, tb.apb.last.cycle - 1)

        writer = cocotb.start_soon(write_during_lower())
        while "epoch" not in found:
            await checker.epoch()
        change = found["epoch"]
        checker.settings.set(change + 1, lowered)
        while tb.epoch() < change + self.EPOCHS_AFTER:
            await checker.epoch()
        await writer

        # The limits took the first boundary, the table the first one after the lower
        written = found["written"]
        assert tb.epoch(written) == change and tb.epoch_cycle(written) < 300, (
            f"commit accepted in cycle {tb.epoch_cycle(written)} of epoch {tb.epoch(written)}")
        lower = found["lower"]
        last_pending, first_clear = found["pending"]
        boundaries = [cycle for cycle in range(last_pending, first_clear)
                      if tb.epoch_cycle(cycle) == 319]
        fall = lower.req_fall_cycle
        assert fall is not None and fall > tb.boundary_cycle(change), (
            f"the lower of cluster 2 ended in cycle {fall}, before the first boundary")
        expected = fall
        while tb.epoch_cycle(expected) != 319:
            expected += 1
        self.logger.info(f"lower of cluster 2 from cycle {lower.req_cycle} to {fall}, commit "
                         f"written in cycle {written}, TABLE read 1 in cycle {last_pending} and "
                         f"0 in cycle {first_clear}")
        assert boundaries == [expected], (
            f"TABLE read 1 in cycle {last_pending} and 0 in cycle {first_clear}, the table "
            f"commit is due at the boundary ending cycle {expected}")
        vcode = await tb.read("DVFS_VCODE_LO") >> (8 * HELD_CLUSTER) & 0xFF
        assert vcode == need({"op_ratio": [r for r, _ in HELD_TABLE],
                              "op_vcode": [v for _, v in HELD_TABLE]}, LOWER_RATIO), (
            f"cluster 2 at code {vcode} under the committed table")
        await checker.report()


# ============================================================================
# External throttle output from the limit
# ============================================================================
@test()
class LimitExtOutTest(ChbTest):
    """ext_throttle_out with only EXT_OUT_LIMIT selected follows the exceeded flags of the runs."""

    EPOCHS_EACH     = 10
    PINNED_RATIO    = 24
    WATCHDOG_CYCLES = (2 * EPOCHS_EACH + 24) * 320

    async def body(self, tb):
        # Limits far under and then far over the die power at one fixed ratio
        under = loop_settings(limit=(4.0, 3.0), ratio_min=self.PINNED_RATIO,
                              ratio_max=self.PINNED_RATIO)
        over = replace(under, limit=(2000.0, 1500.0))
        await tb.write_field("THERMAL_CTRL", "EXT_OUT_SELECT", EXT_OUT_LIMIT)
        _, _, start = await start_plant(tb, np.full(NUM_CORES, 0.8), SEED_EXT_OUT, under)
        checker = LimitChecker(tb, under, self.logger)

        seen = {False: 0, True: 0}

        async def run_until(epoch):
            while tb.epoch() < epoch:
                readout, checked = await checker.epoch()
                if checked is None:
                    continue
                exceeded = any(checked.model.exceeded)
                seen[exceeded] += 1
                assert tb.ports.ext_out == int(exceeded), (
                    f"run of epoch {checked.epoch}: ext_throttle_out {tb.ports.ext_out} in cycle "
                    f"{tb.cycle}, model exceeded {checked.model.exceeded}, "
                    f"LIMIT_STATE exceeded {readout.exceeded}")

        await run_until(start + self.EPOCHS_EACH)
        await program(tb, {"LIMIT_SHORT": over.limit_word(0).pack(),
                           "LIMIT_LONG": over.limit_word(1).pack()})
        raised_from = await commit(tb)
        checker.settings.set(raised_from, over)
        await run_until(raised_from + self.EPOCHS_EACH)

        self.logger.info(f"ext_throttle_out compared in {seen[True]} runs over the limit and "
                         f"{seen[False]} runs under it")
        assert seen[True] >= self.EPOCHS_EACH // 2 and seen[False] >= self.EPOCHS_EACH // 2, (
            f"runs over and under the limit: {seen[True]} and {seen[False]}")
        await checker.report()
