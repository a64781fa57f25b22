# ============================================================================
# test_soak.py : whole-block random soak
# ============================================================================

import bisect
import random
import time
import zlib
from dataclasses import dataclass, replace

import cocotb
import numpy as np

from model import lns
from model import power as power_model
from model.limit import LimitModel, LimitState, limit_settings_from
from model.lns import Lns
from model.plant import ACTIVE_CYCLES, BLOCK_CYCLES, INC_MAX, Plant, PlantConfig
from model.power import NUM_CORES, NUM_EVENTS, PowerSettings
from model.regs import IRQ_ALL, IRQ_LIMIT_EXCEEDED
from power_bench import (TARGET_POWER_FINISH, EventDriver, LimitChecker, LimitRun,
                         loop_settings, plant_settings, read_limit)
from tb import (LATE, NEVER, NORMAL, NUM_CLUSTERS, NUM_SENSORS, STUCK, ChbTest, test)
from tb.failures import FailureTally, raise_failures, tally
from tb.ordering import NUM_OP_POINTS, OrderingProbe, need, violation_lines

SEED_SOAK_LIGHT = "soak_light"
SEED_SOAK_STORM = "soak_storm"

COUNT_MAX        = INC_MAX * ACTIVE_CYCLES
IDLE_CODE        = 63
EMERGENCY_TARGET = 2
FIRST_LIMIT_RUN  = 2
REPORT_LINES     = 20

# Bus plan of an epoch, in epoch cycles. A run posts in cycle 304, too late
# for its status to be read ahead of the boundary access, so the status is
# read at the start of the next epoch, before the averages move in cycle 75.
LIMIT_READ_CYCLE  = 1
POWER_READ_CYCLE  = 50
TRAFFIC_END_CYCLE = 300
BOUNDARY_CYCLE    = 319
BOUNDARY_QUEUE    = 317
TRANSFER_CYCLES   = 3

# Thermal thresholds around which the sensors wander
HOT_SET      = 600
HOT_CLEAR    = 570
CRIT_SET     = 690
CRIT_CLEAR   = 660
THERMAL_LOW  = 420
THERMAL_HIGH = 740

FAST_PATH_STATUS = (["MARGIN_STATE", "DROOP_LEVEL_STATE", "DROOP_STRETCH", "THERMAL_STATE",
                     "SENSOR_INVALID"] + [f"MARGIN_LAST_EVENT{n}" for n in range(NUM_CLUSTERS)]
                    + [f"THERMAL_TEMP{n}" for n in range(NUM_SENSORS)])
DVFS_STATUS = ["DVFS_RATIO_LO", "DVFS_RATIO_HI", "DVFS_VCODE_LO", "DVFS_VCODE_HI", "DVFS_STATE"]
COUNTERS = [f"DROOP_COUNT{n}" for n in range(NUM_CLUSTERS)] + ["DVFS_TIMEOUT_COUNT"]
FOLLOW_STATUS = (["DVFS_RATIO_LO", "DVFS_RATIO_HI", "DVFS_STATE", "DVFS_CORE_UNCERTAIN"]
                 + [f"DVFS_CORE_VCODE{n}" for n in range(NUM_CLUSTERS)])
CORES_PER_CLUSTER = NUM_CORES // NUM_CLUSTERS
CORE_MASK         = (1 << CORES_PER_CLUSTER) - 1

# The external output leaves out the limit source (bit 2), whose per-cycle
# exceeded flag no model follows
EXT_OUT_CHOICES = (0x0, 0x1, 0x2, 0x3, 0x8, 0x9, 0xA, 0xB)


@dataclass
class Profile:
    seed: str
    epochs: int
    manual: bool
    margin_gap: tuple
    droop_length: tuple
    thermal_gap: tuple
    ext_gap: tuple
    fault_rate: float
    stuck_episodes: int
    phase_jitter: bool
    idle_gap: tuple


LIGHT = Profile(seed=SEED_SOAK_LIGHT, epochs=300, manual=True, margin_gap=(20, 400),
                droop_length=(1, 120), thermal_gap=(60, 600), ext_gap=(400, 4000),
                fault_rate=0.08, stuck_episodes=1, phase_jitter=False, idle_gap=(4, 40))
STORM = Profile(seed=SEED_SOAK_STORM, epochs=300, manual=False, margin_gap=(2, 60),
                droop_length=(1, 40), thermal_gap=(20, 200), ext_gap=(100, 1200),
                fault_rate=0.2, stuck_episodes=2, phase_jitter=True, idle_gap=(0, 12))


def chosen(profile):
    """The profile at the seed name and epoch count of +soak_seed and +soak_epochs, if given."""
    seed = cocotb.plusargs.get("soak_seed")
    epochs = cocotb.plusargs.get("soak_epochs")
    return replace(profile, seed=str(seed) if seed else profile.seed,
                   epochs=int(epochs) if epochs else profile.epochs)


def seeded(profile, part):
    return random.Random(f"{profile.seed}/{part}")


def voltage_word(vcode, settings: PowerSettings) -> Lns:
    volts = (vcode + settings.volt_offset) * 2.0 ** settings.volt_exponent
    return Lns.from_log2(float(np.log2(volts))) if volts > 0 else lns.ZERO


def split_words(low, high):
    word = low | high << 32
    return [word >> (8 * c) & 0xFF for c in range(NUM_CLUSTERS)]


# ============================================================================
# Epoch record
# ============================================================================
class EpochRecord:
    """Power run inputs, the settings and limit flags of each epoch, and emergency rises.

    Runs as the last checker of a cycle, after every scoreboard has stepped,
    so the model histories already hold the present cycle.
    """

    def __init__(self, tb):
        self.tb = tb
        self.power = {}
        self.limit = {}
        self.vcode = {}
        self.core_vcode = {}
        self.temperature = {}
        self.flags = {}
        self.rises = []
        self.stuck_seen = 0
        self.crossings = dict.fromkeys(("hot_rise", "critical_rise", "invalid_rise"), 0)
        self.ext_changes = 0
        self.previous_ext = 0
        self.previous_emergency = [0] * NUM_CLUSTERS
        tb.clock.checkers.append(self._check)

    def _check(self, cycle):
        tb = self.tb
        clock = tb.clock
        if clock.in_reset or clock.release_cycle is None or cycle < clock.release_cycle:
            self.previous_emergency = [0] * NUM_CLUSTERS
            return

        # Emergency rises at the input register, sensor crossings and the external pin
        fast = tb.fast_path.history[-1][1]
        emergency = fast["emergency"]
        for name in self.crossings:
            self.crossings[name] += fast[name]
        self.ext_changes += fast["ext_active"] != self.previous_ext
        self.previous_ext = fast["ext_active"]
        for cluster in range(NUM_CLUSTERS):
            if emergency[cluster] and not self.previous_emergency[cluster]:
                self.rises.append((cycle, cluster))
        self.previous_emergency = emergency

        # Codes and temperatures as the power run of this epoch read them
        epoch = clock.epoch(cycle)
        if clock.epoch_cycle(cycle) == power_model.LAST_READ:
            reads = tb.irq.stages.reads.run(epoch)
            if reads is not None:
                self.vcode[epoch] = list(reads.vcode)
                self.core_vcode[epoch] = list(reads.core_vcode)
                self.temperature[epoch] = list(reads.temperature)
        if clock.epoch_cycle(cycle) != 0:
            return
        self.power[epoch] = power_model.power_settings_from(tb.regs)
        self.limit[epoch] = limit_settings_from(tb.regs)
        manual = bool(tb.regs.active_field("DVFS_CTRL", "MANUAL_ENABLE"))

        # Limit run inputs sampled in cycle 0
        fast = tb.fast_path.status_at(cycle)
        dvfs_state = tb.dvfs.status_at(cycle)["DVFS_STATE"]
        fault = dvfs_state >> 8 & 0xFF
        self.stuck_seen |= dvfs_state >> 16 & 0xFF
        self.flags[epoch] = dict(hot=[bool(bit) for bit in fast["hot"]],
                                 critical=[bool(bit) for bit in fast["critical"]],
                                 fault=[bool(fault >> c & 1) for c in range(NUM_CLUSTERS)],
                                 ext=bool(fast["ext_active"]), manual=manual)


# ============================================================================
# Activity
# ============================================================================
class Activity:
    """Per-cluster activity that wanders from idle to saturated increments.

    The storm profile closes the plant around the block, so counts follow the
    applied ratio, and overrides chosen clusters with every field at 7.
    """

    def __init__(self, tb, profile):
        self.tb = tb
        self.rng = seeded(profile, "activity")
        self.level = [self.rng.uniform(0.1, 0.6) for _ in range(NUM_CLUSTERS)]
        self.saturated = set()
        self.saturated_epochs = 0
        self.plant = None
        if not profile.manual:
            self.plant = Plant(PlantConfig(), seed=zlib.crc32(profile.seed.encode()))
            self.plant.freeze_thermal = True
        self.driver = EventDriver(tb, self._counts)

    def _counts(self, epoch):
        rng = self.rng
        for cluster in range(NUM_CLUSTERS):
            if rng.random() < 0.1:
                self.level[cluster] = rng.choice((rng.uniform(0.02, 0.15), rng.uniform(0.3, 1.0)))
            else:
                self.level[cluster] = min(1.0, max(0.02, self.level[cluster] + rng.gauss(0, 0.05)))
        if rng.random() < 0.08:
            self.saturated ^= {rng.randrange(NUM_CLUSTERS)}
        if rng.random() < 0.01:
            self.saturated = set(range(NUM_CLUSTERS))

        if self.plant is not None:
            for cluster in range(NUM_CLUSTERS):
                self.plant.set_ratio(cluster, self.tb.plls.ratio[cluster])
                self.plant.set_voltage(cluster, self.tb.regulators.vcode[cluster])
                self.plant.activity[4 * cluster:4 * cluster + 4] = self.level[cluster]
            counts = np.array(self.plant.step()["counts"], dtype=np.int64)
        else:
            spread = np.array([rng.uniform(0.8, 1.0) for _ in range(NUM_CORES)])
            level = np.repeat(self.level, 4) * spread
            mix = np.array([[rng.uniform(0.2, 1.0) for _ in range(NUM_EVENTS)]
                            for _ in range(NUM_CORES)])
            blocks = np.rint(level[:, None] * mix * COUNT_MAX / BLOCK_CYCLES).astype(np.int64)
            counts = blocks * BLOCK_CYCLES
        for cluster in self.saturated:
            counts[4 * cluster:4 * cluster + 4, :] = COUNT_MAX
        self.saturated_epochs += len(self.saturated) == NUM_CLUSTERS
        return counts

    @property
    def counts(self):
        return self.driver.counts


# ============================================================================
# Platform: margins, sensors, external pin, regulators and PLLs
# ============================================================================
class Platform:
    def __init__(self, tb, profile):
        self.tb = tb
        self.profile = profile
        self.margin_rng = seeded(profile, "margin")
        self.thermal_rng = seeded(profile, "thermal")
        self.timing_rng = seeded(profile, "timing")
        self.thresholds = [(10, 30)] * NUM_CLUSTERS
        self.restore = {}
        self.stuck_log = []
        self.episodes = 0
        self.running = True
        epochs = profile.epochs
        self.stuck_epochs = [int(epochs * (index + 1) / (profile.stuck_episodes + 1))
                             for index in range(profile.stuck_episodes)]

        regulators = tb.regulators
        rng = self.timing_rng
        regulators.answer_delay = lambda cluster, payload: (
            4 + ((abs(payload[0] - regulators.vcode[cluster]) * rng.randrange(1, 5)) >> payload[1]))
        tb.plls.answer_delay = lambda cluster, payload: rng.randrange(2, 80)
        core_regulators = tb.core_regulators
        core_rng = seeded(profile, "core timing")
        core_regulators.answer_delay = lambda core, payload: (
            2 + abs(payload[0] - core_regulators.vcode[core]) * core_rng.randrange(1, 4))
        if profile.phase_jitter:
            regulators.phase_rng = seeded(profile, "regulator phase")
            tb.plls.phase_rng = seeded(profile, "pll phase")
            core_regulators.phase_rng = seeded(profile, "core regulator phase")

    # ========================================================================
    # Margin codes
    # ========================================================================
    async def margins(self):
        tb = self.tb
        rng = self.margin_rng
        profile = self.profile
        busy_until = [0] * NUM_CLUSTERS
        while self.running:
            await tb.cycles(rng.randrange(*profile.margin_gap))
            cluster = rng.randrange(NUM_CLUSTERS)
            start = tb.cycle + 2
            if busy_until[cluster] > start:
                continue
            emerg, warn = self.thresholds[cluster]
            kind = rng.random()
            cores = rng.sample(range(4 * cluster, 4 * cluster + 4), rng.randrange(1, 5))
            if kind < 0.35:
                codes = [rng.randrange(0, emerg + 1)]
            elif kind < 0.75:
                codes = [rng.randrange(emerg + 1, warn + 1) if warn > emerg else warn]
            else:
                codes = [rng.randrange(0, warn + 8) for _ in range(rng.randrange(2, 6))]
            cycle = start
            for code in codes:
                length = rng.randrange(*profile.droop_length)
                for core in cores:
                    tb.cores.schedule_margin(cycle, core, min(code, IDLE_CODE))
                cycle += length
            for core in cores:
                calm = rng.choice((IDLE_CODE, rng.randrange(warn + 1, 64)))
                tb.cores.schedule_margin(cycle, core, calm)
            busy_until[cluster] = cycle + 1

    # ========================================================================
    # Thermal codes and the external pin
    # ========================================================================
    async def sensors(self):
        tb = self.tb
        rng = self.thermal_rng
        codes = [rng.randrange(THERMAL_LOW, HOT_SET) for _ in range(NUM_SENSORS)]
        invalid_until = [0] * NUM_SENSORS
        for sensor in range(NUM_SENSORS):
            tb.sensors.set_code(sensor, codes[sensor])
        while self.running:
            await tb.cycles(rng.randrange(*self.profile.thermal_gap))
            sensor = rng.randrange(NUM_SENSORS)
            if tb.cycle < invalid_until[sensor]:
                continue
            choice = rng.random()
            if choice < 0.1:
                length = rng.randrange(2, 120)
                kind = rng.randrange(3)
                if kind == 0:
                    tb.sensors.set_code(sensor, codes[sensor], valid=0)
                else:
                    tb.sensors.set_code(sensor, (0, 1023)[kind - 1])
                invalid_until[sensor] = tb.cycle + length
                tb.sensors.at(tb.cycle + length, lambda s=sensor: tb.sensors.set_code(s, codes[s]))
                continue
            if choice < 0.25:
                edge = rng.choice((HOT_SET, HOT_CLEAR, CRIT_SET, CRIT_CLEAR))
                codes[sensor] = edge + rng.randrange(-3, 4)
            else:
                code = codes[sensor] + rng.randrange(-60, 61)
                codes[sensor] = min(THERMAL_HIGH, max(THERMAL_LOW, code))
            tb.sensors.set_code(sensor, codes[sensor])

    async def external(self):
        tb = self.tb
        rng = self.thermal_rng
        while self.running:
            await tb.cycles(rng.randrange(*self.profile.ext_gap))
            tb.sensors.set_ext_throttle(1 - tb.sensors.ext_throttle)

    # ========================================================================
    # Regulator and PLL episodes, once per epoch
    # ========================================================================
    def stuck_flagged(self, cluster):
        state = self.tb.dvfs.status_at(self.tb.cycle - 1)["DVFS_STATE"]
        return bool(state >> 16 >> cluster & 1)

    def epoch(self, epoch):
        rng = self.timing_rng
        for key, until in list(self.restore.items()):
            if epoch >= until:
                responders, cluster = key
                if responders.mode[cluster] == STUCK:
                    # A stuck acknowledge is held until the cluster is flagged stuck, because
                    # one released inside the drain wait of its request leaves no trace
                    if not self.stuck_flagged(cluster):
                        continue
                    responders.release_stuck(cluster)
                else:
                    responders.set_mode(cluster, NORMAL)
                del self.restore[key]
        if epoch in self.stuck_epochs:
            free = [(responders, cluster) for responders in (self.tb.regulators, self.tb.plls)
                    for cluster in range(NUM_CLUSTERS) if (responders, cluster) not in self.restore]
            responders, cluster = rng.choice(free)
            responders.set_mode(cluster, STUCK)
            self.restore[(responders, cluster)] = epoch + rng.randrange(20, 40)
            self.stuck_log.append((epoch, responders.get_name(), cluster))
        elif rng.random() < self.profile.fault_rate:
            responders = rng.choice((self.tb.regulators, self.tb.plls))
            cluster = rng.randrange(NUM_CLUSTERS)
            if (responders, cluster) not in self.restore:
                if rng.random() < 0.5:
                    responders.set_mode(cluster, NEVER)
                else:
                    responders.set_mode(cluster, LATE, delay=rng.randrange(300, 1500))
                self.restore[(responders, cluster)] = epoch + rng.randrange(2, 8)
                self.episodes += 1


# ============================================================================
# Settings groups
# ============================================================================
# Highest table code, so that the largest trim and dropout stay within code 255
DROPOUT_MAX = 16
VCODE_MAX   = 255 - 7 - DROPOUT_MAX


def random_table(rng, ratios, vcodes=(40, 160)):
    ratio_list = sorted(rng.randrange(ratios[0], ratios[1] + 1) for _ in range(NUM_OP_POINTS))
    vcode_list = sorted(rng.randrange(vcodes[0], vcodes[1] + 1) for _ in range(NUM_OP_POINTS))
    return list(zip(ratio_list, vcode_list))


def table_words(table):
    return {f"OP_POINT{index}": (vcode << 8) | ratio for index, (ratio, vcode) in enumerate(table)}


def core_bank_words(rng):
    """Random trims and a dropout that keep every need + trim + dropout at most 255, and the trims."""
    trims = [rng.randrange(-8, 8) for _ in range(32)]
    words = {f"CORE_TRIM{word}": sum((trims[8 * word + index] & 0xF) << (4 * index) for index in range(8))
             for word in range(4)}
    words["DVFS_DROPOUT"] = rng.randrange(0, DROPOUT_MAX + 1)
    return words, trims


def ratio_words(ratios):
    return {"MANUAL_RATIO_LO": sum(r << (8 * n) for n, r in enumerate(ratios[:4])),
            "MANUAL_RATIO_HI": sum(r << (8 * n) for n, r in enumerate(ratios[4:]))}


def light_power(rng) -> PowerSettings:
    """Heavy weights, so saturated increments saturate the accumulators, in the LNS range."""
    return PowerSettings(
        mantissa=[rng.randrange(10, 16) for _ in range(NUM_EVENTS)],
        shift=[7] * NUM_EVENTS,
        act_exponent=rng.randrange(-20, -16), volt_exponent=-8,
        volt_offset=rng.randrange(64, 200),
        leak_b_coef=rng.randrange(-20, 61), leak_b_shift=rng.randrange(4, 9),
        leak_c_coef=rng.randrange(0, 61), leak_c_shift=rng.randrange(2, 7),
        log_c=Lns.from_log2(rng.uniform(-4.0, 0.0)), leak_a=Lns.from_log2(rng.uniform(-8.0, -2.0)))


class Firmware:
    """Firmware traffic on the one APB master, kept clear of the reserved reads."""

    def __init__(self, tb, profile, registers):
        self.tb = tb
        self.profile = profile
        self.rng = seeded(profile, "firmware")
        self.registers = registers
        self.manual = profile.manual
        self.ratios = (8, 72) if profile.manual else (8, 44)
        self.table = random_table(self.rng, self.ratios)
        self.trims = [0] * NUM_CORES
        self.core_rng = seeded(profile, "core bank")
        self.boundary_commit = False
        self.commit_due = False
        self.table_written = False
        self.following = False
        self.behind = set()
        self.stats = dict.fromkeys((
            "commits", "boundary commits", "boundary writes", "table writes", "ctrl reads",
            "energy pairs", "pops", "status reads", "readbacks", "irq writes", "clears",
            "fast-path writes", "refused", "follow polls", "followed commits"), 0)

    # ========================================================================
    # Checked reads
    # ========================================================================
    async def read_ctrl(self):
        tb = self.tb
        regs = tb.regs
        epoch = tb.epoch()
        commit_writes, table_writes = list(regs.commit_writes), list(regs.table_writes)
        value, error = await tb.apb.read(regs.lookup("CTRL").address)
        setup = tb.apb.last.cycle - 1
        self.stats["ctrl reads"] += 1
        if error:
            self.registers.add("PSLVERR on a read", f"cycle {setup + 1}: PSLVERR reading CTRL")
        # Compared only when no boundary fell between the snapshot and the setup phase
        elif tb.epoch(setup) == epoch:
            expected = (int(any(when is None or when < setup for when in commit_writes))
                        | int(any(when is None or when < setup for when in table_writes)) << 1)
            if value != expected:
                self.registers.add("CTRL differs", f"CTRL read with setup in cycle {setup}: "
                                                   f"0x{value:x}, model 0x{expected:x}")
        return value

    async def status(self, names):
        """Read status registers, compare them with the models and return the words read.

        The interrupt scoreboard compares every read of IRQ_STATUS and LNS_STATUS
        itself, so those two are only read here.
        """
        tb = self.tb
        self.stats["status reads"] += len(names)
        values = {}
        for name in names:
            if name in ("IRQ_STATUS", "LNS_STATUS"):
                values[name] = await tb.read(name)
                continue
            for board, kind, detail in await tb.status_differences([name], values):
                board.fail(kind, detail)
        return values

    async def readback(self):
        tb = self.tb
        register = self.rng.choice([reg for reg in tb.regs if reg.access in ("RW", "RWS")])
        value, error = await tb.apb.read(register.address)
        expected = tb.regs.expected_read(register.address)
        self.stats["readbacks"] += 1
        if error or value != expected:
            self.registers.add("readback differs", f"{register.name} read 0x{value:08x} (PSLVERR "
                                                   f"{int(error)}), programmed 0x{expected:08x}")

    async def timestamp(self):
        tb = self.tb
        value = await tb.read("TIMESTAMP")
        expected = (tb.apb.last.cycle - 1 - tb.clock.release_cycle) & 0xFFFF_FFFF
        if value != expected:
            self.registers.add("TIMESTAMP differs", f"read in cycle {tb.apb.last.cycle}: {value}, "
                                                    f"expected {expected}")
        if await tb.read("ID") != tb.regs.lookup("ID").reset:
            self.registers.add("ID differs", f"read in cycle {tb.apb.last.cycle}")

    # ========================================================================
    # Fast-path settings, one copy, seen from the next cycle
    # ========================================================================
    async def fast_path(self, platform=None, cluster=None):
        rng = self.rng
        choice = rng.randrange(8) if cluster is None else 0
        if choice == 0:
            cluster = rng.randrange(NUM_CLUSTERS) if cluster is None else cluster
            emerg = rng.randrange(6, 16)
            warn = rng.randrange(emerg + 4, emerg + 24)
            if platform is not None:
                platform.thresholds[cluster] = (emerg, warn)
            await self.tb.write(f"MARGIN_THRESHOLD{cluster}", (emerg << 8) | warn)
        elif choice == 1:
            await self.tb.write("MARGIN_DEBOUNCE", rng.randrange(0, 7))
        elif choice == 2:
            await self.tb.write("DROOP_LEVEL", (rng.randrange(2, 7) << 8) | (rng.randrange(3, 7) << 4)
                                | rng.randrange(1, 6))
        elif choice == 3:
            await self.tb.write("DROOP_TIMING", (rng.randrange(0, 12) << 16) | rng.randrange(0, 40))
        elif choice == 4:
            await self.tb.write("DROOP_SLOT", rng.randrange(0, 7))
        elif choice == 5:
            await self.tb.write("THERMAL_CTRL", (rng.randrange(0, 7) << 16)
                                | (rng.choice(EXT_OUT_CHOICES) << 8)
                                | (int(rng.random() < 0.7) << 4) | rng.randrange(0, 4))
        elif choice == 6:
            clear = HOT_CLEAR + rng.randrange(-10, 10)
            await self.tb.write("THERMAL_HOT", (clear << 16) | (HOT_SET + rng.randrange(-10, 10)))
        else:
            clear = CRIT_CLEAR + rng.randrange(-10, 10)
            await self.tb.write("THERMAL_CRIT", (clear << 16) | (CRIT_SET + rng.randrange(-10, 10)))
        self.stats["fast-path writes"] += 1

    # ========================================================================
    # Computation settings
    # ========================================================================
    def limit_group(self):
        rng = self.rng
        # Manual mode only clamps the log frequencies, so the floor moves to lift them again
        if self.manual:
            long, caps, floors = rng.uniform(5.0, 200.0), (10, 24), (8, 18)
        else:
            long, caps, floors = rng.uniform(40.0, 240.0), (20, 32), (10, 11)
        settings = loop_settings(
            limit=(long * rng.uniform(1.0, 1.2), long),
            alpha=(rng.choice((1 / 2, 1 / 4)), rng.choice((1 / 16, 1 / 32, 1 / 64))),
            current_max=rng.choice((1000.0, rng.uniform(5.0, 40.0))),
            weight=tuple(rng.uniform(0.05, 0.3) for _ in range(NUM_CLUSTERS)),
            ratio_hot=rng.randrange(*caps), ratio_ext=rng.randrange(*caps),
            ratio_safe=rng.randrange(10, 20), ratio_min=rng.randrange(*floors),
            gain_coef=rng.randrange(8, 40), gain_shift=rng.randrange(6, 9),
            enable=rng.random() > 0.15)
        return settings.registers()

    def dvfs_group(self):
        rng = self.rng
        words = {
            "DVFS_TIMEOUT": (rng.randrange(20, 120) << 16) | rng.randrange(20, 120),
            "DVFS_DRAIN": rng.randrange(10, 80),
            "DVFS_CAP_RATIO": (rng.randrange(12, 31) << 16) | (rng.randrange(12, 31) << 8)
                              | rng.randrange(8, 14),
            "DVFS_CTRL": (rng.randrange(3) << 4) | int(self.manual),
        }
        if self.manual:
            words.update(ratio_words([rng.randrange(*self.ratios) for _ in range(NUM_CLUSTERS)]))
        return words

    def power_group(self):
        if self.manual:
            return light_power(self.rng).registers()
        return plant_settings(PlantConfig()).registers()

    def first_groups(self):
        words = {}
        for group in (self.power_group(), self.limit_group(), self.dvfs_group()):
            words.update(group)
        words["LIMIT_CTRL"] = 1
        return words

    async def write_group(self, words):
        for name, value in words.items():
            if await self.tb.write(name, value):
                self.registers.add("PSLVERR on a write", f"writing {name} in cycle "
                                                         f"{self.tb.apb.last.cycle}")

    async def commit(self):
        """COMMIT now, or in the next boundary cycle."""
        if self.rng.random() < 0.3:
            self.boundary_commit = True
        else:
            await self.tb.write("CTRL", 1)
            self.committed()
            self.stats["commits"] += 1
            self.commit_due = False

    def committed(self):
        """A COMMIT write that finds table-bank writes makes a table commit, which the cores follow."""
        if self.table_written:
            self.following = True
            self.behind = set(range(NUM_CLUSTERS))
            self.table_written = False

    async def follow_check(self):
        """Clear `following` once the cores have followed the last table commit.

        A cluster has followed when every core is certain and at or above its
        need plus trim at the applied ratio in that bank. A faulted cluster
        cannot follow, so it is waited for only once its fault is cleared.
        """
        values = await self.status(FOLLOW_STATUS)
        self.stats["follow polls"] += 1
        ratios = split_words(values["DVFS_RATIO_LO"], values["DVFS_RATIO_HI"])
        faults = values["DVFS_STATE"] >> 8 & 0xFF
        uncertain = values["DVFS_CORE_UNCERTAIN"]
        for cluster in sorted(self.behind):
            codes = values[f"DVFS_CORE_VCODE{cluster}"]
            wanted = [min(255, need(self.table, ratios[cluster]) + self.trims[core])
                      for core in range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))]
            if not uncertain >> (CORES_PER_CLUSTER * cluster) & CORE_MASK and all(
                    (codes >> (8 * index) & 0xFF) >= code for index, code in enumerate(wanted)):
                self.behind.discard(cluster)
        if all(faults >> cluster & 1 for cluster in self.behind):
            self.following = False
            self.stats["followed commits"] += 1

    async def main_group(self):
        if self.boundary_commit or await self.read_ctrl() & 1:
            return
        choice = self.rng.random()
        if choice < 0.4:
            words = self.dvfs_group()
        elif choice < 0.75:
            words = self.limit_group()
        else:
            words = self.power_group()
        keys = self.rng.sample(sorted(words), self.rng.randrange(1, len(words) + 1))
        await self.write_group({key: words[key] for key in keys})
        await self.commit()

    async def table_group(self):
        if self.boundary_commit or await self.read_ctrl() & 2:
            return

        # A table commit written before the cores have followed the last one can hold back
        # the core step that raises them, so the cores would run below their need
        if self.following:
            await self.follow_check()
            return
        rng = self.rng
        if rng.random() < 0.5:
            running = self.tb.plls.ratio[rng.randrange(NUM_CLUSTERS)]
            first = next((index for index, (ratio, _) in enumerate(self.table[:-1])
                          if ratio >= running), NUM_OP_POINTS - 1)
            step = rng.randrange(4, 30)
            self.table = [(ratio, min(vcode + step, VCODE_MAX)) if index >= first else (ratio, vcode)
                          for index, (ratio, vcode) in enumerate(self.table)]
        else:
            self.table = random_table(rng, self.ratios)
        await self.write_group(table_words(self.table))
        if self.core_rng.random() < 0.5:
            words, self.trims = core_bank_words(self.core_rng)
            await self.write_group(words)
        self.table_written = True
        self.stats["table writes"] += 1
        await self.commit()

    async def boundary(self):
        """The access in the boundary cycle, if one is due."""
        tb = self.tb
        rng = self.rng
        cycle = tb.clock.cycle_of(tb.epoch(), BOUNDARY_CYCLE)
        if self.boundary_commit:
            await tb.until(cycle - 3)
            await tb.apb.write_accepted_in(cycle, tb.regs.lookup("CTRL").address, 1)
            tb.regs.apb_write(tb.apb.last.addr, 1, 0xF, tb.apb.last.cycle)
            self.committed()
            self.boundary_commit = False
            self.commit_due = False
            self.stats["boundary commits"] += 1
        elif rng.random() < 0.06:
            if rng.random() < 0.5 and not tb.regs.table_pending_in(tb.cycle) and not self.following:
                index = rng.randrange(NUM_OP_POINTS)
                ratio, vcode = self.table[index]
                low = self.table[index - 1][1] if index else 0
                high = self.table[index + 1][1] if index + 1 < NUM_OP_POINTS else 255
                self.table[index] = (ratio, rng.randrange(low, high + 1))
                name = f"OP_POINT{index}"
                value = (self.table[index][1] << 8) | ratio
                self.table_written = True
            else:
                name, value = rng.choice(sorted(self.dvfs_group().items()))
            address = tb.regs.lookup(name).address
            await tb.until(cycle - 3)
            await tb.apb.write_accepted_in(cycle, address, value)
            tb.regs.apb_write(address, value, 0xF, tb.apb.last.cycle)
            self.commit_due = True
            self.stats["boundary writes"] += 1

    # ========================================================================
    # Telemetry, interrupts, counters and clears
    # ========================================================================
    async def energy(self):
        tb = self.tb
        cluster = self.rng.randrange(NUM_CLUSTERS)
        await tb.read(f"ENERGY_LO{cluster}")
        if self.rng.random() < 0.15:
            cluster = self.rng.randrange(NUM_CLUSTERS)
            await tb.read(f"ENERGY_LO{cluster}")
        await tb.read(f"ENERGY_HI{cluster}")
        self.stats["energy pairs"] += 1

    async def droop_log(self):
        tb = self.tb
        rng = self.rng
        choice = rng.random()
        if choice < 0.55:
            for _ in range(rng.randrange(1, 6)):
                await tb.read("DROOP_LOG_POP")
                self.stats["pops"] += 1
        elif choice < 0.75:
            await tb.read("DROOP_LOG_COUNT")
        elif choice < 0.88:
            if rng.random() < 0.5:
                await tb.read("DROOP_LOG_DROPS")
            else:
                await tb.write("DROOP_LOG_DROPS", 0)
        else:
            await tb.write("DROOP_LOG_LEVEL", rng.choice((0, 1, 4, 8, 16, 24, 31, 32, 40, 63)))

    async def interrupts(self):
        tb = self.tb
        rng = self.rng
        choice = rng.random()
        if choice < 0.3:
            # LIMIT_EXCEEDED is enabled more often, because the closed loop raises it
            enable = rng.getrandbits(14)
            if rng.random() < 0.2:
                enable |= 1 << IRQ_LIMIT_EXCEEDED
            await tb.write("IRQ_ENABLE", enable)
        elif choice < 0.65:
            await tb.write("IRQ_STATUS", rng.getrandbits(14))
        else:
            await self.status(["IRQ_STATUS", "IRQ_ENABLE"])
        self.stats["irq writes"] += choice < 0.65

    async def counters(self):
        tb = self.tb
        rng = self.rng
        if rng.random() < 0.1:
            for name in ("POWER_OVERRUN_COUNT", "LIMIT_OVERRUN_COUNT"):
                value = await tb.read(name)
                if value:
                    self.registers.add("overrun counter not zero",
                                       f"{name} reads {value}, neither stage can overrun")
        elif rng.random() < 0.6:
            await self.status(rng.sample(COUNTERS, rng.randrange(1, 4)))
        else:
            await tb.write(rng.choice(COUNTERS), rng.getrandbits(32))

    async def status_reads(self):
        names = FAST_PATH_STATUS + DVFS_STATUS
        await self.status(self.rng.sample(names, self.rng.randrange(1, 5)))

    async def clears(self):
        tb = self.tb
        rng = self.rng
        if rng.random() < 0.5:
            await tb.write("SENSOR_INVALID", rng.getrandbits(8) | 1 << rng.randrange(8))
        else:
            # A cleared cluster that has not followed the last table commit does so now
            clear = rng.choice((0xFF, 1 << rng.randrange(8)))
            await tb.write("DVFS_FAULT", clear)
            if any(clear >> cluster & 1 for cluster in self.behind):
                self.following = True
        self.stats["clears"] += 1

    async def refused(self):
        """A partial-strobe write, a write of a read-only register or an undefined offset."""
        tb = self.tb
        regs = tb.regs
        rng = self.rng
        choice = rng.randrange(3)
        if choice == 0:
            register = rng.choice([reg for reg in regs if reg.writable])
            address, strobe = register.address, rng.choice((0x0, 0x1, 0x3, 0x7, 0xE))
        elif choice == 1:
            address, strobe = rng.choice([reg for reg in regs if not reg.writable]).address, 0xF
        else:
            address = rng.choice([offset for offset in range(0, 0x1000, 4) if not regs.defined(offset)])
            address |= rng.choice((0, 0, 1, 2, 3))
            strobe = 0xF
        if choice < 2 or rng.random() < 0.5:
            error = await tb.apb.write(address, rng.getrandbits(32), strobe)
            expected = regs.apb_write(address, tb.apb.last.wdata, strobe, tb.apb.last.cycle)
        else:
            value, error = await tb.apb.read(address)
            expected = regs.read_error(address)
            if expected and value:
                self.registers.add("undefined offset read returned data",
                                   f"read of 0x{address:03x} returned 0x{value:08x}")
        self.stats["refused"] += 1
        if error != expected:
            self.registers.add("PSLVERR differs", f"transfer at 0x{address:03x} strobe 0x{strobe:x}: "
                                                  f"PSLVERR {int(error)}, expected {int(expected)}")

    async def commit_joined(self):
        """COMMIT for a write left by the boundary cycle."""
        if self.commit_due and not self.boundary_commit:
            await self.commit()

    # ========================================================================
    # Scheduler
    # ========================================================================
    def actions(self, platform):
        return (
            (0.12, 1, lambda: self.fast_path(platform)),
            (0.07, 26, self.main_group),
            (0.04, 19, self.table_group),
            (0.12, 3, self.energy),
            (0.14, 5, self.droop_log),
            (0.10, 1, self.interrupts),
            (0.07, 3, self.counters),
            (0.12, 4, self.status_reads),
            (0.06, 1, self.readback),
            (0.05, 2, self.timestamp),
            (0.04, 1, self.clears),
            (0.02, 1, self.refused),
            (0.05, 2, self.commit_joined),
        )

    async def until(self, deadline, platform):
        """Random traffic up to `deadline`, then idle until it."""
        tb = self.tb
        rng = self.rng
        actions = self.actions(platform)
        while True:
            room = deadline - tb.cycle
            if room <= TRANSFER_CYCLES + 2:
                break
            choice = rng.random()
            for weight, transfers, action in actions:
                if choice < weight:
                    # One transfer of headroom covers the CTRL read ahead of a group
                    if (transfers + 1) * TRANSFER_CYCLES + 2 < room:
                        await action()
                    break
                choice -= weight
            gap = rng.randrange(*self.profile.idle_gap)
            if tb.cycle + gap >= deadline:
                break
            if gap:
                await tb.cycles(gap)
        if tb.cycle < deadline:
            await tb.until(deadline)


# ============================================================================
# Power and limit checks
# ============================================================================
class EpochChecker:
    """Published powers and every limit run against the models."""

    def __init__(self, tb, record, activity, log):
        self.tb = tb
        self.record = record
        self.activity = activity
        self.log = log
        self.power_failures = FailureTally("power")
        self.limit_failures = FailureTally("limit")
        self.runs = 0
        self.power_epochs = 0
        self.holds = 0
        self.cap_ties = 0
        self.split_runs = set()
        self.loaded = False
        self.previous = None
        self.powers = None
        self.finish = []
        self.power_finish = []
        self.late_reads = 0
        self.read_end = 0

    async def power_phase(self, epoch):
        tb = self.tb
        words = [await tb.read(f"CLUSTER_POWER{c}") for c in range(NUM_CLUSTERS)]
        die = await tb.read("DIE_POWER")
        state = await tb.read("POWER_STATE")
        if tb.epoch() != epoch:
            self.power_failures.add("readout crossed a boundary", f"epoch {epoch}")
            self.powers = None
            return
        self.powers = (epoch, Lns.unpack(die), [Lns.unpack(word) for word in words])
        self.power_finish.append(state & 0x1FF)
        if state >> 16 & 1 or (state & 0x1FF) > TARGET_POWER_FINISH:
            self.power_failures.add("POWER_STATE shows an overrun or a late finish",
                                    f"epoch {epoch}: POWER_STATE 0x{state:08x}")

        # Window two epochs back, run in the epoch before this one
        window, run = epoch - 2, epoch - 1
        record = self.record
        if window not in self.activity.counts or window not in record.power or run not in record.vcode:
            return
        sums = power_model.activity(self.activity.counts[window], record.power[window])
        model = power_model.power(sums, record.vcode[run], record.temperature[run], record.power[run],
                                  record.power[window], core_vcode=record.core_vcode[run])
        checks = [(f"CLUSTER_POWER{c}", words[c], model.cluster[c], model.cluster_bound[c])
                  for c in range(NUM_CLUSTERS)] + [("DIE_POWER", die, model.die, model.die_bound)]
        for name, word, value, bound in checks:
            error = power_model.ulp_error(word, value)
            if error > bound:
                self.power_failures.add("power word outside its bound",
                                        f"window {window} {name}: read 0x{word:05x} "
                                        f"({Lns.unpack(word).value():.6g} W), model {value:.6g} W, "
                                        f"{error:.2f} ulp over {bound}")
        self.power_epochs += 1

    async def limit_phase(self, epoch):
        tb = self.tb
        start = tb.cycle
        readout = await read_limit(tb)
        self.late_reads += start > tb.clock.cycle_of(epoch + 1, LIMIT_READ_CYCLE)
        self.read_end = max(self.read_end, tb.epoch_cycle())
        self.finish.append(readout.finish_cycle)
        settings = self.record.limit.get(epoch)
        previous = self.previous
        follows = (previous is not None and previous.epoch == epoch and self.powers is not None
                   and self.powers[0] == epoch and epoch - 1 in self.record.vcode)
        self.previous = readout
        if settings is None:
            return

        # The first power run publishes at the end of epoch 1, so no limit run starts before epoch 2
        loaded = self.loaded
        running = settings.enable and epoch >= FIRST_LIMIT_RUN
        if not settings.enable:
            self.loaded = False
        elif running:
            self.loaded = True
        if not follows:
            return
        if not running:
            self.holds += 1
            if readout.average != previous.average or readout.log_f != previous.log_f:
                self.limit_failures.add("state moved without a run", f"epoch {epoch}")
            return

        if readout.overrun:
            self.limit_failures.add("LIMIT_STATE shows an overrun", f"epoch {epoch}")
        if readout.epoch != epoch + 1:
            self.limit_failures.add("status read in another epoch",
                                    f"epoch {epoch}: read in epoch {readout.epoch}, not in the "
                                    f"epoch after the run")
            return
        state = LimitState(average=list(previous.average), log_f=list(previous.log_f),
                           loaded=loaded)
        _, die, cluster = self.powers
        power_settings = self.record.power[epoch - 1]
        log_v = [voltage_word(code, power_settings) for code in self.record.vcode[epoch - 1]]
        flags = self.record.flags[epoch]
        result = LimitModel(settings, state).step(die, cluster, log_v, **flags)
        LimitChecker.compare(self, LimitRun(epoch, result, die, cluster, log_v, settings, previous,
                                            flags), readout)

    def record_run(self, epoch, problems):
        for kind, problem in problems:
            self.limit_failures.add(kind, f"run of epoch {epoch}: {problem}")


# ============================================================================
# Soak
# ============================================================================
def value_at(log, cycles, cycle, initial):
    index = bisect.bisect_right(cycles, cycle) - 1
    return log[index][1] if index >= 0 else initial


def emergency_latencies(tb, rises, limit=8):
    """Cycles from each emergency rise at the input register to code 7 and stretch."""
    throttle, stretch = tb.ports.throttle_log, tb.ports.stretch_log
    throttle_cycles = [cycle for cycle, _ in throttle]
    stretch_cycles = [cycle for cycle, _ in stretch]
    latencies = []
    for rise, cluster in rises:
        found = None
        for cycle in range(rise, rise + limit):
            codes = value_at(throttle, throttle_cycles, cycle, [0] * NUM_CORES)
            bits = value_at(stretch, stretch_cycles, cycle, 0)
            if all(code == 7 for code in codes[4 * cluster:4 * cluster + 4]) and bits >> cluster & 1:
                found = cycle - rise
                break
        latencies.append(found)
    return latencies


async def soak(test, tb, profile):
    registers = FailureTally("registers")
    began = time.time()

    # Port monitors and the epoch record follow the design from reset
    probe = OrderingProbe(tb.dut)
    probe.attach(tb.clock)
    record = EpochRecord(tb)
    await tb.reset()
    for board in (tb.fast_path, tb.release, tb.telemetry, tb.irq):
        board.start()
    # Targets chosen by the limit controller are beyond the DVFS model, so with
    # the controller in charge the model takes each new request from the ports
    # and follows the waits, retries, faults and status from there. The ordering
    # monitor judges the new requests.
    tb.dvfs.start(compare_model=True, follow=not profile.manual)

    activity = Activity(tb, profile)
    platform = Platform(tb, profile)
    firmware = Firmware(tb, profile, registers)
    checker = EpochChecker(tb, record, activity, test.logger)

    # Settings before traffic
    for cluster in range(NUM_CLUSTERS):
        await firmware.fast_path(platform, cluster)
    await tb.write("THERMAL_HOT", (HOT_CLEAR << 16) | HOT_SET)
    await tb.write("THERMAL_CRIT", (CRIT_CLEAR << 16) | CRIT_SET)
    await tb.write("THERMAL_CTRL", (4 << 16) | (0x9 << 8) | (1 << 4) | 2)
    await tb.write("DROOP_LEVEL", (4 << 8) | (5 << 4) | 3)
    await tb.write("DROOP_TIMING", (3 << 16) | 8)
    await tb.write("DROOP_SLOT", 2)
    await tb.write("IRQ_ENABLE", IRQ_ALL)
    await firmware.write_group(table_words(firmware.table))
    firmware.table_written = True
    await firmware.write_group(firmware.first_groups())
    await tb.write("CTRL", 1)
    firmware.committed()

    tasks = [cocotb.start_soon(platform.margins()), cocotb.start_soon(platform.sensors()),
             cocotb.start_soon(platform.external())]

    # Epoch loop: limit status of the previous run, powers, traffic and boundary access
    end = tb.epoch() + profile.epochs
    posted = None
    while tb.epoch() < end:
        epoch = tb.epoch()
        platform.epoch(epoch)
        cycle_of = tb.clock.cycle_of
        if posted is not None:
            await checker.limit_phase(posted)
            posted = None
        if tb.epoch() == epoch and tb.epoch_cycle() < POWER_READ_CYCLE:
            await firmware.until(cycle_of(epoch, POWER_READ_CYCLE), platform)
            await checker.power_phase(epoch)
        await firmware.until(cycle_of(epoch, TRAFFIC_END_CYCLE), platform)
        posted = epoch
        if tb.epoch() == epoch and tb.cycle < cycle_of(epoch, BOUNDARY_QUEUE - 2):
            await firmware.boundary()
        if tb.epoch() == epoch:
            await tb.until(cycle_of(epoch + 1, 0))
        if epoch % 50 == 0:
            test.logger.info(f"epoch {epoch}: ratios {list(tb.plls.ratio)}, codes "
                             f"{list(tb.regulators.vcode)}, {time.time() - began:.0f} s")
    if posted is not None:
        await checker.limit_phase(posted)

    platform.running = False
    for task in tasks:
        task.cancel()
    await tb.cycles(400)

    # Results
    latencies = emergency_latencies(tb, record.rises)
    late = [(rise, latency) for rise, latency in zip(record.rises, latencies)
            if latency is None or latency > EMERGENCY_TARGET]
    worst = max((latency for latency in latencies if latency is not None), default=None)
    monitor = probe.monitor
    model = tb.telemetry.model
    test.logger.info(f"{profile.seed}: {profile.epochs} epochs in {time.time() - began:.0f} s")
    test.logger.info(f"emergency rises {len(record.rises)}, worst latency {worst} cycles "
                     f"(target {EMERGENCY_TARGET})")
    test.logger.info(f"DVFS requests {monitor.requests}, timeouts {monitor.timeouts}, table commits "
                     f"{monitor.table_commits}, held boundaries {monitor.held_boundaries}, "
                     f"faults {len(tb.dvfs.model.faults)}, late or silent episodes {platform.episodes}, "
                     f"stuck episodes {platform.stuck_log}, "
                     f"adopted requests {tb.dvfs.adopted}")
    test.logger.info(f"power epochs checked {checker.power_epochs}, limit runs checked {checker.runs}, "
                     f"epochs without a run {checker.holds}, cap tests within the ADD error "
                     f"{checker.cap_ties}, runs within the split bounds only "
                     f"{sorted(checker.split_runs)}, "
                     f"max power finish {max(checker.power_finish, default=None)}, max limit finish "
                     f"{max(checker.finish, default=None)}, late limit reads {checker.late_reads}, "
                     f"last limit read done in cycle {checker.read_end}")
    test.logger.info(f"droop events ended {model.ended}, logged {model.logged}, lost {model.lost}, "
                     f"energy pairs checked {len(tb.telemetry.energy_checks)}, "
                     f"saturated epochs {activity.saturated_epochs}")
    test.logger.info(f"sensor rises {record.crossings}, external throttle changes "
                     f"{record.ext_changes}")
    test.logger.info(f"firmware {firmware.stats}")

    # Every checker is reported, the supply check too, one line per failure kind
    own = [registers, checker.power_failures, checker.limit_failures]
    for line in [line for part in own for line in part.details][:REPORT_LINES]:
        test.logger.error(line)
    for violation in monitor.violations[:REPORT_LINES]:
        test.logger.error(str(violation))
    failures = []
    for board in tb.boards:
        failures += board.check_report()
    failures += violation_lines(monitor.violations)
    failures += tally("latency", (
        (f"emergency response over {EMERGENCY_TARGET} cycles",
         f"cluster {cluster} rising in cycle {cycle}, "
         + ("no response" if latency is None else f"{latency} cycles"))
        for (cycle, cluster), latency in late)).lines()
    for part in own:
        failures += part.lines()

    # The run must have reached what it claims to cover
    reached = {
        "emergency rises": len(record.rises) > 20,
        "DVFS timeouts": monitor.timeouts > 0,
        "DVFS faults": len(tb.dvfs.model.faults) > 0,
        "stuck acknowledges": record.stuck_seen != 0,
        "hot, critical and invalid rises": min(record.crossings.values()) > 0,
        "external throttle changes": record.ext_changes > 2,
        "table commits": monitor.table_commits > 2,
        "table commits followed": firmware.stats["followed commits"] > 2,
        "boundary commits": firmware.stats["boundary commits"] > 0,
        "droop log entries popped": any(count for _, _, count in tb.telemetry.pops),
        "energy pairs": len(tb.telemetry.energy_checks) > 10,
        "power epochs": checker.power_epochs > profile.epochs // 2,
        "limit runs": checker.runs > profile.epochs // 3,
    }
    missing = [name for name, done in reached.items() if not done]
    if missing:
        failures.append(f"soak: goal not reached: {', '.join(missing)}")
    raise_failures(failures)


@test()
class SoakLight(ChbTest):
    """Manual ratios with the DVFS model in step, light droops and slow sensors."""

    PROFILE = chosen(LIGHT)
    WATCHDOG_CYCLES = (PROFILE.epochs + 40) * 320

    async def body(self, tb):
        await soak(self, tb, self.PROFILE)


@test()
class SoakStorm(ChbTest):
    """Limit controller in charge, droop storms, sensor crossings and failing platforms."""

    PROFILE = chosen(STORM)
    WATCHDOG_CYCLES = (PROFILE.epochs + 40) * 320

    async def body(self, tb):
        await soak(self, tb, self.PROFILE)
