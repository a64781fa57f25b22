# ============================================================================
# power_bench.py : event drive, plant hookup and power readout
# ============================================================================

import json
from dataclasses import dataclass

import numpy as np

from model import lns
from model.dvfs import dvfs_settings_from, need
from model.limit import (LimitModel, LimitResult, LimitSettings, LimitState, log_f_bounds,
                         positive)
from model.lns import EXT_ULP, ULP, Lns
from model.plant import ACTIVE_CYCLES, BLOCK_CYCLES, Plant, PlantConfig
from model.power import (CORE_READ, CORES_PER_CLUSTER, LAST_REQUEST, NUM_CLUSTERS, RAIL_READ,
                         TEMPERATURE_READ, PowerSettings)
from tb import EPOCH_CYCLES

TARGET_POWER_FINISH      = 200
TARGET_LIMIT_FINISH      = 319
TARGET_SETTLE_EPOCHS     = 200
TARGET_SHORT_OVER_EPOCHS = 20
SETTLE_BAND              = 0.02
SHORT_OVER_BAND          = 0.05
LNS_LATENCY              = 5
ALOG_LATENCY             = 2
POWER_FINISH_CYCLE       = LAST_REQUEST + LNS_LATENCY

# Limit items wait for the power requests, so item 75 is accepted in cycle
# 295 and its antilog request presented L cycles after 296. The averages of
# the next run are the first status to move, from item 13 in cycle 70.
LIMIT_POST_CYCLE     = 296 + LNS_LATENCY + ALOG_LATENCY
LIMIT_AVERAGE_CYCLE  = 70 + LNS_LATENCY

# One extended ADD is within 16 units of 2^-16 of the exact sum
EXTENDED_ADD_ERROR = 16 * EXT_ULP


# ============================================================================
# Event increments by epoch
# ============================================================================
class EventDriver:
    """Drives each epoch's event counts as increments in epoch cycles 0 to 255.

    `counts_for(epoch)` is called once, in cycle 0 of the epoch, and returns
    the counts [core][event] to present in that epoch.
    """

    def __init__(self, tb, counts_for):
        self.tb = tb
        self.counts_for = counts_for
        self.counts = {}
        self._blocks = None
        self._epoch = None
        tb.cores.set_event_source(self._source)

    def _source(self, cycle):
        clock = self.tb.clock
        if clock.in_reset or clock.release_cycle is None or cycle < clock.release_cycle:
            return 0
        epoch = clock.epoch(cycle)
        epoch_cycle = clock.epoch_cycle(cycle)
        if epoch != self._epoch:
            counts = np.asarray(self.counts_for(epoch), dtype=np.int64)
            self.counts[epoch] = counts
            self._blocks = Plant.increment_blocks(counts)
            self._epoch = epoch
        if epoch_cycle >= ACTIVE_CYCLES:
            return 0
        return self._blocks[epoch_cycle // BLOCK_CYCLES]


class PlantDriver(EventDriver):
    """Closes the plant around the block through the responders and sensors."""

    def __init__(self, tb, plant: Plant):
        self.plant = plant
        self.results = {}
        super().__init__(tb, self._plant_epoch)
        regulators = tb.regulators
        regulators.answer_delay = lambda cluster, payload: plant.regulator_cycles(
            regulators.vcode[cluster], payload[0], payload[1])
        tb.plls.delay = [plant.config.lock_cycles] * NUM_CLUSTERS

    def _plant_epoch(self, epoch):
        plant = self.plant
        for c in range(NUM_CLUSTERS):
            plant.set_ratio(c, self.tb.plls.ratio[c])
            plant.set_voltage(c, self.tb.regulators.vcode[c])
        plant.core_vcode = list(self.tb.core_regulators.vcode)
        result = plant.step()
        result["rail_vcode"] = list(self.tb.regulators.vcode)
        result["core_vcode"] = list(plant.core_vcode)
        self.results[epoch] = result
        for c in range(NUM_CLUSTERS):
            self.tb.sensors.set_code(c, result["thermal_codes"][c])
        return result["counts"]


# ============================================================================
# Run inputs around their read cycles
# ============================================================================
RAILS, CORES, TEMPERATURES = range(3)
READ_CYCLES = (RAIL_READ, CORE_READ, TEMPERATURE_READ)
INPUT_NAMES = ("rail", "core", "temperature")


class InputTrace:
    """Codes and temperatures at the power sequencer in every cycle, for scenario checks."""

    def __init__(self, tb):
        self.tb = tb
        self.values = {}
        tb.clock.checkers.append(self._sample)

    def _sample(self, cycle):
        clock = self.tb.clock
        if clock.in_reset or clock.release_cycle is None or cycle < clock.release_cycle:
            return
        self.values[cycle] = self.tb.irq.stages.reads.present()

    def at(self, epoch, epoch_cycle):
        return self.values[self.tb.clock.cycle_of(epoch, epoch_cycle)]

    def changes(self, epoch, kind, index):
        """Epoch cycles of `epoch` in which an input differs from the cycle before."""
        start = self.tb.clock.cycle_of(epoch, 0)
        return [cycle - start for cycle in range(start, start + EPOCH_CYCLES)
                if cycle - 1 in self.values and cycle in self.values
                and self.values[cycle][kind][index] != self.values[cycle - 1][kind][index]]

    def around_reads(self, epoch, kind, span):
        """Inputs of one kind that change after the boundary up to their read cycle, and those
        that change in the `span` cycles after it, as (index, change cycle) lists."""
        before, after = [], []
        for index, read in enumerate(READ_CYCLES[kind]):
            for cycle in self.changes(epoch, kind, index):
                if 0 < cycle <= read:
                    before.append((index, cycle))
                elif read < cycle <= read + span:
                    after.append((index, cycle))
        return before, after


# ============================================================================
# Settings
# ============================================================================
async def program(tb, words: dict):
    for name, value in words.items():
        error = await tb.write(name, value)
        assert not error, f"PSLVERR writing {name}"


async def commit(tb) -> int:
    """Commit and return the first epoch that runs on the new settings."""
    await tb.commit_and_wait()
    return tb.epoch()


class History:
    """Value of a setting group by the epoch from which it is active."""

    def __init__(self, initial):
        self.changes = [(0, initial)]

    def set(self, epoch, value):
        self.changes.append((epoch, value))

    def at(self, epoch):
        value = self.changes[0][1]
        for start, item in self.changes:
            if start <= epoch:
                value = item
        return value


# ============================================================================
# Readout
# ============================================================================
@dataclass
class PowerReadout:
    epoch: int
    cluster: list
    die: int
    finish_cycle: int
    overrun: bool


async def read_power(tb) -> PowerReadout:
    """Published powers, which belong to the window two epochs back."""
    epoch = tb.epoch()
    cluster = [await tb.read(f"CLUSTER_POWER{c}") for c in range(NUM_CLUSTERS)]
    die = await tb.read("DIE_POWER")
    state = await tb.read("POWER_STATE")
    assert tb.epoch() == epoch, "power readout crossed a boundary"
    return PowerReadout(epoch, cluster, die, state & 0x1FF, bool(state >> 16 & 1))


@dataclass
class LimitReadout:
    epoch: int
    average: list
    headroom: list
    exceeded: int
    overrun: bool
    clamped: int
    current_limited: int
    finish_cycle: int
    log_f: list


def signed_log(word: int) -> int:
    word &= lns.LOG_MASK
    return word - (1 << lns.LOG_BITS) if word >> (lns.LOG_BITS - 1) else word


async def read_limit(tb) -> LimitReadout:
    """Limit status of one run. The epoch is that of the first read.

    A run posts late in its epoch and its status holds into the next one, so
    the readout may cross a boundary but never a posting.
    """
    epoch = tb.epoch()
    start = tb.cycle
    average = [Lns.unpack_ext(await tb.read(name)) for name in ("AVERAGE_SHORT", "AVERAGE_LONG")]
    headroom = [Lns.unpack(await tb.read(name)) for name in ("HEADROOM_SHORT", "HEADROOM_LONG")]
    state = await tb.read("LIMIT_STATE")
    finish = await tb.read("LIMIT_FINISH")
    log_f = [signed_log(await tb.read(f"LOG_F{c}")) for c in range(NUM_CLUSTERS)]
    posts = [cycle for cycle in range(start + 1, tb.cycle + 1)
             if tb.epoch_cycle(cycle) in (LIMIT_POST_CYCLE + 1, LIMIT_AVERAGE_CYCLE)]
    assert not posts, f"limit readout from cycle {start} met a status change in cycle {posts[0]}"
    return LimitReadout(epoch, average, headroom, state & 0x3, bool(state >> 3 & 1),
                        state >> 8 & 0xFF, state >> 16 & 0xFF, finish & 0x1FF, log_f)


# ============================================================================
# Plant calibration
# ============================================================================
OP_POINTS     = [(10 + 2 * i, 26 + 4 * i) for i in range(16)]
RATIO_MIN     = OP_POINTS[0][0]
RATIO_MAX     = OP_POINTS[-1][0]
VOLT_OFFSET   = PlantConfig.volt_offset
VOLT_EXPONENT = PlantConfig.volt_exponent


def plant_settings(config: PlantConfig) -> PowerSettings:
    """Coefficients firmware would calibrate for the plant."""
    act_exponent = -16
    log_c = np.log2(config.energy_unit / 1.0e-6) - act_exponent
    return PowerSettings(
        mantissa=list(config.mantissa), shift=list(config.shift), act_exponent=act_exponent,
        volt_exponent=config.volt_exponent, volt_offset=config.volt_offset,
        leak_b_coef=102, leak_b_shift=4, leak_c_coef=40, leak_c_shift=0,
        log_c=Lns.from_log2(float(log_c)), leak_a=Lns.from_log2(config.leak_a))


def op_table_words() -> dict:
    return {f"OP_POINT{i}": ratio | (vcode << 8) for i, (ratio, vcode) in enumerate(OP_POINTS)}


def manual_words(ratios) -> dict:
    """Manual mode with one ratio for every cluster or a list of eight."""
    if isinstance(ratios, int):
        ratios = [ratios] * NUM_CLUSTERS
    low = sum(int(ratios[n]) << (8 * n) for n in range(4))
    high = sum(int(ratios[4 + n]) << (8 * n) for n in range(4))
    return {"MANUAL_RATIO_LO": low, "MANUAL_RATIO_HI": high, "DVFS_CTRL": 1}


# ============================================================================
# Core rails
# ============================================================================
def trim_words(trims) -> dict:
    """CORE_TRIM registers from 32 trims, or from eight lists of four."""
    flat = [int(t) for t in np.ravel(trims)]
    return {f"CORE_TRIM{j}": sum((flat[8 * j + i] & 0xF) << (4 * i) for i in range(8))
            for j in range(4)}


def core_words(trims, dropout) -> dict:
    return {**trim_words(trims), "DVFS_DROPOUT": int(dropout)}


def core_targets(table, ratio, trims) -> list:
    """need(ratio) + trim of every core of a cluster at `ratio`, limited to 0 to 255."""
    code = need(table, ratio)
    return [min(255, max(0, code + int(t))) for t in trims]


def rail_target(table, ratio, trims, dropout) -> int:
    return min(255, max(need(table, ratio), max(core_targets(table, ratio, trims)) + dropout))


async def read_core_codes(tb) -> list:
    codes = []
    for n in range(NUM_CLUSTERS):
        word = await tb.read(f"DVFS_CORE_VCODE{n}")
        codes += [word >> (8 * i) & 0xFF for i in range(CORES_PER_CLUSTER)]
    return codes


async def settled_cores(tb, ratios, trims, dropout, epochs=10):
    """Wait until every rail and core rail sits at the codes the active bank gives.

    Returns (rail codes, core codes) as the targets give them, so the power
    expected from them does not follow a wrong code that the design applied.
    """
    table = dvfs_settings_from(tb.regs)
    trims = np.reshape(trims, (NUM_CLUSTERS, CORES_PER_CLUSTER))
    rails = [rail_target(table, ratios[c], trims[c], dropout) for c in range(NUM_CLUSTERS)]
    cores = [code for c in range(NUM_CLUSTERS) for code in core_targets(table, ratios[c], trims[c])]
    seen = None
    for _ in range(epochs):
        await tb.until_epoch_cycle(4)
        state = await tb.read("DVFS_STATE")
        seen = (list(tb.plls.ratio), list(tb.regulators.vcode), list(tb.core_regulators.vcode))
        if state & 0xFF == 0 and seen == (list(ratios), rails, cores):
            return rails, cores
    raise AssertionError(f"DVFS did not settle at ratios {list(ratios)}, rails {rails} and cores "
                         f"{cores}, last seen {seen}")


async def settled_vcodes(tb, ratios, epochs=8):
    """Wait for the manual ratios and the codes the active table needs for them.

    Returns the needed codes, so the power expected from them does not follow
    a wrong code that the design may have applied.
    """
    table = dvfs_settings_from(tb.regs)
    needed = [need(table, ratio) for ratio in ratios]
    codes = None
    for _ in range(epochs):
        await tb.until_epoch_cycle(4)
        state = await tb.read("DVFS_STATE")
        applied = await tb.read("DVFS_RATIO_LO") | (await tb.read("DVFS_RATIO_HI") << 32)
        now = [applied >> (8 * c) & 0xFF for c in range(NUM_CLUSTERS)]
        if state & 0xFF == 0 and now == list(ratios):
            vcode = await tb.read("DVFS_VCODE_LO") | (await tb.read("DVFS_VCODE_HI") << 32)
            codes = [vcode >> (8 * c) & 0xFF for c in range(NUM_CLUSTERS)]
            if codes == needed:
                return needed
    raise AssertionError(f"DVFS did not settle at ratios {list(ratios)} on codes {needed}, "
                         f"last codes read {codes}")


# ============================================================================
# Limit stage
# ============================================================================
def cluster_activity(levels) -> np.ndarray:
    return np.repeat(np.asarray(levels, dtype=np.float64), CORES_PER_CLUSTER)


async def start_plant(tb, activity, seed, settings: LimitSettings, power_settings=None):
    plant = Plant(PlantConfig(), seed=seed)
    plant.freeze_thermal = True
    plant.activity[:] = activity
    driver = PlantDriver(tb, plant)
    power_settings = power_settings or plant_settings(plant.config)
    await program(tb, power_settings.registers())
    await program(tb, op_table_words())
    await program(tb, settings.registers())
    start = await commit(tb)
    return plant, driver, start


def voltage_word(vcode) -> Lns:
    return Lns.from_log2(float(np.log2((vcode + VOLT_OFFSET) * 2.0 ** VOLT_EXPONENT)))


def settle_epochs(series, limit, band=SETTLE_BAND):
    inside = np.abs(np.asarray(series) / limit - 1.0) <= band
    for index in range(len(inside)):
        if inside[index:].all():
            return index
    return None


def longest_over(averages, limit, band=SHORT_OVER_BAND):
    """Longest run of epochs with the average more than `band` over `limit`."""
    longest = run = 0
    for value in averages:
        run = run + 1 if value > limit * (1.0 + band) else 0
        longest = max(longest, run)
    return longest


# ============================================================================
# One-run prediction from the block's own state
# ============================================================================
@dataclass
class LimitRun:
    epoch: int
    model: LimitResult
    die: Lns
    cluster: list
    log_v: list
    settings: LimitSettings
    start: object = None
    flags: dict = None


def run_words(run: LimitRun, readout) -> str:
    """Inputs and readout of one run as words, for a run to be redone by hand."""
    settings, flags = run.settings, run.flags or {}
    hot = flags.get("hot") or [False] * NUM_CLUSTERS
    critical = flags.get("critical") or [False] * NUM_CLUSTERS
    fault = flags.get("fault") or [False] * NUM_CLUSTERS
    words = {
        "epoch": run.epoch,
        "die": run.die.pack(),
        "cluster": [word.pack() for word in run.cluster],
        "log_v": [word.pack() for word in run.log_v],
        "limit": [settings.limit_word(w).pack() for w in range(2)],
        "keep": [settings.log_keep(w).pack() for w in range(2)],
        "alpha": [settings.log_alpha(w).pack() for w in range(2)],
        "current_max": settings.current_word().pack(),
        "weight": [settings.weight_word(c).pack() for c in range(NUM_CLUSTERS)],
        "gain": [settings.gain_coef, settings.gain_shift],
        "low": settings.low(),
        "high": [settings.high(hot[c], flags.get("ext", False), critical[c] or fault[c])
                 for c in range(NUM_CLUSTERS)],
        "manual": bool(flags.get("manual", False)),
        "start_average": [word.pack_ext() for word in run.start.average] if run.start else None,
        "start_log_f": list(run.start.log_f) if run.start else None,
        "average": [word.pack_ext() for word in readout.average],
        "headroom": [word.pack() for word in readout.headroom],
        "clamped": readout.clamped,
        "current_limited": readout.current_limited,
        "log_f": list(readout.log_f),
        "model_log_f": list(run.model.log_f),
        "model_clamped": sum(int(bit) << c for c, bit in enumerate(run.model.clamped)),
    }
    return json.dumps(words)


class LimitChecker:
    """Predicts every run from the state read before it and the powers it reads.

    The published powers are read at epoch cycle 100 and the status of the
    run from cycle 305, after it has posted and before the next run moves any
    field. The prediction starts from the status read one epoch earlier.
    """

    POWER_READ_CYCLE = 100
    STATUS_READ_CYCLE = LIMIT_POST_CYCLE + 2

    def __init__(self, tb, settings: LimitSettings, log):
        self.tb = tb
        self.settings = History(settings)
        self.log = log
        self.previous = None
        self.loaded = None
        self.errors = []
        self.finish = []
        self.runs = 0
        self.holds = 0
        self.cap_ties = 0
        self.split_runs = set()
        self.flags = {}
        tb.dvfs.start(compare_model=False)

    def flag(self, epoch, **flags):
        """Hot, critical, fault, ext or manual as sampled by the run of `epoch`."""
        self.flags[epoch] = flags

    async def read_powers(self):
        die = Lns.unpack(await self.tb.read("DIE_POWER"))
        cluster = [Lns.unpack(await self.tb.read(f"CLUSTER_POWER{c}"))
                   for c in range(NUM_CLUSTERS)]
        return die, cluster

    async def epoch(self):
        """Check the run of the current epoch. Returns (readout, checked run or None)."""
        tb = self.tb
        epoch = tb.epoch()
        if tb.epoch_cycle() >= self.POWER_READ_CYCLE:
            epoch += 1
        await tb.until(tb.clock.cycle_of(epoch, self.POWER_READ_CYCLE))
        die, cluster = await self.read_powers()

        # A run is predicted only with the rail codes its power run read, which the
        # rails may have left since (a lower right after the first commit)
        pending = None
        settings = self.settings.at(epoch)
        follows = self.previous is not None and self.previous.epoch == epoch - 1 and settings.enable
        reads = tb.irq.stages.reads.run(epoch - 1)
        if follows and reads is None:
            self.loaded = True
        elif follows:
            if self.loaded is None:
                self.loaded = not self.previous.average[1].zero
            state = LimitState(average=list(self.previous.average),
                               log_f=list(self.previous.log_f), loaded=self.loaded)
            model = LimitModel(settings, state)
            log_v = [voltage_word(code) for code in reads.vcode]
            result = model.step(die, cluster, log_v, **self.flags.get(epoch, {}))
            pending = LimitRun(epoch, result, die, cluster, log_v, settings, self.previous,
                               self.flags.get(epoch, {}))
            self.loaded = True

        await tb.until(tb.clock.cycle_of(epoch, self.STATUS_READ_CYCLE))
        readout = await read_limit(tb)
        assert readout.epoch == epoch, "limit readout started in another epoch"
        self.finish.append(readout.finish_cycle)
        if pending is not None:
            assert readout.finish_cycle < self.STATUS_READ_CYCLE, (
                f"limit run of epoch {epoch} posted in cycle {readout.finish_cycle}, "
                f"after the status read")
            self.compare(pending, readout)
        elif not settings.enable:
            self.loaded = False
            self.compare_hold(epoch, readout)
        self.previous = readout
        return readout, pending

    def compare_hold(self, epoch, readout):
        """With the controller disabled its averages and states hold."""
        previous = self.previous
        if previous is None:
            return
        self.holds += 1
        if readout.average != previous.average or readout.log_f != previous.log_f:
            self.errors.append(f"epoch {epoch}: disabled controller moved its state, averages "
                               f"{readout.average} log f {readout.log_f}")

    def compare(self, run: LimitRun, readout):
        model, cluster, log_v, settings = run.model, run.cluster, run.log_v, run.settings
        problems = []
        self.runs += 1

        for window in range(2):
            got, want = readout.average[window], model.average[window]
            if abs(got.log2 - want.log2) > EXTENDED_ADD_ERROR or got.zero != want.zero:
                problems.append(("average differs",
                                 f"average[{window}] {got.value():.5f} against {want.value():.5f}"))
            limit = settings.limit[window]
            room = readout.headroom[window].value() - model.headroom[window].value()
            if abs(room) > 2 * ULP * np.log(2) * max(limit, want.value()):
                problems.append(("headroom differs",
                                 f"headroom[{window}] {readout.headroom[window].value():.4f} "
                                 f"against {model.headroom[window].value():.4f}"))
            near = abs(model.headroom[window].value()) <= 2 * ULP * limit
            if not near and bool(readout.exceeded >> window & 1) != model.exceeded[window]:
                problems.append(("exceeded flag differs",
                                 f"exceeded[{window}] {readout.exceeded >> window & 1}"))

        gain = abs(settings.gain_coef) / 2.0 ** settings.gain_shift
        tolerance = 2 + int(np.ceil(16 * gain))
        # A zero or negative cap decides P_c > I_c by its sign alone, with no tie
        cap_word = settings.current_word()
        bounds = None
        for c in range(NUM_CLUSTERS):
            if abs(readout.log_f[c] - model.log_f[c]) > tolerance:
                # An average near a rounding edge moves B by an ulp, and a pool that nearly
                # cancels B turns that and the split errors into many ulp of B'. The run is
                # redone from the stored averages over every ADD and SUB error of the split.
                if bounds is None and run.start is not None:
                    bounds = log_f_bounds(settings, run.start.log_f, readout.average, run.die,
                                          cluster, log_v, **(run.flags or {}))
                    self.log.info(f"limit run words {run_words(run, readout)}")
                    self.log.info(f"run of epoch {run.epoch}: log_f bounds over the split {bounds}")
                if bounds is not None and bounds[c][0] <= readout.log_f[c] <= bounds[c][1]:
                    self.split_runs.add(run.epoch)
                    continue
                within = "" if bounds is None else f", split {bounds[c][0]} to {bounds[c][1]}"
                problems.append(("log frequency outside its tolerance",
                                 f"log_f[{c}] {readout.log_f[c]} against {model.log_f[c]} "
                                 f"(tolerance {tolerance}{within})"))
            tie = (positive(cap_word) and not cluster[c].zero
                   and abs(cluster[c].log - cap_word.log - log_v[c].log) <= 1)
            if not tie and bool(readout.current_limited >> c & 1) != model.current_limited[c]:
                problems.append(("current limit flag differs",
                                 f"current_limited[{c}] {readout.current_limited >> c & 1}"))
            settled = not tie and not model.cap_tie[c]
            self.cap_ties += model.cap_tie[c]
            if settled and bool(readout.clamped >> c & 1) != model.clamped[c]:
                problems.append(("clamp flag differs", f"clamped[{c}] {readout.clamped >> c & 1}"))
        self.record_run(run.epoch, problems)

    def record_run(self, epoch, problems):
        for _, problem in problems:
            self.errors.append(f"run of epoch {epoch}: {problem}")

    async def report(self, exact_finish=False):
        overruns = await self.tb.read("LIMIT_OVERRUN_COUNT")
        finish = max(self.finish) if self.finish else None
        self.log.info(f"limit stage finish cycle: max {finish}, must post before the boundary "
                      f"({TARGET_LIMIT_FINISH}); {self.runs} runs checked")
        assert self.runs > 0, "no limit run was checked"
        assert overruns == 0, f"{overruns} limit stage overruns"
        assert finish is not None and finish < TARGET_LIMIT_FINISH, (
            f"limit stage posted in cycle {finish}")
        assert not self.errors, "\n".join(self.errors[:20])
        self.tb.dvfs.check()
        assert not exact_finish or set(self.finish[1:]) == {LIMIT_POST_CYCLE}, (
            f"finish cycles {sorted(set(self.finish[1:]))}, specified {LIMIT_POST_CYCLE}")


def loop_settings(**changes) -> LimitSettings:
    base = dict(limit=(105.0, 100.0), alpha=(1.0 / 2, 1.0 / 32), current_max=1000.0,
                weight=(1.0 / NUM_CLUSTERS,) * NUM_CLUSTERS, gain_coef=19, gain_shift=7,
                ratio_min=RATIO_MIN, ratio_max=RATIO_MAX,
                ratio_hot=RATIO_MAX, ratio_ext=RATIO_MAX, ratio_safe=RATIO_MIN)
    base.update(changes)
    return LimitSettings(**base)
