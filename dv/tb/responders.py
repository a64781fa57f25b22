# ============================================================================
# responders.py : regulator and PLL four-phase responders
# ============================================================================

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Timer
from pyuvm import uvm_component

NUM_CLUSTERS    = 8
NUM_CORES       = 32
BOOT_RATIO      = 16
BOOT_VCODE      = 64
BOOT_CORE_VCODE = 64
CLOCK_PERIOD_PS = 3126

# Responder behaviours
NORMAL      = "normal"
LATE        = "late"         # answers after late_delay cycles
NEVER       = "never"        # never answers
DOUBLE      = "double"       # answers, then raises the acknowledge again unasked
STUCK       = "stuck"        # acknowledge never falls
AFTER_RESET = "after_reset"  # an answer started before a reset arrives after it
MISS_FIRST  = "miss_first"   # ignores the next request, then answers as normal


@dataclass
class Handshake:
    cluster: int
    payload: tuple
    req_cycle: int
    ack_cycle: int = None
    req_fall_cycle: int = None
    ack_fall_cycle: int = None
    spurious: bool = False
    extra: dict = field(default_factory=dict)


class FourPhaseResponder(uvm_component):
    """One responder per channel (cluster or core) on a request/acknowledge pair.

    A responder accepts a request on its rising edge, answers after a delay
    whether or not the request is still high (so a timed-out request can be
    answered late), then lowers the acknowledge once the request is low.
    The `cluster` of a Handshake is the channel, a core number for cores.
    """

    REQ = None
    ACK = None
    CHANNELS = NUM_CLUSTERS

    def build_phase(self):
        self.dut = cocotb.top
        channels = self.CHANNELS
        self.mode = [NORMAL] * channels
        self.delay = [6] * channels
        self.late_delay = [400] * channels
        self.fall_delay = [2] * channels
        self.double_gap = 6
        self.double_length = 4
        self.log = []
        self.active = [None] * channels
        self.raised = [None] * channels
        self.countdown = [0] * channels
        self.phase = ["idle"] * channels
        self.ack = [0] * channels
        self.req_prev = 0
        self.phase_rng = None
        self.captured = 0
        self.history = [0, 0]
        self.plant = None
        self._driven = None

    def connect(self, clock):
        self.clock = clock
        clock.samplers.append(self._sample)
        clock.drivers.append(self._drive)

    def set_mode(self, cluster, mode, delay=None):
        self.mode[cluster] = mode
        if delay is not None:
            if mode in (LATE, AFTER_RESET):
                self.late_delay[cluster] = delay
            else:
                self.delay[cluster] = delay

    def answer_delay(self, cluster, payload):
        return self.delay[cluster]

    def completed(self, cluster, payload):
        pass

    def read_payload(self, cluster):
        return ()

    def ack_word(self):
        """Acknowledge pins as the synchronizers capture them at the end of this cycle."""
        return self.captured

    def synced_word(self):
        """Acknowledges as the logic behind the synchronizers sees them in this cycle."""
        return self.history[0]

    def moved(self, cycle, channel, payload, cycles):
        """The output starts towards `payload`, to arrive in `cycles`."""

    def requested(self, cycle, channel, payload):
        """A request rose, answered or not."""

    def handshakes(self, cluster=None):
        return [h for h in self.log if cluster is None or h.cluster == cluster]

    # ========================================================================
    # Sampling and response
    # ========================================================================
    def _sample(self, cycle):
        req = int(getattr(self.dut, self.REQ).value)
        rising = req & ~self.req_prev
        falling = self.req_prev & ~req
        self.req_prev = req
        for cluster in range(self.CHANNELS):
            bit = 1 << cluster
            if rising & bit:
                self._on_request(cycle, cluster)
            if falling & bit:
                shake = self.raised[cluster]
                if shake is not None and shake.req_fall_cycle is None:
                    shake.req_fall_cycle = cycle
            self._step(cycle, cluster, bool(req & bit))

    def _on_request(self, cycle, cluster):
        payload = self.read_payload(cluster)
        shake = Handshake(cluster=cluster, payload=payload, req_cycle=cycle)
        self.log.append(shake)
        self.raised[cluster] = shake

        # A new target for an output still moving to one whose request has fallen is taken up at
        # once, as a real regulator or PLL would. Answering the old target instead would complete
        # the new request with the output somewhere else.
        active = self.active[cluster]
        retarget = (self.phase[cluster] == "busy" and active is not None
                    and active.req_fall_cycle is not None and active.payload != payload)
        if self.phase[cluster] != "idle" and not retarget:
            shake.extra["overlapped"] = self.phase[cluster]
            return
        if retarget:
            active.extra["abandoned"] = cycle
        self.active[cluster] = shake
        self.requested(cycle, cluster, payload)
        mode = self.mode[cluster]
        if mode == MISS_FIRST:
            self.mode[cluster] = NORMAL
        if mode in (NEVER, MISS_FIRST):
            self.phase[cluster] = "ignored"
            return
        self.phase[cluster] = "busy"
        if mode in (LATE, AFTER_RESET):
            self.countdown[cluster] = self.late_delay[cluster]
        else:
            self.countdown[cluster] = self.answer_delay(cluster, payload)
        self.moved(cycle, cluster, payload, self.countdown[cluster])

    def _step(self, cycle, cluster, req):
        phase = self.phase[cluster]
        shake = self.active[cluster]
        if phase == "ignored":
            if not req:
                self.phase[cluster] = "idle"
        elif phase == "busy":
            if self.clock.in_reset and self.mode[cluster] != AFTER_RESET:
                return
            self.countdown[cluster] -= 1
            if self.countdown[cluster] <= 0:
                self.ack[cluster] = 1
                shake.ack_cycle = cycle
                self.completed(cluster, shake.payload)
                self.phase[cluster] = "acked"
        elif phase == "acked":
            if not req and self.mode[cluster] != STUCK:
                self.countdown[cluster] = self.fall_delay[cluster]
                self.phase[cluster] = "falling"
        elif phase == "falling":
            self.countdown[cluster] -= 1
            if self.countdown[cluster] <= 0:
                self.ack[cluster] = 0
                shake.ack_fall_cycle = cycle
                if self.mode[cluster] == DOUBLE and not shake.spurious:
                    self.countdown[cluster] = self.double_gap
                    self.phase[cluster] = "double_wait"
                else:
                    self.phase[cluster] = "idle"
        elif phase == "double_wait":
            self.countdown[cluster] -= 1
            if self.countdown[cluster] <= 0:
                echo = Handshake(cluster=cluster, payload=shake.payload, req_cycle=None,
                                 ack_cycle=cycle, spurious=True)
                self.log.append(echo)
                self.active[cluster] = echo
                self.ack[cluster] = 1
                self.countdown[cluster] = self.double_length
                self.phase[cluster] = "double_high"
        elif phase == "double_high":
            self.countdown[cluster] -= 1
            if self.countdown[cluster] <= 0:
                self.ack[cluster] = 0
                shake.ack_fall_cycle = cycle
                self.phase[cluster] = "idle"

    def release_stuck(self, cluster):
        """Let a stuck acknowledge fall, as a repaired regulator would."""
        self.mode[cluster] = NORMAL
        if self.phase[cluster] == "acked":
            self.countdown[cluster] = self.fall_delay[cluster]
            self.phase[cluster] = "falling"

    def on_reset(self):
        """A reset drops every request. Answers in flight finish by mode."""
        for cluster in range(self.CHANNELS):
            if self.phase[cluster] == "busy" and self.mode[cluster] != AFTER_RESET:
                self.phase[cluster] = "idle"
                self.ack[cluster] = 0
            elif self.phase[cluster] == "ignored":
                self.phase[cluster] = "idle"

    def _drive(self, cycle):
        self.history = [self.history[1], self.captured]
        word = 0
        for cluster in range(self.CHANNELS):
            word |= self.ack[cluster] << cluster
        if self._driven is not None and self._driven != self.captured:
            self.captured = self._driven
        if word == self._driven:
            return
        if self.phase_rng is None:
            getattr(self.dut, self.ACK).value = word
            self.captured = word
        else:
            # A change placed after the next rising edge is captured one cycle later
            half = CLOCK_PERIOD_PS // 2
            offset = self.phase_rng.choice([self.phase_rng.randrange(1, half - 2),
                                            self.phase_rng.randrange(half + 2, CLOCK_PERIOD_PS - 2)])
            if offset < half:
                self.captured = word
            cocotb.start_soon(self._drive_later(offset, word))
        self._driven = word

    async def _drive_later(self, offset, word):
        await Timer(offset, unit="ps")
        getattr(self.dut, self.ACK).value = word


class RegulatorResponder(FourPhaseResponder):
    """Voltage rails. The delay grows with the code step and the slew setting."""

    REQ = "volt_req"
    ACK = "volt_done"

    def build_phase(self):
        super().build_phase()
        self.vcode = [BOOT_VCODE] * NUM_CLUSTERS
        self.base_delay = 4
        self.step_cycles = 1

    def read_payload(self, cluster):
        target = (int(self.dut.volt_target.value) >> (8 * cluster)) & 0xFF
        slew = (int(self.dut.volt_slew.value) >> (3 * cluster)) & 0x7
        return (target, slew)

    def answer_delay(self, cluster, payload):
        target, slew = payload
        step = abs(target - self.vcode[cluster])
        return self.base_delay + ((step * self.step_cycles) >> slew)

    def completed(self, cluster, payload):
        self.vcode[cluster] = payload[0]

    def moved(self, cycle, cluster, payload, cycles):
        if self.plant is not None:
            self.plant.move_rail(cluster, cycle, payload[0], cycles)


class CoreRegulatorResponder(FourPhaseResponder):
    """Core regulators, one per core, fed from the cluster rail.

    `delay` is the settling time of each core and `step_cycles` the cycles
    added per code of the step. A core that does not answer (never, or the
    first attempt of miss-first) leaves its output where it was.
    """

    REQ = "core_vreq"
    ACK = "core_vdone"
    CHANNELS = NUM_CORES

    def build_phase(self):
        super().build_phase()
        self.vcode = [BOOT_CORE_VCODE] * NUM_CORES
        self.delay = [4] * NUM_CORES
        self.step_cycles = 1

    def read_payload(self, core):
        return ((int(self.dut.core_vtarget.value) >> (8 * core)) & 0xFF,)

    def answer_delay(self, core, payload):
        return self.delay[core] + abs(payload[0] - self.vcode[core]) * self.step_cycles

    def completed(self, core, payload):
        self.vcode[core] = payload[0]

    def moved(self, cycle, core, payload, cycles):
        if self.plant is not None:
            self.plant.move_core(core, cycle, payload[0], cycles)


class PllResponder(FourPhaseResponder):
    """Cluster PLLs. Lock follows a fixed delay."""

    REQ = "freq_req"
    ACK = "freq_lock"

    def build_phase(self):
        super().build_phase()
        self.ratio = [BOOT_RATIO] * NUM_CLUSTERS

    def read_payload(self, cluster):
        return ((int(self.dut.freq_ratio.value) >> (8 * cluster)) & 0xFF,)

    def completed(self, cluster, payload):
        self.ratio[cluster] = payload[0]
        if self.plant is not None:
            self.plant.pll_locked(cluster, payload[0])

    def requested(self, cycle, cluster, payload):
        if self.plant is not None:
            self.plant.pll_request(cluster, payload[0])
