# ============================================================================
# test_power.py : power model sequencer at the top level
# ============================================================================

import numpy as np

from model import power as power_model
from model import lns
from model.lns import Lns
from model.plant import ACTIVE_CYCLES, BLOCK_CYCLES, INC_MAX, Plant, PlantConfig
from model.power import NUM_CLUSTERS, NUM_CORES, NUM_EVENTS, PowerSettings
from power_bench import (OP_POINTS, POWER_FINISH_CYCLE, TARGET_POWER_FINISH, EventDriver,
                         History, PlantDriver, commit, loop_settings, manual_words,
                         op_table_words, plant_settings, program, read_power, settled_vcodes)
from tb import ChbTest, test

SEED_RANDOM_POWER   = 0x5EED_7001
SEED_COMMIT_CHANGE  = 0x5EED_7002
SEED_PLANT_POINTS   = 0x5EED_7003
SEED_RESET          = 0x5EED_7004

COUNT_MAX  = INC_MAX * ACTIVE_CYCLES
VCODE_BOOT = 64
RESET_SETTINGS = PowerSettings(log_c=lns.ZERO, leak_a=lns.ZERO)

# The die power is within 9 ulp of its model (0.6%), and the calibrated
# coefficients round by half an ulp each
PLANT_MATCH_BAND = 0.01


# ============================================================================
# Stimulus
# ============================================================================
def random_settings(rng) -> PowerSettings:
    return PowerSettings(
        mantissa=[int(m) for m in rng.integers(0, 16, NUM_EVENTS)],
        shift=[int(s) for s in rng.integers(0, 8, NUM_EVENTS)],
        act_exponent=int(rng.integers(-20, -11)),
        volt_exponent=-8,
        volt_offset=int(rng.integers(0, 256)),
        leak_b_coef=int(rng.integers(-20, 61)),
        leak_b_shift=int(rng.integers(4, 9)),
        leak_c_coef=int(rng.integers(0, 61)),
        leak_c_shift=int(rng.integers(2, 7)),
        log_c=Lns.from_log2(float(rng.uniform(-4.0, 2.0))),
        leak_a=Lns.from_log2(float(rng.uniform(-8.0, -2.0))),
    )


def random_counts(rng) -> np.ndarray:
    level = rng.uniform(0.0, 1.0, NUM_CORES)
    level[rng.integers(0, NUM_CORES)] = 0.0
    mix = rng.uniform(0.0, 1.0, (NUM_CORES, NUM_EVENTS))
    counts = np.rint(level[:, None] * mix * COUNT_MAX / BLOCK_CYCLES) * BLOCK_CYCLES
    return counts.astype(np.int64)


# ============================================================================
# Checking
# ============================================================================
class PowerChecker:
    """Compares every published result with the model of its window."""

    def __init__(self, tb, driver, settings: History, log):
        self.tb = tb
        self.driver = driver
        self.settings = settings
        self.log = log
        self.vcode = [VCODE_BOOT] * NUM_CLUSTERS
        self.core_vcode = None
        self.temperature = None
        self.finish = []
        self.checked = 0
        self.errors = []

    def expected(self, window):
        counts = self.driver.counts[window]
        sums = power_model.activity(counts, self.settings.at(window))
        return power_model.power(sums, self.vcode, self.temperature, self.settings.at(window + 1),
                                 self.settings.at(window), self.core_vcode)

    def compare(self, window, name, word, value, bound):
        error = power_model.ulp_error(word, value)
        if error > bound:
            self.errors.append(f"window {window} {name}: read 0x{word:05x} "
                               f"({Lns.unpack(word).value():.6g}), model {value:.6g}, "
                               f"{error:.2f} ulp > {bound}")
        return error if np.isfinite(error) else 1e9

    async def check_epoch(self):
        """Checks the published powers, which belong to the window two epochs back."""
        readout = await read_power(self.tb)
        window = readout.epoch - 2
        self.finish.append(readout.finish_cycle)
        model = self.expected(window)
        worst = max([self.compare(window, f"CLUSTER_POWER{c}", readout.cluster[c],
                                  model.cluster[c], model.cluster_bound[c])
                     for c in range(NUM_CLUSTERS)]
                    + [self.compare(window, "DIE_POWER", readout.die, model.die, model.die_bound)])
        self.checked += 1
        self.log.info(f"window {window}: die {Lns.unpack(readout.die).value():.4f} W "
                      f"(model {model.die:.4f}), worst {worst:.2f} ulp, "
                      f"finish cycle {readout.finish_cycle}")
        return readout, model

    async def report(self, exact_finish=False):
        overruns = await self.tb.read("POWER_OVERRUN_COUNT")
        assert overruns == 0, f"{overruns} power stage overruns"
        finish = max(self.finish) if self.finish else None
        self.log.info(f"power stage finish cycle: max {finish}, target {TARGET_POWER_FINISH}")
        assert self.checked > 0, "no power result was checked"
        assert not self.errors, "\n".join(self.errors[:20])
        assert finish is not None and finish <= TARGET_POWER_FINISH, (
            f"power stage finished in cycle {finish}, target {TARGET_POWER_FINISH}")
        assert not exact_finish or set(self.finish) == {POWER_FINISH_CYCLE}, (
            f"finish cycles {sorted(set(self.finish))}, specified {POWER_FINISH_CYCLE}")


async def setup(tb, settings: PowerSettings, temperatures):
    for c in range(NUM_CLUSTERS):
        tb.sensors.set_code(c, temperatures[c])
    await program(tb, settings.registers())
    return await commit(tb)


async def settled_temperatures(tb, codes, epochs=4):
    """Wait for the thermal filters to reach the driven codes."""
    for _ in range(epochs):
        filtered = [(await tb.read(f"THERMAL_TEMP{c}")) & 0x3FF for c in range(NUM_CLUSTERS)]
        if filtered == list(codes):
            return filtered
        await tb.until_epoch_cycle(4)
    raise AssertionError(f"filtered temperatures {filtered} did not settle to {list(codes)}")


# ============================================================================
# Tests
# ============================================================================
@test()
class PowerRandomTest(ChbTest):
    """Random weights, coefficients and activity over many epochs."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_RANDOM_POWER)
        settings = random_settings(rng)
        temperatures = [int(t) for t in rng.integers(200, 700, NUM_CLUSTERS)]
        ratios = [int(r) for r in rng.choice([point[0] for point in OP_POINTS], NUM_CLUSTERS)]
        history = History(RESET_SETTINGS)
        driver = EventDriver(tb, lambda epoch: random_counts(rng))
        await program(tb, op_table_words())
        await program(tb, manual_words(ratios))
        start = await setup(tb, settings, temperatures)
        history.set(start, settings)

        checker = PowerChecker(tb, driver, history, self.logger)
        checker.temperature = await settled_temperatures(tb, temperatures)
        checker.vcode = await settled_vcodes(tb, ratios)
        self.logger.info(f"ratios {ratios}, voltage codes {checker.vcode}")
        first = tb.epoch() + 2
        while tb.epoch() < first:
            await tb.until_epoch_cycle(4)
        for _ in range(24):
            await checker.check_epoch()
            await tb.until_epoch_cycle(4)
        await checker.report(exact_finish=True)


@test()
class PowerCommitTest(ChbTest):
    """Weights, exponent and capacitance committed mid-epoch apply from the next boundary only."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_COMMIT_CHANGE)
        before = random_settings(rng)
        after = PowerSettings(**before.__dict__)
        after.mantissa = [min(15, m + 3) for m in before.mantissa]
        after.log_c = Lns(False, 0, before.log_c.log + 1024)
        after.act_exponent = before.act_exponent + 1
        temperatures = [400] * NUM_CLUSTERS
        history = History(RESET_SETTINGS)
        driver = EventDriver(tb, lambda epoch: random_counts(rng))
        start = await setup(tb, before, temperatures)
        history.set(start, before)
        checker = PowerChecker(tb, driver, history, self.logger)
        checker.temperature = await settled_temperatures(tb, temperatures)

        first = tb.epoch() + 2
        while tb.epoch() < first:
            await tb.until_epoch_cycle(4)
        await checker.check_epoch()

        # New settings written and committed in the middle of an epoch
        await tb.until_epoch_cycle(150)
        change_epoch = tb.epoch()
        await program(tb, after.registers())
        active = await commit(tb)
        assert active == change_epoch + 1
        history.set(active, after)

        for _ in range(5):
            await tb.until_epoch_cycle(4)
            readout, model = await checker.check_epoch()
            window = readout.epoch - 2
            mixed = power_model.power(
                power_model.activity(driver.counts[window], history.at(window + 1)),
                checker.vcode, checker.temperature, history.at(window + 1))
            if window == active - 1:
                # Weights of this window were already in use when the commit was written
                assert power_model.ulp_error(readout.die, mixed.die) > 2 * model.die_bound, (
                    f"window {window} was weighted with weights committed after it began")
        await checker.report()


@test()
class PowerSaturationTest(ChbTest):
    """All 32 cores saturate their accumulators."""

    WATCHDOG_CYCLES = 20 * 320

    async def body(self, tb):
        settings = PowerSettings(
            mantissa=[15] * NUM_EVENTS, shift=[7] * NUM_EVENTS, act_exponent=-20,
            volt_exponent=-7, volt_offset=64, leak_b_coef=0, leak_b_shift=0,
            leak_c_coef=0, leak_c_shift=0,
            log_c=Lns.from_log2(-1.5), leak_a=Lns.from_log2(-3.0))
        full = np.full((NUM_CORES, NUM_EVENTS), COUNT_MAX, dtype=np.int64)
        history = History(RESET_SETTINGS)
        driver = EventDriver(tb, lambda epoch: full)
        temperatures = [300] * NUM_CLUSTERS
        start = await setup(tb, settings, temperatures)
        history.set(start, settings)
        checker = PowerChecker(tb, driver, history, self.logger)
        checker.temperature = await settled_temperatures(tb, temperatures)

        assert (power_model.activity(full, settings) == power_model.ACTIVITY_MAX).all()
        first = tb.epoch() + 2
        while tb.epoch() < first:
            await tb.until_epoch_cycle(4)
        for _ in range(3):
            readout, _ = await checker.check_epoch()
            assert len(set(readout.cluster)) == 1, "clusters of saturated cores differ"
            await tb.until_epoch_cycle(4)
        await checker.report()


@test()
class PowerPlantTest(ChbTest):
    """DR-04: modelled power tracks plant power at two frequency points."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        plant = Plant(PlantConfig(), seed=SEED_PLANT_POINTS)
        plant.freeze_thermal = True
        plant.activity[:] = np.linspace(0.5, 0.9, NUM_CORES)
        settings = plant_settings(plant.config)
        driver = PlantDriver(tb, plant)
        await program(tb, settings.registers())
        await program(tb, op_table_words())
        await commit(tb)

        results = {}
        for ratio in (20, 32):
            await program(tb, manual_words(ratio))
            await commit(tb)
            await tb.epochs(6)
            assert all(r == ratio for r in tb.plls.ratio), f"PLLs did not reach ratio {ratio}"
            readout = await read_power(tb)
            window = readout.epoch - 2
            expected = driver.results[window]
            model_die = Lns.unpack(readout.die).value()
            error = model_die / expected["die"] - 1.0
            results[ratio] = (model_die, expected["die"], error)
            self.logger.info(f"ratio {ratio}: model {model_die:.3f} W, plant "
                             f"{expected['die']:.3f} W, error {100 * error:+.2f}%")
        for ratio, (model_die, plant_die, error) in results.items():
            assert abs(error) < PLANT_MATCH_BAND, (
                f"ratio {ratio}: model power {model_die:.3f} W against plant {plant_die:.3f} W")
        modelled = results[32][0] / results[20][0]
        actual = results[32][1] / results[20][1]
        assert abs(modelled / actual - 1.0) < PLANT_MATCH_BAND, (
            f"power ratio between points: model {modelled:.3f}, plant {actual:.3f}")


@test()
class PowerResetTest(ChbTest):
    """A reset in the middle of a run clears the published powers and the limit state."""

    WATCHDOG_CYCLES = 30 * 320
    ZERO_WORD = lns.ZERO.pack()
    RESET_READS = {"CLUSTER_POWER0": ZERO_WORD, "CLUSTER_POWER7": ZERO_WORD,
                   "DIE_POWER": ZERO_WORD, "POWER_STATE": 0, "AVERAGE_SHORT": lns.ZERO.pack_ext(),
                   "AVERAGE_LONG": lns.ZERO.pack_ext(), "LOG_F0": 4096, "LOG_F7": 4096}

    async def body(self, tb):
        rng = np.random.default_rng(SEED_RESET)
        settings = random_settings(rng)
        temperatures = [500] * NUM_CLUSTERS
        driver = EventDriver(tb, lambda epoch: random_counts(rng))

        # The limit controller sets the DVFS targets here, so the ports are checked for order only
        tb.dvfs.start(compare_model=False)
        await program(tb, loop_settings(limit=(50.0, 40.0)).registers())
        await setup(tb, settings, temperatures)
        await tb.epochs(4)
        moved = await tb.read("AVERAGE_LONG")
        assert moved != lns.ZERO.pack_ext(), "limit averages never loaded before the reset"

        # Reset while the power run is issuing requests
        await tb.until_epoch_cycle(150)
        await tb.reset()
        for name, value in self.RESET_READS.items():
            got = await tb.read(name)
            assert got == value, f"{name} reads 0x{got:08x} after reset, expected 0x{value:08x}"

        # Fresh settings from epoch 1, so window 0 has no weights but a leakage run
        history = History(RESET_SETTINGS)
        await program(tb, settings.registers())
        start = await commit(tb)
        assert start == 1, f"settings written after reset active from epoch {start}"
        history.set(start, settings)
        checker = PowerChecker(tb, driver, history, self.logger)
        checker.temperature = temperatures
        await tb.until_epoch_cycle(4)
        assert await tb.read("DIE_POWER") == self.ZERO_WORD, "power published in epoch 1"
        for _ in range(4):
            await tb.until_epoch_cycle(4)
            await checker.check_epoch()
        await checker.report()
