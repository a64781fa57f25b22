# ============================================================================
# stages.py : power and limit stage sources
# ============================================================================

import numpy as np

from model import power as power_model
from model.limit import LimitModel, LimitState, limit_settings_from, rounded
from model.power import FIRST_READ, LAST_READ, NUM_CLUSTERS, NUM_CORES, NUM_EVENTS, RunInputs
from model.regs import IRQ_LIMIT_EXCEEDED, IRQ_LIMIT_OVERRUN, IRQ_LNS_OVERFLOW, IRQ_LNS_UNDERFLOW

from .agents import unpack
from .responders import BOOT_VCODE

EVENT_INC_W   = 3
EPOCH_LAST    = 319
EPOCH_CYCLES  = 320
CLOSE_CYCLE   = 288
RUN_START     = power_model.RUN_START
LNS_LATENCY   = 5
FIRST_ITEM    = 2
LAST_ITEM     = 75

# Modelled words are within 9 ulp of the design's (the die power bound), so a
# flag or compare this close to its edge is left open
WORD_BAND     = 10

LNS_FLAGS     = (1 << IRQ_LNS_OVERFLOW) | (1 << IRQ_LNS_UNDERFLOW)
EXCEEDED      = 1 << IRQ_LIMIT_EXCEEDED
OVERRUN       = 1 << IRQ_LIMIT_OVERRUN

# Power requests, in cycles after the run start
POWER_REQUESTS = power_model.request_offsets()

# Limit items that wait before their request
ITEM_GAPS = {13: 1, 15: 8, 19: 7, 20: 9, 28: 9, 36: 4, 44: 7, 48: 9, 50: 10, 51: 10, 52: 10,
             60: 3, 68: 3}


def item_cycles(power_run):
    """Epoch cycle in which each limit item is accepted on the low-priority port."""
    busy = {RUN_START + offset for offset in POWER_REQUESTS} if power_run else set()
    cycles = {}
    begin = FIRST_ITEM
    for item in range(1, LAST_ITEM + 1):
        cycle = begin + ITEM_GAPS.get(item, 0)
        while cycle in busy:
            cycle += 1
        cycles[item] = cycle
        begin = cycle + 1
    return cycles


def increments(word):
    fields = [word >> (EVENT_INC_W * index) & 7 for index in range(NUM_CORES * NUM_EVENTS)]
    return np.array(fields, dtype=np.int64).reshape(NUM_CORES, NUM_EVENTS)


def average_band(settings, window):
    """Ulp between a modelled and a design average: the die bound, plus 16 / alpha units of 2^-16."""
    alpha = settings.log_alpha(window)
    drift = 0 if alpha.zero else int(np.ceil(0.25 / 2.0 ** alpha.log2))
    return WORD_BAND + drift


class RunReads:
    """Codes and temperatures of every epoch in the cycles in which a power run reads them.

    Every epoch is recorded, whether or not a run starts in it. The codes are
    followed on the pins, so a DVFS model out of step cannot move them. A core
    code is P_n, the payload on the pin of core n, which a step shows from the
    cycle its request rises. A rail code is VL, which takes the payload on the
    edge on which an answered request falls and the lower of the two on a
    timeout. A request counts as answered when its done was captured in time
    for the visit that lowers it, two cycles before that visit.
    """

    ACK_DELAY = 3

    def __init__(self, tb):
        self.tb = tb
        self.epochs = {}
        self._reset()
        tb.clock.checkers.append(self._sample)

    def _reset(self):
        self.rail = [BOOT_VCODE] * NUM_CLUSTERS
        self.volt_req = 0
        self.acks = [0] * self.ACK_DELAY

    def run(self, epoch):
        """RunInputs of the run of `epoch` once it has read them all, or None."""
        inputs = self.epochs.get(epoch)
        return inputs if inputs is not None and inputs.complete() else None

    def rail_codes(self):
        """Rail codes read by the power run of each epoch since reset."""
        return {epoch: list(inputs.vcode) for epoch, inputs in self.epochs.items()
                if inputs.complete()}

    def present(self):
        """Rail codes, core codes and temperatures at the power sequencer in this cycle."""
        tb = self.tb
        cores = unpack(int(tb.dut.core_vtarget.value), 8, NUM_CORES)
        temperature = list(tb.fast_path.history[-1][1]["temperature"])
        return list(self.rail), cores, temperature

    def _sample(self, cycle):
        clock = self.tb.clock
        if clock.in_reset or clock.release_cycle is None or cycle < clock.release_cycle:
            self.epochs = {}
            self._reset()
            return
        self._follow_rails()
        epoch_cycle = clock.epoch_cycle(cycle)
        if FIRST_READ <= epoch_cycle <= LAST_READ:
            inputs = self.epochs.setdefault(clock.epoch(cycle), RunInputs())
            inputs.take(epoch_cycle, *self.present())

    def _follow_rails(self):
        tb = self.tb
        volt_req = int(tb.dut.volt_req.value)
        fallen = self.volt_req & ~volt_req
        self.volt_req = volt_req
        answered = self.acks.pop(0)
        self.acks.append(tb.regulators.ack_word())
        if not fallen:
            return
        target = unpack(int(tb.dut.volt_target.value), 8, NUM_CLUSTERS)
        for c in range(NUM_CLUSTERS):
            if fallen >> c & 1:
                done = answered >> c & 1
                self.rail[c] = target[c] if done else min(self.rail[c], target[c])


class EpochStages:
    """Power and limit runs of every epoch, for the sources they raise.

    Activity is counted from the increments driven on the ports, the power
    run is stepped request by request and the limit run item by item, so each
    flag falls in the cycle its LNS response arrives. A power run starts on
    the codes and temperatures of its first cycle and is modelled again
    whenever a read of cycles 3 to 42 differs from them, which moves only
    flags still to come. `step` returns the sources of a cycle as (certain,
    open) bit masks of IRQ_STATUS, and `limit_exceeded` the limit source of
    the external throttle output. A limit run that a test starves with
    `starve` is aborted at its boundary.
    """

    def __init__(self, tb):
        self.tb = tb
        self.limit_runs = 0
        self.aborted_runs = 0
        self.posted = [0, 0]
        self.starved = {}
        self.reads = RunReads(tb)
        self.reset()

    def reset(self):
        self.total = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        self.mark = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        self.window = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        self.word = 0
        self.counts = np.zeros((NUM_CORES, NUM_EVENTS), dtype=np.int64)
        self.closed = None
        self.running = None
        self.pending = None
        self.run_events = {}
        self.state = LimitState()
        self.exceeded = [False, False]
        self.exceeded_now = [False, False]
        self.exceeded_due = [[], []]
        self.events = {}
        self.skipped = None

    def step(self, cycle):
        clock = self.tb.clock
        epoch, epoch_cycle = clock.epoch(cycle), clock.epoch_cycle(cycle)
        if epoch_cycle == 0 and epoch > 0:
            self._boundary(cycle)
        if self.pending is not None and FIRST_READ <= epoch_cycle <= LAST_READ:
            self._read(cycle, epoch, epoch_cycle)
        self._count(epoch_cycle)
        if epoch_cycle == EPOCH_LAST:
            self._close(cycle)
        certain, unknown = self.events.pop(cycle, (0, 0))
        run_certain, run_unknown = self.run_events.pop(cycle, (0, 0))
        self.posted[0] += bool(run_certain)
        self.posted[1] += bool(run_unknown)
        certain |= run_certain
        unknown |= run_unknown
        return certain, unknown & ~certain

    def starve(self, epoch, epoch_cycle):
        """No limit item is accepted from `epoch_cycle` of `epoch` to its boundary."""
        self.starved[epoch] = epoch_cycle

    def limit_exceeded(self, cycle):
        """Either exceeded flag as seen in `cycle`, or None where the model cannot tell."""
        for window in range(2):
            due = self.exceeded_due[window]
            while due and due[0][0] <= cycle:
                self.exceeded_now[window] = due.pop(0)[1]
        if True in self.exceeded_now:
            return True
        return None if None in self.exceeded_now else False

    # ========================================================================
    # Activity windows
    # ========================================================================
    def _count(self, epoch_cycle):
        # The closing visit counts up to the cycle before it
        if epoch_cycle >= CLOSE_CYCLE:
            core = epoch_cycle - CLOSE_CYCLE
            self.window[core] = self.total[core] - self.mark[core]
            self.mark[core] = self.total[core]
        word = self.tb.cores.driven_events
        if word != self.word:
            self.word = word
            self.counts = increments(word)
        if word:
            self.total += self.counts

    def _close(self, cycle):
        """Cycle 319: the window is closed."""
        settings = power_model.power_settings_from(self.tb.regs)
        self.closed = (power_model.activity(self.window, settings), settings)

    # ========================================================================
    # Runs started at a boundary
    # ========================================================================
    def _boundary(self, cycle):
        tb = self.tb
        published, self.running = self.running, None
        self.pending = None
        self.run_events = {}
        if self.closed is not None:
            sums, window_settings = self.closed
            inputs = RunInputs(*self.reads.present())
            settings = power_model.power_settings_from(tb.regs)
            self.pending = (sums, window_settings, settings, cycle, inputs)
            self._model_run(cycle)
            self.closed = None

        settings = limit_settings_from(tb.regs)
        if not settings.enable:
            self.state.loaded = False
            return
        if published is None or self.skipped == tb.clock.epoch(cycle):
            return
        self._limit_run(cycle, settings, published)

    def _read(self, cycle, epoch, epoch_cycle):
        read = self.reads.epochs.get(epoch)
        inputs = self.pending[-1]
        if read is not None and inputs.take(epoch_cycle, read.vcode, read.core_vcode,
                                            read.temperature):
            self._model_run(cycle)

    def _model_run(self, cycle):
        """Model the pending run and replace its flags from `cycle` on.

        A request is formed after every read it depends on, so the flags
        already raised are the same in every model of the run.
        """
        sums, window_settings, settings, start, inputs = self.pending
        self.running = power_model.run(sums, inputs.vcode, inputs.temperature, settings,
                                       window_settings, band=WORD_BAND,
                                       core_vcode=inputs.core_vcode)
        self.run_events = {}
        for offset, overflow, underflow, settled in self.running.flags:
            arrival = start + RUN_START + offset + LNS_LATENCY
            if arrival >= cycle:
                self._flags(arrival, overflow, underflow, settled, self.run_events)

    def _limit_run(self, cycle, settings, published):
        tb = self.tb
        fast = tb.fast_path.history[-1][1]
        dvfs = tb.dvfs.history[-1][1]["DVFS_STATE"] if tb.dvfs.enabled and tb.dvfs.history else 0
        manual = bool(tb.regs.active_field("DVFS_CTRL", "MANUAL_ENABLE"))
        before = LimitState(list(self.state.average), list(self.state.log_f),
                            list(self.state.ratio), self.state.loaded)
        model = LimitModel(settings, self.state, band=WORD_BAND)
        result = model.step(published.die, published.cluster, published.log_v,
                            hot=[bool(bit) for bit in fast["hot"]],
                            critical=[bool(bit) for bit in fast["critical"]],
                            fault=[bool(dvfs >> (8 + c) & 1) for c in range(NUM_CLUSTERS)],
                            ext=bool(fast["ext_active"]), manual=manual)
        self.limit_runs += 1

        accepted = item_cycles(self.running is not None)
        epoch = tb.clock.epoch(cycle)
        if epoch in self.starved:
            accepted = self._abort(cycle, epoch, accepted, before)
        for item, overflow, underflow, settled in result.lns_flags:
            if item in accepted:
                self._flags(cycle + accepted[item] + LNS_LATENCY, overflow, underflow, settled)

        # The headroom sets exceeded as it arrives, and the rise pulse follows a cycle later
        for window in range(2):
            if 17 + window not in accepted:
                continue
            now = self._exceeded(result, settings, window)
            before = self.exceeded[window]
            self.exceeded[window] = now
            arrival = cycle + accepted[17 + window] + LNS_LATENCY
            self.exceeded_due[window].append((arrival + 1, now))
            if now is False or before is True:
                continue
            self._post(arrival + 2, EXCEEDED, now is True and before is False)

    def _abort(self, cycle, epoch, accepted, before):
        """Items accepted before the starved cycle, with the abort on the boundary.

        An average or step that arrives by cycle 319 keeps its effect, and the
        state it would have changed is put back otherwise. The overrun pulse
        comes in cycle 0 after the boundary, and the run due then is skipped.
        """
        starved = self.starved.pop(epoch)
        kept = {item: when for item, when in accepted.items() if when < starved}

        def arrived(item):
            return item in kept and kept[item] + LNS_LATENCY <= EPOCH_LAST

        for window in range(2):
            if not arrived(13 + window):
                self.state.average[window] = before.average[window]
        if not arrived(14):
            self.state.loaded = before.loaded
        for c in range(NUM_CLUSTERS):
            if not arrived(68 + c):
                self.state.log_f[c] = before.log_f[c]
        self.aborted_runs += 1
        self.skipped = epoch + 1
        self._post(cycle + EPOCH_CYCLES, OVERRUN, True)
        return kept

    def _exceeded(self, result, settings, window):
        """exceeded[w] after the run, or None where the model cannot tell."""
        room = result.headroom[window]
        exceeded = not room.zero and room.sign == 1
        limit = settings.limit_word(window)
        average = rounded(result.average[window])
        if limit.zero or average.zero:
            return exceeded
        if abs(average.log - limit.log) <= average_band(settings, window):
            return None
        return exceeded

    def _flags(self, cycle, overflow, underflow, settled, events=None):
        if settled:
            bits = overflow << IRQ_LNS_OVERFLOW | underflow << IRQ_LNS_UNDERFLOW
            self._post(cycle, bits, True, events)
        else:
            self._post(cycle, LNS_FLAGS, False, events)

    def _post(self, cycle, bits, certain, events=None):
        """Post a source. Power run flags go to a table of their own and are counted as they fire."""
        if events is None:
            events = self.events
            self.posted[0 if certain else 1] += 1
        entry = events.setdefault(cycle, [0, 0])
        entry[0 if certain else 1] |= bits
