# ============================================================================
# test_core_power.py : core rails in the power model, limits and registers
# ============================================================================

import json
from pathlib import Path

import numpy as np

from model import lns
from model import power as power_model
from model.dvfs import dvfs_settings_from, need
from model.limit import greater
from model.lns import Lns
from model.plant import CORES_PER_CLUSTER, Plant, PlantConfig
from model.power import NUM_CLUSTERS, NUM_CORES, NUM_EVENTS, PowerSettings
from model.regs import IRQ_LIMIT_EXCEEDED
from power_bench import (CORES, RAILS, SETTLE_BAND, SHORT_OVER_BAND, TARGET_SETTLE_EPOCHS,
                         TARGET_SHORT_OVER_EPOCHS, TEMPERATURES, EventDriver, InputTrace,
                         PlantDriver, commit, core_targets, core_words, longest_over,
                         loop_settings, manual_words, op_table_words, plant_settings, program,
                         rail_target, read_core_codes, read_limit, read_power, settle_epochs,
                         settled_cores)
from test_closed_loop import (ACTIVITY_HIGH, ACTIVITY_LOW, ACTIVITY_NOISE, EPOCHS_AFTER,
                              EPOCHS_BEFORE, LIMIT_LONG_W, LIMIT_SHORT_W, core_spread,
                              step_settings)
from test_power import settled_temperatures
from tb import EPOCH_CYCLES, LATE, MISS_FIRST, NEVER, NORMAL, ChbTest, test
from tb.stages import average_band

CASES = json.loads((Path(__file__).parent / "cases" / "core_power.json").read_text())

SEED_RAIL_POWER  = 0x5EED_7501
SEED_CORE_LOOP   = 0x5EED_7502
SEED_CORE_LIMIT  = 0x5EED_7503
SEED_CORE_ACCESS = 0x5EED_7504

# The published power is within 6 ulp of its model (0.4%), and the calibrated
# coefficients round by half an ulp each
PLANT_MATCH_BAND = 0.01

THERMAL_SHIFT_0  = 0x00040000
LNS_OVERFLOW     = 1
LNS_UNDERFLOW    = 2
# The limit run posts in cycle 303, so its status is read early in the next epoch
STATUS_CYCLE     = 40

CORE_STATUS      = (["DVFS_CORE_REQ", "DVFS_CORE_UNCERTAIN", "DVFS_CORE_CAUSE"]
                    + [f"DVFS_CORE_VCODE{n}" for n in range(NUM_CLUSTERS)])
CORE_REGISTERS   = (["DVFS_CORE", "DVFS_DROPOUT", "DVFS_CORE_REQ", "DVFS_CORE_UNCERTAIN",
                     "DVFS_CORE_CAUSE"] + [f"CORE_TRIM{j}" for j in range(4)]
                    + [f"DVFS_CORE_VCODE{n}" for n in range(NUM_CLUSTERS)])


# ============================================================================
# Plant truth
# ============================================================================
def cluster_values(values) -> np.ndarray:
    return np.asarray(values, dtype=np.float64).reshape(NUM_CLUSTERS, CORES_PER_CLUSTER)


def highest_leakage_current(plant: Plant, result) -> np.ndarray:
    """Leakage current of each cluster taken whole at its highest core code, from the plant."""
    config = plant.config
    highest = cluster_values(result["core_vcode"]).max(axis=1)
    codes = np.array(result["thermal_codes"])
    power = np.exp2(config.leak_a + config.leak_b * codes + config.leak_c * highest)
    return power / plant.code_volts(highest)


def truth(plant: Plant, result) -> dict:
    """Plant rail current and power, and the same with the leakage at the highest core code.

    The model takes the leakage of a cluster at its highest core code, which
    never underestimates it, so it is compared with the second pair.
    """
    excess = highest_leakage_current(plant, result) - result["leakage_current"]
    return {"current": result["rail_current"], "power": result["cluster"],
            "model_current": result["rail_current"] + excess,
            "model_power": result["cluster"] + excess * result["rail_volts"],
            "excess": excess}


def rail_counted(result) -> np.ndarray:
    """Cluster power with every core counted at the rail voltage, as the former model had it."""
    volts = np.repeat(result["rail_volts"], CORES_PER_CLUSTER)
    dynamic = result["core_current"] / result["core_volts"] * volts ** 2
    return cluster_values(dynamic).sum(axis=1) + result["leakage"]


def rail_code_of(config: PlantConfig, volts: float) -> int:
    return int(round(volts / 2.0 ** config.volt_exponent - config.volt_offset))


def within(errors, label, value, reference, band=PLANT_MATCH_BAND):
    offset = value / reference - 1.0
    if abs(offset) > band:
        errors.append(f"{label}: {value:.5g} against {reference:.5g}, {100 * offset:+.2f}% "
                      f"(band {100 * band:.0f}%)")
    return offset


# ============================================================================
# Setup
# ============================================================================
def cluster_trims(case) -> list:
    return [int(t) for t in np.ravel(case["trims"])]


def core_activity(case) -> np.ndarray:
    levels = np.repeat(case["activity"], CORES_PER_CLUSTER)
    return np.minimum(levels * np.tile(case["core_spread"], NUM_CLUSTERS), 1.0)


async def start_cores(tb, plant, trims, dropout, ratios=None, extra=None):
    """Calibrated power model, the op table, the trims and the dropout, committed together."""
    driver = PlantDriver(tb, plant)
    await program(tb, plant_settings(plant.config).registers())
    await program(tb, op_table_words())
    await program(tb, core_words(trims, dropout))
    if ratios is not None:
        await program(tb, manual_words(ratios))
    if extra:
        await program(tb, extra)
    start = await commit(tb)
    return driver, start


async def sampled_window(tb, rails, cores):
    """Wait for a published run that read the settled codes, and return its window."""
    settled = tb.epoch()
    while tb.epoch() < settled + 3:
        await tb.until_epoch_cycle(4)
    readout = await read_power(tb)
    assert list(tb.regulators.vcode) == rails and list(tb.core_regulators.vcode) == cores, (
        "the rails moved after they settled")
    return readout


# ============================================================================
# DR-20: rail power and current with cores below the rail
# ============================================================================
@test()
class CoreRailPowerTest(ChbTest):
    """DR-20: a 0.90 V rail, a dropout of 10 and unequal trims, against the plant's rail."""

    WATCHDOG_CYCLES = 40 * 320
    EPOCHS = 4

    async def body(self, tb):
        case = CASES["rail"]
        config = PlantConfig()
        plant = Plant(config, seed=SEED_RAIL_POWER)
        plant.freeze_thermal = True
        plant.activity[:] = core_activity(case)
        trims, dropout, ratio = cluster_trims(case), case["dropout"], case["ratio"]
        rail_code = rail_code_of(config, case["rail_volts"])
        driver, _ = await start_cores(tb, plant, trims, dropout, ratio)

        # Scenario
        table = dvfs_settings_from(tb.regs)
        per_cluster = np.reshape(trims, (NUM_CLUSTERS, CORES_PER_CLUSTER))
        assert all(rail_target(table, ratio, per_cluster[c], dropout) == rail_code
                   for c in range(NUM_CLUSTERS)), f"the case does not put the rails at {rail_code}"
        rails, cores = await settled_cores(tb, [ratio] * NUM_CLUSTERS, trims, dropout)
        codes = [plant.thermal_code(c) for c in range(NUM_CLUSTERS)]
        temperatures = await settled_temperatures(tb, codes)
        settings = plant_settings(config)
        self.logger.info(f"rails {rails[0]} ({plant.code_volts(rails[0]):.4f} V), cores {cores}")

        errors = []
        checked = 0
        readout = await sampled_window(tb, rails, cores)
        for index in range(self.EPOCHS):
            if index:
                await tb.until_epoch_cycle(4)
                readout = await read_power(tb)
            window = readout.epoch - 2
            result = driver.results[window]
            assert result["rail_vcode"] == rails and result["core_vcode"] == cores
            sums = power_model.activity(driver.counts[window], settings)
            model = power_model.power(sums, rails, temperatures, settings, core_vcode=cores)
            plant_side = truth(plant, result)

            # Scenario: the replaced form is far off the rail power
            old = rail_counted(result)
            assert (np.abs(old / result["cluster"] - 1.0) > 3 * PLANT_MATCH_BAND).all(), (
                "cores this close to the rail cannot tell the current form from the old one")

            for c in range(NUM_CLUSTERS):
                label = f"window {window} cluster {c}"
                published = Lns.unpack(readout.cluster[c]).value()
                rail_volts = result["rail_volts"][c]

                # Published word against the model
                error = power_model.ulp_error(readout.cluster[c], model.cluster[c])
                if error > model.cluster_bound[c]:
                    errors.append(f"{label}: CLUSTER_POWER 0x{readout.cluster[c]:05x} "
                                  f"({published:.5g} W), model {model.cluster[c]:.5g} W, "
                                  f"{error:.2f} ulp > {model.cluster_bound[c]}")

                # Model and published values against the plant's rail
                within(errors, f"{label} model current", model.current[c],
                       plant_side["model_current"][c])
                within(errors, f"{label} model power", model.cluster[c],
                       plant_side["model_power"][c])
                within(errors, f"{label} model leakage current", model.leakage[c],
                       highest_leakage_current(plant, result)[c])
                within(errors, f"{label} CLUSTER_POWER", published, plant_side["model_power"][c])
                within(errors, f"{label} CLUSTER_POWER / V rail", published / rail_volts,
                       plant_side["model_current"][c])
                if published < plant_side["power"][c] * (1.0 - PLANT_MATCH_BAND):
                    errors.append(f"{label}: CLUSTER_POWER {published:.5g} W under the plant's "
                                  f"rail power {plant_side['power'][c]:.5g} W")
                if index == 0:
                    self.logger.info(
                        f"cluster {c}: plant rail {result['rail_current'][c]:.4f} A "
                        f"{result['cluster'][c]:.4f} W, leakage excess "
                        f"{plant_side['excess'][c]:.5f} A, model {model.current[c]:.4f} A "
                        f"{model.cluster[c]:.4f} W, published {published:.4f} W, "
                        f"cores at the rail {old[c]:.4f} W")
            error = power_model.ulp_error(readout.die, model.die)
            if error > model.die_bound:
                errors.append(f"window {window}: DIE_POWER {error:.2f} ulp from the model")
            within(errors, f"window {window} DIE_POWER", Lns.unpack(readout.die).value(),
                   float(plant_side["model_power"].sum()))
            checked += 1

        for line in errors[:30]:
            self.logger.error(line)
        assert checked == self.EPOCHS
        assert not errors, f"{len(errors)} rail powers and currents off"


# ============================================================================
# DR-21: highest core code with the largest offset
# ============================================================================
@test()
class CoreHighestCodeTest(ChbTest):
    """DR-21: core code 255 with VOLT_OFFSET 255 converts the 9-bit sum without overflow."""

    WATCHDOG_CYCLES = 40 * 320
    TEMPERATURE = 400
    EPOCHS = 3

    async def body(self, tb):
        case = CASES["highest"]
        trims = cluster_trims(case)
        counts = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        counts[:, 0] = case["count"] * (1 + np.arange(NUM_CORES) % 5)
        EventDriver(tb, lambda epoch: counts)
        settings = PowerSettings(
            mantissa=[8] + [0] * (NUM_EVENTS - 1), act_exponent=-10,
            volt_exponent=case["volt_exponent"], volt_offset=case["volt_offset"],
            leak_b_coef=102, leak_b_shift=4, leak_c_coef=40, leak_c_shift=0,
            log_c=lns.ONE, leak_a=Lns(False, 0, -9216))

        await tb.write("THERMAL_CTRL", THERMAL_SHIFT_0)
        tb.sensors.set_all(self.TEMPERATURE)
        table = {f"OP_POINT{i}": 255 | (case["table_vcode"] << 8) for i in range(16)}
        await program(tb, {**settings.registers(), **table, **core_words(trims, 0),
                           **manual_words(16)})
        await commit(tb)
        rails, cores = await settled_cores(tb, [16] * NUM_CLUSTERS, trims, 0)
        assert rails == [255] * NUM_CLUSTERS and max(cores) == 255, "the case misses code 255"
        assert await read_core_codes(tb) == cores, "DVFS_CORE_VCODE differs from the core rails"
        temperatures = [self.TEMPERATURE] * NUM_CLUSTERS

        # No request of the run may flag
        sums = power_model.activity(counts, settings)
        words = power_model.run(sums, rails, temperatures, settings, core_vcode=cores)
        model = power_model.power(sums, rails, temperatures, settings, core_vcode=cores)
        assert not words.flags, f"the model run flags {words.flags}"
        await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)

        errors = []
        readout = await sampled_window(tb, rails, cores)
        for index in range(self.EPOCHS):
            if index:
                await tb.until_epoch_cycle(4)
                readout = await read_power(tb)
            for c in range(NUM_CLUSTERS):
                error = power_model.ulp_error(readout.cluster[c], model.cluster[c])
                word = Lns.unpack(readout.cluster[c])
                if error > model.cluster_bound[c]:
                    errors.append(f"epoch {readout.epoch} CLUSTER_POWER{c} 0x{word.pack():05x} "
                                  f"({word.value():.5g}), model {model.cluster[c]:.5g}, "
                                  f"{error:.1f} ulp")
            self.logger.info(f"epoch {readout.epoch}: clusters "
                             + " ".join(f"{Lns.unpack(w).value():.4f}" for w in readout.cluster)
                             + " W, model " + " ".join(f"{p:.4f}" for p in model.cluster))
        status = await tb.read("LNS_STATUS")
        if status:
            errors.append(f"LNS_STATUS 0x{status:x} after runs the model gives without a flag")
        for line in errors[:30]:
            self.logger.error(line)
        assert not errors, f"{len(errors)} results at code 255 off the model"


# ============================================================================
# Core codes read by the run
# ============================================================================
@test()
class CoreSampledCodesTest(ChbTest):
    """Core codes that change after the boundary and before their read cycles, also the highest."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["sampled"]
        ratio, dropout = case["ratio"], case["dropout"]
        old_trims = list(case["trims"]) * NUM_CLUSTERS
        new_trims = list(case["new_trims"]) * NUM_CLUSTERS
        counts = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        counts[:, 0] = case["count"] * (1 + np.arange(NUM_CORES) % 3)
        EventDriver(tb, lambda epoch: counts)
        settings = plant_settings(PlantConfig())
        await tb.write("THERMAL_CTRL", THERMAL_SHIFT_0)
        tb.sensors.set_all(case["temperature"])
        await program(tb, {**settings.registers(), **op_table_words(), **manual_words(ratio),
                           **core_words(old_trims, dropout)})
        await commit(tb)
        old_rails, old_cores = await settled_cores(tb, [ratio] * NUM_CLUSTERS, old_trims, dropout)
        trace = InputTrace(tb)

        # The codes are followed on the pins, so the ports are checked for order only
        tb.dvfs.start(compare_model=False)

        # New trims active from the boundary that starts the run epoch
        await tb.until_epoch_cycle(case["commit_cycle"])
        await program(tb, core_words(new_trims, dropout))
        await tb.commit()
        run_epoch = tb.epoch() + 1
        table = dvfs_settings_from(tb.regs, "program")
        per_cluster = np.reshape(new_trims, (NUM_CLUSTERS, CORES_PER_CLUSTER))
        new_cores = [code for c in range(NUM_CLUSTERS)
                     for code in core_targets(table, ratio, per_cluster[c])]

        # Runs of the epoch after the commit and of the next one, on the codes they read
        errors = []
        sums = power_model.activity(counts, settings)
        for epoch in (run_epoch, run_epoch + 1):
            await tb.until(tb.clock.cycle_of(epoch + 1, 4))
            readout = await read_power(tb)
            reads = tb.irq.stages.reads.run(epoch)
            model = power_model.power(sums, reads.vcode, reads.temperature, settings,
                                      core_vcode=reads.core_vcode)
            self.logger.info(f"run of epoch {epoch}: rails {reads.vcode}, cores "
                             f"{reads.core_vcode[:8]}")
            for c in range(NUM_CLUSTERS):
                error = power_model.ulp_error(readout.cluster[c], model.cluster[c])
                if error > model.cluster_bound[c]:
                    errors.append(f"run of epoch {epoch} CLUSTER_POWER{c} "
                                  f"{Lns.unpack(readout.cluster[c]).value():.5g}, model "
                                  f"{model.cluster[c]:.5g} from rail {reads.vcode[c]} and cores "
                                  f"{reads.core_vcode[4 * c:4 * c + 4]}, {error:.1f} ulp")
            error = power_model.ulp_error(readout.die, model.die)
            if error > model.die_bound:
                errors.append(f"run of epoch {epoch} DIE_POWER {error:.1f} ulp from the model")
            if epoch != run_epoch:
                continue

            # Scenario: every core moved after the boundary and before its read, so the codes
            # of cycle 319 give other powers
            before, _ = trace.around_reads(epoch, CORES, 0)
            assert sorted(index for index, _ in before) == list(range(NUM_CORES)), (
                f"core code changes up to the read cycles {before}")
            assert list(reads.core_vcode) == new_cores and list(reads.vcode) == old_rails, (
                f"run read rails {reads.vcode} and cores {reads.core_vcode}")
            boundary = trace.at(epoch - 1, EPOCH_CYCLES - 1)
            sampled = power_model.power(sums, boundary[RAILS], boundary[TEMPERATURES], settings,
                                        core_vcode=boundary[CORES])
            for c in range(NUM_CLUSTERS):
                apart = power_model.ulp_error(Lns.from_value(sampled.cluster[c]).pack(),
                                              model.cluster[c])
                if apart <= 2 * model.cluster_bound[c]:
                    errors.append(f"run of epoch {epoch} cluster {c}: the codes of cycle 319 and "
                                  f"those read are only {apart:.1f} ulp apart")
            self.logger.info(f"core code changes in the run epoch {sorted(set(c for _, c in before))}")
        assert highest_of(old_cores) != highest_of(new_cores), "the highest core codes did not move"
        for line in errors[:30]:
            self.logger.error(line)
        assert not errors, f"{len(errors)} powers did not use the codes read by their run"


def highest_of(cores) -> list:
    return [max(cores[4 * c:4 * c + 4]) for c in range(NUM_CLUSTERS)]


# ============================================================================
# Activity step with cores below the rails
# ============================================================================
def truth_average(previous, power, alpha):
    return power if previous is None else (1.0 - alpha) * previous + alpha * power


@test()
class CoreClosedLoopStepTest(ChbTest):
    """Activity steps from 40% to 100% with unequal trims and a dropout, the plant's rail as truth."""

    WATCHDOG_CYCLES = (EPOCHS_BEFORE + EPOCHS_AFTER + 30) * 320

    async def body(self, tb):
        case = CASES["loop"]
        limits = step_settings()
        spread = core_spread(SEED_CORE_LOOP)
        plant = Plant(PlantConfig(activity_noise=ACTIVITY_NOISE), seed=SEED_CORE_LOOP)
        plant.activity[:] = np.minimum(ACTIVITY_LOW * spread, 1.0)
        tb.dvfs.start(compare_model=False)
        driver, start = await start_cores(tb, plant, cluster_trims(case), case["dropout"],
                                          extra=limits.registers())

        # Plant averages follow every epoch from the commit on
        short = long = None
        shorts, longs, design = [], [], []
        epoch = start
        step_epoch = start + EPOCHS_BEFORE
        while epoch < step_epoch + EPOCHS_AFTER:
            await tb.until_epoch_cycle(4)
            epoch = tb.epoch()
            power = driver.results[epoch - 1]["die"]
            short = truth_average(short, power, limits.alpha[0])
            long = truth_average(long, power, limits.alpha[1])
            if epoch == step_epoch:
                plant.activity[:] = np.minimum(ACTIVITY_HIGH * spread, 1.0)
            if epoch >= step_epoch:
                shorts.append(short)
                longs.append(long)
                average = [Lns.unpack_ext(await tb.read(name)).value()
                           for name in ("AVERAGE_SHORT", "AVERAGE_LONG")]
                design.append(average)
            if epoch % 20 == 0:
                result = driver.results[epoch - 1]
                self.logger.info(f"epoch {epoch}: plant rail {result['die']:.1f} W, short "
                                 f"{short:.2f} W, long {long:.2f} W, rails {result['rail_vcode']}, "
                                 f"ratios {list(tb.plls.ratio)}")

        settle = settle_epochs(longs, LIMIT_LONG_W, SETTLE_BAND)
        over = longest_over(shorts, LIMIT_SHORT_W, SHORT_OVER_BAND)
        design_settle = settle_epochs([item[1] for item in design], LIMIT_LONG_W, SETTLE_BAND)
        design_over = longest_over([item[0] for item in design], LIMIT_SHORT_W, SHORT_OVER_BAND)
        self.logger.info(f"plant rail: long window within 2% after {settle} epochs (target at "
                         f"most {TARGET_SETTLE_EPOCHS}), short window over by 5% for at most "
                         f"{over} epochs (target at most {TARGET_SHORT_OVER_EPOCHS}), final long "
                         f"{longs[-1]:.2f} W")
        self.logger.info(f"design averages: long within 2% after {design_settle} epochs, short "
                         f"over by 5% for at most {design_over} epochs, final long "
                         f"{design[-1][1]:.2f} W")
        assert settle is not None and settle <= TARGET_SETTLE_EPOCHS, (
            f"long-window average of the rail power did not settle within 2% in "
            f"{TARGET_SETTLE_EPOCHS} epochs")
        assert over <= TARGET_SHORT_OVER_EPOCHS, (
            f"short window of the rail power ran over by more than 5% for {over} epochs")
        tb.dvfs.check()


# ============================================================================
# Current limit with cores below the rail
# ============================================================================
def steady_plant(config, case, trims, ratio) -> dict:
    """One epoch of a plant at the settled codes, ahead of the run."""
    plant = Plant(config, seed=SEED_CORE_LIMIT)
    plant.freeze_thermal = True
    plant.activity[:] = np.repeat(case["activity"], CORES_PER_CLUSTER)
    table = {"op_ratio": [point & 0xFF for point in op_table_words().values()],
             "op_vcode": [point >> 8 for point in op_table_words().values()]}
    per_cluster = np.reshape(trims, (NUM_CLUSTERS, CORES_PER_CLUSTER))
    for c in range(NUM_CLUSTERS):
        plant.set_ratio(c, ratio)
        plant.set_voltage(c, rail_target(table, ratio, per_cluster[c], case["dropout"]))
    plant.core_vcode = [code for c in range(NUM_CLUSTERS)
                        for code in core_targets(table, ratio, per_cluster[c])]
    return plant.power(plant.event_counts())


@test()
class CoreCurrentLimitTest(ChbTest):
    """Clusters are current-limited exactly when their rail current is over CURRENT_MAX."""

    WATCHDOG_CYCLES = 40 * 320
    RUNS = 10

    async def body(self, tb):
        case = CASES["current"]
        config = PlantConfig()
        trims, ratio = cluster_trims(case), case["ratio"]
        limited = case["limited_cluster"]

        # CURRENT_MAX just under one cluster's rail current and over its current at the core
        # voltages, so only the current form of the model limits it
        steady = steady_plant(config, case, trims, ratio)
        current_max = float(steady["rail_current"][limited] * (1.0 - case["margin"]))
        own = (cluster_values(steady["core_dynamic"]).sum(axis=1) + steady["leakage"]) \
            / steady["rail_volts"]
        assert own[limited] < current_max * (1.0 - 2 * PLANT_MATCH_BAND), (
            "the limited cluster would also be limited at its core voltages")
        gaps = np.abs(steady["rail_current"] / current_max - 1.0)
        assert (gaps > 2 * PLANT_MATCH_BAND).all(), "a cluster current sits at CURRENT_MAX"
        self.logger.info(f"CURRENT_MAX {current_max:.3f} A, rail currents "
                         + " ".join(f"{i:.3f}" for i in steady["rail_current"])
                         + ", at the core voltages " + " ".join(f"{i:.3f}" for i in own))

        plant = Plant(config, seed=SEED_CORE_LIMIT)
        plant.freeze_thermal = True
        plant.activity[:] = np.repeat(case["activity"], CORES_PER_CLUSTER)
        limits = loop_settings(limit=(400.0, 300.0), current_max=current_max)
        driver, _ = await start_cores(tb, plant, trims, case["dropout"], ratio,
                                      extra=limits.registers())
        rails, cores = await settled_cores(tb, [ratio] * NUM_CLUSTERS, trims, case["dropout"])
        await sampled_window(tb, rails, cores)

        errors = []
        seen = set()
        current_word = limits.current_word()
        for _ in range(self.RUNS):
            epoch = tb.epoch() + 1
            await tb.until(tb.clock.cycle_of(epoch, 100))
            powers = [Lns.unpack(await tb.read(f"CLUSTER_POWER{c}")) for c in range(NUM_CLUSTERS)]
            await tb.until(tb.clock.cycle_of(epoch + 1, STATUS_CYCLE))
            readout = await read_limit(tb)
            result = driver.results[epoch - 2]
            assert result["rail_vcode"] == rails and result["core_vcode"] == cores
            for c in range(NUM_CLUSTERS):
                bit = bool(readout.current_limited >> c & 1)
                over = result["rail_current"][c] > current_max
                if bit != over:
                    errors.append(f"run of epoch {epoch}: cluster {c} current_limited {int(bit)} "
                                  f"with a rail current of {result['rail_current'][c]:.4f} A "
                                  f"against {current_max:.4f} A")
                volts = power_model.converted(rails[c] + config.volt_offset, config.volt_exponent)
                cap, _, _ = lns.mul(current_word, volts)
                if bit != greater(powers[c], cap):
                    errors.append(f"run of epoch {epoch}: cluster {c} current_limited {int(bit)}, "
                                  f"CLUSTER_POWER {powers[c].value():.4f} W against the cap "
                                  f"{cap.value():.4f} W")
            seen.add(readout.current_limited)
        self.logger.info("current_limited read: " + " ".join(f"0x{word:02x}" for word in seen))
        for line in errors[:30]:
            self.logger.error(line)
        assert not errors, f"{len(errors)} current limit flags off"
        assert any(word >> limited & 1 for word in seen), "the chosen cluster was never limited"


# ============================================================================
# Registers
# ============================================================================
@test()
class CoreRegisterResetTest(ChbTest):
    """The core step, trim, dropout and core status registers read their reset values."""

    async def body(self, tb):
        errors = []
        for name in CORE_REGISTERS:
            register = tb.regs.lookup(name)
            value = await tb.read(name)
            if value != register.reset:
                errors.append(f"{name}: read 0x{value:08x}, reset 0x{register.reset:08x}")
        for line in errors:
            self.logger.error(line)
        assert not errors, f"{len(errors)} reset values off"


@test()
class CoreRegisterAccessTest(ChbTest):
    """Trims read back signed as written, status words refuse writes, and the banks of a commit."""

    async def body(self, tb):
        rng = np.random.default_rng(SEED_CORE_ACCESS)
        errors = []

        def expect(label, value, wanted):
            if value != wanted:
                errors.append(f"{label}: read 0x{value:08x}, expected 0x{wanted:08x}")

        # Read-back of every defined bit
        for name in ("DVFS_CORE", "DVFS_DROPOUT", "CORE_TRIM0", "CORE_TRIM1", "CORE_TRIM2",
                     "CORE_TRIM3"):
            register = tb.regs.lookup(name)
            for pattern in (0xFFFF_FFFF, 0, 0x8888_8888, 0x7777_7777, int(rng.integers(1 << 32))):
                error = await tb.write(name, pattern)
                if error:
                    errors.append(f"{name}: PSLVERR writing 0x{pattern:08x}")
                expect(f"{name} after 0x{pattern:08x}", await tb.read(name), pattern & register.mask)
            await tb.write(name, register.reset)

        # Signed trims of -8 to 7 keep their sign
        trims = [int(t) for t in rng.integers(-8, 8, NUM_CORES)]
        for j in range(4):
            word = sum((trims[8 * j + i] & 0xF) << (4 * i) for i in range(8))
            await tb.write(f"CORE_TRIM{j}", word)
            register = tb.regs.lookup(f"CORE_TRIM{j}")
            read = await tb.read(f"CORE_TRIM{j}")
            got = [register.get_field(read, f"TRIM_{i}") for i in range(8)]
            if got != trims[8 * j:8 * j + 8]:
                errors.append(f"CORE_TRIM{j}: trims {got}, written {trims[8 * j:8 * j + 8]}")
            await tb.write(f"CORE_TRIM{j}", 0)

        # Status words refuse writes and keep their values
        for name in ("DVFS_CORE_REQ", "DVFS_CORE_UNCERTAIN", "DVFS_CORE_CAUSE", "DVFS_CORE_VCODE0",
                     "DVFS_CORE_VCODE7"):
            register = tb.regs.lookup(name)
            if not await tb.apb.write(register.address, 0xFFFF_FFFF):
                errors.append(f"{name}: write without PSLVERR")
            expect(f"{name} after a write", await tb.read(name), register.reset)

        # A commit after a table-bank write is a table commit, after a main-bank write it is not
        await tb.until_epoch_cycle(4)
        for name, value, wanted in (("CORE_TRIM2", 0x0000_0070, 3), ("DVFS_CORE", 0x0001_0200, 1),
                                    ("DVFS_DROPOUT", 9, 3)):
            await tb.write(name, value)
            await tb.commit()
            expect(f"CTRL after {name} and COMMIT", await tb.read("CTRL"), wanted)
            await tb.until(tb.boundary_cycle() + 2)
            expect(f"CTRL after the boundary that follows {name}", await tb.read("CTRL"), 0)
            await tb.until_epoch_cycle(4)
        for line in errors[:30]:
            self.logger.error(line)
        assert not errors, f"{len(errors)} register mismatches"


@test()
class CoreTableHoldTest(ChbTest):
    """A trim and dropout commit waits while a frequency raise is in flight, then steps the cores."""

    WATCHDOG_CYCLES = 50 * 320

    async def body(self, tb):
        case = CASES["hold"]
        ratio, raised = case["ratio"], case["raised_ratio"]
        trims = list(case["trims"]) * NUM_CLUSTERS
        await program(tb, {**op_table_words(), **manual_words(ratio)})
        await commit(tb)
        rails, cores = await settled_cores(tb, [ratio] * NUM_CLUSTERS, [0] * NUM_CORES, 0)

        # Frequency raise held up in the PLLs
        for c in range(NUM_CLUSTERS):
            tb.plls.set_mode(c, LATE, delay=case["pll_delay"])
        await program(tb, manual_words(raised))
        await tb.commit()
        while len({shake.cluster for shake in tb.plls.log
                   if shake.payload[0] == raised and shake.req_fall_cycle is None}) < NUM_CLUSTERS:
            await tb.cycles(8)
        raised_rails = list(tb.regulators.vcode)
        raised_cores = list(tb.core_regulators.vcode)
        written = tb.cycle
        await program(tb, core_words(trims, case["dropout"]))
        await tb.commit()
        for c in range(NUM_CLUSTERS):
            tb.plls.set_mode(c, NORMAL)

        # Every boundary with a raise in flight keeps the old bank
        errors = []
        held_boundaries = 0
        while any(shake.req_fall_cycle is None for shake in tb.plls.log):
            await tb.until_epoch_cycle(4)
            busy = [shake for shake in tb.plls.log if shake.req_fall_cycle is None
                    or shake.req_fall_cycle >= tb.boundary_cycle(tb.epoch() - 1)]
            if not busy:
                break
            held_boundaries += 1
            control = await tb.read("CTRL")
            if not control >> 1 & 1:
                errors.append(f"epoch {tb.epoch()}: CTRL 0x{control:x} without TABLE while a "
                              f"frequency raise is in flight")
            codes = await read_core_codes(tb)
            if codes != raised_cores:
                errors.append(f"epoch {tb.epoch()}: core codes {codes}, held {raised_cores}")
        locked = max(shake.ack_cycle for shake in tb.plls.log if shake.ack_cycle is not None)
        early = [(shake.cluster, shake.req_cycle) for shake in tb.core_regulators.log
                 if shake.req_cycle is not None and written <= shake.req_cycle <= locked]
        if early:
            errors.append(f"core requests while the table commit was held: {early[:8]}")

        # The new bank raises the rails and steps the cores at the raised ratio
        new_rails, new_cores = await settled_cores(tb, [raised] * NUM_CLUSTERS, trims,
                                                   case["dropout"])
        control = await tb.read("CTRL")
        if control:
            errors.append(f"CTRL 0x{control:x} after the table commit")
        codes = await read_core_codes(tb)
        if codes != new_cores:
            errors.append(f"DVFS_CORE_VCODE {codes}, cores {new_cores}")
        self.logger.info(f"rails {rails[0]} to {raised_rails[0]} to {new_rails[0]}, cores "
                         f"{raised_cores[:4]} to {new_cores[:4]}, {held_boundaries} boundaries held")
        for line in errors[:30]:
            self.logger.error(line)
        assert held_boundaries >= 1, "no boundary fell while the frequency raise was in flight"
        assert not errors, f"{len(errors)} hold errors"


@test()
class CoreStepHoldTest(ChbTest):
    """A dropout commit waits while a core step is in flight, then moves the rails."""

    WATCHDOG_CYCLES = 50 * 320

    async def body(self, tb):
        case = CASES["step_hold"]
        ratio, dropout = case["ratio"], case["dropout"]
        trims = list(case["trims"]) * NUM_CLUSTERS
        raised = list(case["raised_trims"]) * NUM_CLUSTERS
        await program(tb, {**op_table_words(), **manual_words(ratio), **core_words(trims, dropout)})
        await commit(tb)
        await settled_cores(tb, [ratio] * NUM_CLUSTERS, trims, dropout)

        # Core step held up in the core regulators
        for core in range(NUM_CORES):
            tb.core_regulators.set_mode(core, LATE, delay=case["core_delay"])
        await program(tb, core_words(raised, dropout))
        await commit(tb)
        while len({shake.cluster for shake in tb.core_regulators.log
                   if shake.req_fall_cycle is None}) < NUM_CORES:
            await tb.cycles(8)
        stepping_rails = list(tb.regulators.vcode)
        written = tb.cycle
        await program(tb, {"DVFS_DROPOUT": case["new_dropout"]})
        await tb.commit()
        for core in range(NUM_CORES):
            tb.core_regulators.set_mode(core, NORMAL)

        # Every boundary with a core step in flight keeps the old dropout
        errors = []
        held_boundaries = 0
        while True:
            await tb.until_epoch_cycle(4)
            boundary = tb.boundary_cycle(tb.epoch() - 1)
            if not any(shake.req_fall_cycle is None or shake.req_fall_cycle >= boundary
                       for shake in tb.core_regulators.log if shake.req_cycle is not None):
                break
            held_boundaries += 1
            control = await tb.read("CTRL")
            if not control >> 1 & 1:
                errors.append(f"epoch {tb.epoch()}: CTRL 0x{control:x} without TABLE while a core "
                              f"step is in flight")
        done = max(shake.ack_cycle for shake in tb.core_regulators.log if shake.ack_cycle is not None)
        early = [(shake.cluster, shake.req_cycle) for shake in tb.regulators.log
                 if shake.req_cycle is not None and written <= shake.req_cycle <= done]
        if early:
            errors.append(f"rail requests while the dropout commit was held: {early[:8]}")

        # The new dropout raises the rails once the step is done
        rails, cores = await settled_cores(tb, [ratio] * NUM_CLUSTERS, raised, case["new_dropout"])
        if await tb.read("CTRL"):
            errors.append("CTRL still pending after the dropout commit")
        self.logger.info(f"rails {stepping_rails[0]} during the step and {rails[0]} after the "
                         f"dropout commit, cores {cores[:4]}, {held_boundaries} boundaries held")
        for line in errors[:30]:
            self.logger.error(line)
        assert held_boundaries >= 1, "no boundary fell while the core step was in flight"
        assert not errors, f"{len(errors)} hold errors"


@test()
class CoreStatusTest(ChbTest):
    """Core request, uncertain, cause and code status through a retried step and a faulted one."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["status"]
        ratio = case["ratio"]
        retried = case["core"]
        faulted = retried + CORES_PER_CLUSTER
        step = {"DVFS_CORE": case["core_timeout"], "DVFS_DRAIN": case["drain_time"]}
        await program(tb, {**op_table_words(), **manual_words(ratio), **step,
                           **core_words([0] * NUM_CORES, case["dropout"])})
        await commit(tb)
        _, cores = await settled_cores(tb, [ratio] * NUM_CLUSTERS, [0] * NUM_CORES,
                                       case["dropout"])

        # The faulted core is made to run under its need until the fault lowers its ratio
        tb.supply.enabled = False
        tb.core_regulators.set_mode(retried, MISS_FIRST)
        tb.core_regulators.set_mode(faulted, NEVER)
        trims = [0] * NUM_CORES
        trims[retried] = trims[faulted] = case["trim"]
        await program(tb, core_words(trims, case["dropout"]))
        await commit(tb)
        target = need(dvfs_settings_from(tb.regs), ratio) + case["trim"]

        # Requests seen while the steps run
        requests = set()
        stepping = (1 << retried) | (1 << faulted)
        for _ in range(600):
            word = await tb.read("DVFS_CORE_REQ")
            requests.add(word)
            state = await tb.read("DVFS_STATE")
            if state >> 8 & 0xFF:
                break
        await tb.epochs(2)

        errors = []

        def expect(label, value, wanted):
            if value != wanted:
                errors.append(f"{label}: read 0x{value:08x}, expected 0x{wanted:08x}")

        faulted_cluster = faulted // CORES_PER_CLUSTER
        # The status shows the payload of a core, also of one left uncertain by its timeouts
        expected_codes = list(cores)
        expected_codes[retried] = expected_codes[faulted] = target
        state = await tb.read("DVFS_STATE")
        expect("DVFS_STATE fault", state >> 8 & 0xFF, 1 << faulted_cluster)
        expect("DVFS_CORE_REQ", await tb.read("DVFS_CORE_REQ"), 0)
        expect("DVFS_CORE_UNCERTAIN", await tb.read("DVFS_CORE_UNCERTAIN"), 1 << faulted)
        expect("DVFS_CORE_CAUSE", await tb.read("DVFS_CORE_CAUSE"), stepping)
        codes = await read_core_codes(tb)
        if codes != expected_codes:
            errors.append(f"DVFS_CORE_VCODE {codes}, expected {expected_codes}")
        if not any(word & stepping for word in requests) or any(word & ~stepping for word in requests):
            errors.append(f"DVFS_CORE_REQ read {sorted(requests)} during the steps, only bits "
                          f"{retried} and {faulted} may be set")
        errors += await tb.compare_status(CORE_STATUS)
        self.logger.info("DVFS_CORE_REQ during the steps: "
                         + " ".join(f"0x{word:08x}" for word in sorted(requests)))

        # A fault clear drops the cause of that cluster, and the uncertain core is stepped again
        tb.core_regulators.set_mode(faulted, NORMAL)
        await tb.write("DVFS_FAULT", 1 << faulted_cluster)
        await tb.epochs(3)
        expect("DVFS_STATE fault after the clear", (await tb.read("DVFS_STATE")) >> 8 & 0xFF, 0)
        expect("DVFS_CORE_UNCERTAIN after the clear", await tb.read("DVFS_CORE_UNCERTAIN"), 0)
        expect("DVFS_CORE_CAUSE after the clear", await tb.read("DVFS_CORE_CAUSE"), 1 << retried)
        codes = await read_core_codes(tb)
        if codes != expected_codes:
            errors.append(f"DVFS_CORE_VCODE after the clear {codes}, expected {expected_codes}")
        errors += await tb.compare_status(CORE_STATUS)
        for line in errors[:30]:
            self.logger.error(line)
        assert not errors, f"{len(errors)} core status fields off"


# ============================================================================
# LIMIT_EXCEEDED with cores below their rails
# ============================================================================
IRQ_EXCEEDED       = 1 << IRQ_LIMIT_EXCEEDED
# With L = 5 in an epoch with a power run, the short and long exceeded bits are high from
# cycles 160 and 161 and exceeded_rise pulses in 161 and 162, so the
# LIMIT_EXCEEDED source is first seen in IRQ_STATUS in cycle 162
EXCEEDED_RISE      = 161
# The status of a run epoch is read after both bits have settled and before the next run
EXCEEDED_READ      = 200
# The lower limit sits this many units of 2^-10 under the die power
UNDER_MARGIN       = 64


@test()
class CoreLimitExceededTest(ChbTest):
    """LIMIT_EXCEEDED from averages of the die power with every core at its own code.

    A dropout and trims put the cores well below their rails, so a die power taken with the
    cores at the rail code is far above the one the power model gives (V'_k of the code of
    core k and the leakage at the highest core code). A limit halfway between
    the two must leave both exceeded bits and LIMIT_EXCEEDED clear. A limit under the die
    power then raises LIMIT_EXCEEDED once, seen from cycle 162 of its first run epoch, and
    the bits that stay high raise it no more. The interrupt scoreboard compares the irq pin,
    with only LIMIT_EXCEEDED enabled, and every IRQ_STATUS read.
    """

    WATCHDOG_CYCLES = 40 * 320
    RUNS_BETWEEN = 3
    RUNS_UNDER = 3

    async def body(self, tb):
        case = CASES["exceeded"]
        ratio, dropout = case["ratio"], case["dropout"]
        trims = list(case["trims"]) * NUM_CLUSTERS
        counts = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        counts[:, 0] = case["count"] * (1 + np.arange(NUM_CORES) % 3)
        EventDriver(tb, lambda epoch: counts)
        power = plant_settings(PlantConfig())
        await tb.write("THERMAL_CTRL", THERMAL_SHIFT_0)
        tb.sensors.set_all(case["temperature"])
        await program(tb, {**power.registers(), **op_table_words(), **manual_words(ratio),
                           **core_words(trims, dropout)})
        await commit(tb)
        rails, cores = await settled_cores(tb, [ratio] * NUM_CLUSTERS, trims, dropout)

        # Die power of the model, and the same with every core at its rail code
        sums = power_model.activity(counts, power)
        temperatures = [case["temperature"]] * NUM_CLUSTERS
        model = power_model.power(sums, rails, temperatures, power, core_vcode=cores)
        at_rail = power_model.power(sums, rails, temperatures, power).die
        gap = float(np.log2(at_rail / model.die)) * 1024
        between = loop_settings(limit=(float(np.sqrt(model.die * at_rail)),) * 2)
        under = loop_settings(limit=(model.die * 2.0 ** (-UNDER_MARGIN / 1024),) * 2)

        # Scenario: each limit is further from the die power than the modelled averages can be
        band = max(average_band(between, window) for window in range(2)) + model.die_bound
        assert gap / 2 > band and UNDER_MARGIN > band, (
            f"die power {model.die:.4f} W, {at_rail:.4f} W with the cores at the rail, "
            f"{gap:.0f} units of 2^-10 apart, within twice the average band {band}")
        self.logger.info(f"rails {rails[0]}, cores {cores[:4]}, die power {model.die:.4f} W, "
                         f"{at_rail:.4f} W with the cores at the rail ({gap:.0f} units of 2^-10), "
                         f"limits {between.limit[0]:.4f} W then {under.limit[0]:.4f} W")

        # Both limits halfway, from a run that read the settled codes
        await tb.write("IRQ_ENABLE", IRQ_EXCEEDED)
        await tb.write("IRQ_STATUS", IRQ_EXCEEDED)
        await tb.epochs(1)
        await program(tb, between.registers())
        first = await commit(tb)

        errors = []
        seen = []

        async def status(epoch, label, exceeded, irq):
            await tb.until(tb.clock.cycle_of(epoch, EXCEEDED_READ))
            state = (await tb.read("LIMIT_STATE")) & 0x3
            raised = bool(await tb.read("IRQ_STATUS") & IRQ_EXCEEDED)
            seen.append((epoch, label, state, raised))
            if state != exceeded or raised != irq:
                errors.append(f"run of epoch {epoch} ({label}): LIMIT_STATE.EXCEEDED "
                              f"0b{state:02b}, LIMIT_EXCEEDED {int(raised)}, expected "
                              f"0b{exceeded:02b} and {int(irq)}")

        for epoch in range(first, first + self.RUNS_BETWEEN):
            await status(epoch, "halfway", 0b00, False)

        # Both limits under the die power: one rise, seen from cycle 162 of the first run epoch
        await program(tb, {name: under.registers()[name] for name in ("LIMIT_SHORT", "LIMIT_LONG")})
        low = await commit(tb)
        address = tb.regs.lookup("IRQ_STATUS").address
        for setup, wanted in ((EXCEEDED_RISE, False), (EXCEEDED_RISE + 2, True)):
            word, _ = await tb.apb.read_accepted_in(tb.clock.cycle_of(low, setup + 1), address)
            raised = bool(word & IRQ_EXCEEDED)
            if raised != wanted:
                errors.append(f"IRQ_STATUS read with setup in cycle {setup} of epoch {low}: "
                              f"LIMIT_EXCEEDED {int(raised)}, expected {int(wanted)}")
        await status(low, "under, rise", 0b11, True)
        await tb.write("IRQ_STATUS", IRQ_EXCEEDED)
        for epoch in range(low + 1, low + self.RUNS_UNDER):
            await status(epoch, "under, held", 0b11, False)

        self.logger.info("run epoch, limit, exceeded and LIMIT_EXCEEDED: " + str(seen))
        for line in errors[:30]:
            self.logger.error(line)
        assert not errors, f"{len(errors)} exceeded bits or LIMIT_EXCEEDED reads off"
        assert tb.irq.stages.limit_runs >= self.RUNS_BETWEEN + self.RUNS_UNDER, (
            "the interrupt scoreboard did not model the limit runs")
