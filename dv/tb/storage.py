# ============================================================================
# storage.py : helpers for the register-file storage tests
# ============================================================================

from dataclasses import dataclass

import cocotb
import numpy as np

from model import lns
from model import power as power_model
from model.limit import LimitModel, LimitState, limit_settings_from
from model.lns import EXT_BITS, Lns
from model.power import NUM_CORES, power_settings_from
from model.telemetry import TIMESTAMP_MASK, pack_record

from .stages import LAST_ITEM, LNS_LATENCY, item_cycles

NUM_CLUSTERS    = 8
EMERG_THRESHOLD = 10
IDLE_CODE       = 63
EVENT_CYCLES    = 3


# ============================================================================
# Droop records
# ============================================================================
class RecordWatch:
    """Cycles in which the aggregator hands a record to telemetry, from the telemetry model.

    Listeners run before the scoreboard steps the model, so the output
    register of the model is the record of the current cycle.
    """

    def __init__(self, tb):
        self.tb = tb
        self.cycles = []
        tb.clock.listeners.append(self._listen)

    def _listen(self, cycle):
        if not self.tb.clock.in_reset and self.tb.telemetry.model.records.valid:
            self.cycles.append(cycle)

    def taken_in(self, cycle):
        return cycle in self.cycles


def schedule_droop(tb, cluster, start, end, code):
    """Emergency on one core of the cluster from input-register cycle start to end - 1."""
    core = 4 * cluster + (cluster + 1) % 4
    assert start - 1 > tb.cycle, "droop scheduled in the past"
    tb.cores.schedule_margin(start - 1, core, code)
    tb.cores.schedule_margin(end - 1, core, IDLE_CODE)


def log_entry(tb, cluster, start, code):
    return pack_record(cluster, ((start - tb.clock.release_cycle) >> 3) & TIMESTAMP_MASK, code)


def droops_ending(tb, clusters, end, salt=0):
    """Droops that all end in cycle `end`. Returns their entries, lowest cluster first."""
    entries = []
    for cluster in sorted(clusters):
        code = 1 + (cluster + salt) % EMERG_THRESHOLD
        start = end - EVENT_CYCLES - (cluster + salt) % 4
        schedule_droop(tb, cluster, start, end, code)
        entries.append(log_entry(tb, cluster, start, code))
    return entries


async def program_margins(tb):
    for cluster in range(NUM_CLUSTERS):
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)


def start_scoreboards(tb):
    tb.fast_path.start()
    tb.release.start()
    tb.telemetry.start()
    tb.irq.start()


# ============================================================================
# Reset and the first cycle out of it
# ============================================================================
async def reset_then_access(tb, name, value=None, reset_cycles=4, asserted=False):
    """Reset the block, then set up one transfer in the first cycle out of reset.

    With `asserted` set the reset is already on. Returns the read data, or
    the PSLVERR of a write. The transfer must complete in the second cycle
    out of reset without an error.
    """
    if not asserted:
        tb.assert_reset()
    tb.cores.margin_schedule.clear()
    tb.cores.set_all_margin(IDLE_CODE)
    await tb.cycles(reset_cycles)
    release = tb.clock.release()
    await tb.until(release - 1)
    if value is None:
        transfer = cocotb.start_soon(tb.apb.read(tb.regs.lookup(name).address))
    else:
        transfer = cocotb.start_soon(tb.write(name, value))
    result = await transfer
    done = tb.apb.last
    assert done.setup == release and done.cycle == release + 1 and not done.spans_reset, (
        f"{name}: transfer set up in cycle {done.setup} and completed in {done.cycle}, "
        f"first cycle out of reset {release}")
    if value is None:
        data, error = result
        assert not error, f"PSLVERR reading {name} in the first cycle out of reset"
        return data
    assert not result, f"PSLVERR writing {name} in the first cycle out of reset"
    return result


# ============================================================================
# Power model reference
# ============================================================================
def power_of_two(value):
    return value > 0 and value & (value - 1) == 0


def exact_run(sums, vcode, temperature, settings, window_settings=None):
    """Words of one power run with every activity sum a power of two.

    The model's log converter is only within one ulp of the design's, so
    the stimulus must give sums whose conversion is exact.
    """
    for value in sums:
        assert value == 0 or power_of_two(int(value)), f"activity sum {value} is not a power of two"
    return power_model.run(sums, vcode, temperature, settings, window_settings)


class PowerHistory:
    """Active power and activity settings of every epoch, taken in cycle 0."""

    def __init__(self, tb):
        self.tb = tb
        self.settings = {}
        tb.on_epoch(self._epoch)

    def _epoch(self, epoch, cycle):
        self.settings[epoch] = power_settings_from(self.tb.regs)

    @property
    def vcode(self):
        """Rail codes read by the power run of each epoch since reset."""
        return self.tb.irq.stages.reads.rail_codes()


# ============================================================================
# Limit controller reference
# ============================================================================
# The published status of a run holds from its post to the averages of the
# next run. Both edges are taken for an epoch with a power run, the case in
# every test that checks limit runs.
ALOG_LATENCY        = 2
LIMIT_ITEMS         = item_cycles(True)
LIMIT_POST_CYCLE    = LIMIT_ITEMS[LAST_ITEM] + LNS_LATENCY + ALOG_LATENCY + 2
LIMIT_AVERAGE_CYCLE = LIMIT_ITEMS[13] + LNS_LATENCY


def rounded_log_v(settings, vcode):
    return [power_model.converted(int(vcode[c]) + settings.volt_offset, settings.volt_exponent)
            for c in range(NUM_CLUSTERS)]


class LimitReadout:
    """Limit status as the registers show it after a run."""

    def __init__(self, words):
        self.words = words
        state = words["LIMIT_STATE"]
        self.average = [Lns.unpack_ext(words[name]) for name in ("AVERAGE_SHORT", "AVERAGE_LONG")]
        self.headroom = [words["HEADROOM_SHORT"], words["HEADROOM_LONG"]]
        self.exceeded = state & 0x3
        self.clamped = state >> 8 & 0xFF
        self.current_limited = state >> 16 & 0xFF
        self.finish = words["LIMIT_FINISH"] & 0x1FF
        self.log_f = []
        for c in range(NUM_CLUSTERS):
            log = words[f"LOG_F{c}"] & lns.LOG_MASK
            self.log_f.append(log - (1 << lns.LOG_BITS) if log >> (lns.LOG_BITS - 1) else log)


LIMIT_STATUS = ("AVERAGE_SHORT", "AVERAGE_LONG", "HEADROOM_SHORT", "HEADROOM_LONG", "LIMIT_STATE",
                "LIMIT_FINISH", *[f"LOG_F{c}" for c in range(NUM_CLUSTERS)])


async def read_limit_status(tb):
    return LimitReadout({name: await tb.read(name) for name in LIMIT_STATUS})


def bits(flags):
    return sum(int(bool(flag)) << index for index, flag in enumerate(flags))


def limit_differences(result, readout):
    """Fields of a readout that differ from a model run.

    A field fed by a sum that the model marks inexact may be off by one ulp
    of its word, and the flags it decides are then not compared.
    """
    loose = result.inexact
    errors = []
    for window in range(2):
        seen, want = readout.average[window], result.average[window]
        limit = 1 << EXT_BITS if "average" in loose else 0
        if seen.zero != want.zero or abs(seen.pack_ext() - want.pack_ext()) > limit:
            errors.append(f"average[{window}] 0x{seen.pack_ext():06x}, model 0x{want.pack_ext():06x}")
        seen, want = readout.headroom[window], result.headroom[window].pack()
        limit = 1 if loose & {"average", "headroom"} else 0
        if (seen >> 15) != (want >> 15) or abs((seen & lns.LOG_MASK) - (want & lns.LOG_MASK)) > limit:
            errors.append(f"headroom[{window}] 0x{seen:05x}, model 0x{want:05x}")
    if not loose & {"average", "headroom"} and readout.exceeded != bits(result.exceeded):
        errors.append(f"exceeded 0x{readout.exceeded:x}, model 0x{bits(result.exceeded):x}")
    if readout.current_limited != bits(result.current_limited):
        errors.append(f"current_limited 0x{readout.current_limited:02x}, "
                      f"model 0x{bits(result.current_limited):02x}")
    if not loose and readout.clamped != bits(result.clamped):
        errors.append(f"clamped 0x{readout.clamped:02x}, model 0x{bits(result.clamped):02x}")
    if not loose and readout.log_f != list(result.log_f):
        errors.append(f"log_f {readout.log_f}, model {list(result.log_f)}")
    return errors


@dataclass
class LimitRun:
    epoch: int
    settings: object
    die: int
    cluster: list
    vcode: list


class LimitRuns:
    """Predicts every limit run from the status before it and the powers it used.

    The powers are read early in the epoch of the run. The run posts too late
    for its status to be read ahead of the boundary, so the status is read
    early in the next epoch, before that run moves the averages. Observation
    must start while the controller is off or has not yet run, so the load
    of the first run is known.
    """

    def __init__(self, tb):
        self.tb = tb
        self.previous = None
        self.loaded = False
        self.exact = 0
        self.loose = 0
        self.powers = None
        self.begun = []
        self.last = None
        tb.dvfs.start(compare_model=False)

    async def begin(self):
        """Read the powers the run of this epoch uses, early in the epoch.

        With `powers` set the powers are known to hold, and the bus is left free.
        """
        tb = self.tb
        epoch = tb.epoch()
        settings = limit_settings_from(tb.regs)
        if self.powers is not None:
            die, cluster = self.powers
        else:
            die = await tb.read("DIE_POWER")
            cluster = [await tb.read(f"CLUSTER_POWER{c}") for c in range(NUM_CLUSTERS)]
        self.begun.append(LimitRun(epoch, settings, die, cluster, list(tb.regulators.vcode)))
        assert tb.epoch() == epoch, "power read crossed a boundary"

    async def finish(self, power_settings):
        """Read the status of the oldest run begun and compare. Returns (errors, model result or None)."""
        tb = self.tb
        run = self.begun.pop(0)
        epoch, settings = run.epoch, run.settings
        opens = tb.clock.cycle_of(epoch, LIMIT_POST_CYCLE)
        closes = tb.clock.cycle_of(epoch + 1, LIMIT_AVERAGE_CYCLE)
        await tb.until(opens)
        start = tb.cycle
        readout = await read_limit_status(tb)
        assert tb.cycle < closes, (
            f"status of the limit run of epoch {epoch} read from cycle {tb.epoch_cycle(start)} of "
            f"epoch {tb.epoch(start)} to cycle {tb.epoch_cycle()} of epoch {tb.epoch()}, past the "
            f"averages of the next run in cycle {LIMIT_AVERAGE_CYCLE}")
        self.last = run

        errors = []
        result = None
        if not settings.enable:
            self.loaded = False
        elif self.previous is not None:
            state = LimitState(average=list(self.previous.average), log_f=list(self.previous.log_f),
                               loaded=self.loaded)
            result = LimitModel(settings, state).step(
                Lns.unpack(run.die), [Lns.unpack(word) for word in run.cluster],
                rounded_log_v(power_settings, run.vcode))
            if readout.finish >= LIMIT_POST_CYCLE:
                errors.append(f"limit run posted in cycle {readout.finish}")
            errors += limit_differences(result, readout)
            if result.inexact:
                self.loose += 1
            else:
                self.exact += 1
            self.loaded = True
        self.previous = readout
        return [f"limit run of epoch {epoch}: {line}" for line in errors], result


# ============================================================================
# Activity stimulus
# ============================================================================
def cluster_counts(count, event_of_cluster):
    """Event counts [core][event], every core of cluster c counting event_of_cluster[c]."""
    counts = np.zeros((NUM_CORES, 8), dtype=np.int64)
    for core in range(NUM_CORES):
        counts[core, event_of_cluster[core // 4]] = count
    return counts
