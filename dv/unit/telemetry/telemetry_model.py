# ============================================================================
# telemetry_model.py : cycle model of the telemetry unit
# ============================================================================

from dataclasses import dataclass, field

NUM_CLUSTERS = 8
LOG_DEPTH = 32
ENERGY_MASK = (1 << 64) - 1
WORD_MASK = (1 << 32) - 1
DROPS_MAX = 0xFFFF
LEVEL_MASK = 0x3F
LEVEL_RESET = 16
SRC_LIMIT = 0
SRC_TELEMETRY = 1

# Word offsets in the telemetry page (byte offset 0xC00 + 4 x word)
WORD_POP = 16
WORD_COUNT = 17
WORD_DROPS = 18
WORD_LEVEL = 19
READABLE = set(range(20))
WRITABLE = {WORD_DROPS, WORD_LEVEL}


def energy_low_word(cluster):
    return 2 * cluster


def energy_high_word(cluster):
    return 2 * cluster + 1


@dataclass
class CycleInputs:
    epoch_last: int = 0
    ready: int = 1
    rsp_valid: int = 0
    rsp_src: int = 0
    rsp_tag: int = 0
    rsp_res: int = 0
    rec_valid: int = 0
    rec: int = 0
    rec_lost: int = 0
    setup: int = 0
    read: int = 0
    write: int = 0
    word: int = 0
    wdata: int = 0


@dataclass
class CycleOutputs:
    req_valid: int
    req_tag: int
    rdata: int
    late_rdata: int
    error: int
    log_level: int
    log_drop: int


def is_low_word(word):
    return word < 16 and word % 2 == 0


def is_high_word(word):
    return word < 16 and word % 2 == 1


@dataclass
class TelemetryModel:
    """Cycle model of the telemetry unit as its section specifies it.

    Counters are kept as half-words, as the register file holds them. The
    read port serves, in priority order, a low-word read in its setup phase,
    the holding-register fetch forced by a high-word read, the two steps of
    an update (low half, then high half with the low-half write), and a
    holding-register fetch in a free cycle.
    """
    halves: list = field(default_factory=lambda: [0] * (2 * NUM_CLUSTERS))
    hold: int = 0
    hold_pending: bool = False
    hold_cluster: int = 0
    hold_fill: bool = False
    port_value: int = 0
    step_state: str = "idle"
    adder: int = 0
    carry: int = 0
    cluster: int = 0
    high_stage: bool = False
    outstanding: bool = False
    log: list = field(default_factory=list)
    drops: int = 0
    level: int = LEVEL_RESET
    request_active: bool = False
    request_cluster: int = 0
    pop_armed: bool = False
    low_writes: list = field(default_factory=list)

    @property
    def energy(self):
        return [(self.halves[2 * c + 1] << 32) | self.halves[2 * c] for c in range(NUM_CLUSTERS)]

    def set_energy(self, cluster, value):
        self.halves[2 * cluster] = value & WORD_MASK
        self.halves[2 * cluster + 1] = (value >> 32) & WORD_MASK

    def request_open(self):
        return self.request_active and not self.outstanding and self.step_state != "low"

    # ------------------------------------------------------------------------
    # Values seen during a cycle
    # ------------------------------------------------------------------------
    def read_word(self, word):
        if word < 16:
            return 0
        if word == WORD_POP:
            return self.log[0] if self.log else 0
        if word == WORD_COUNT:
            return len(self.log)
        if word == WORD_DROPS:
            return self.drops
        if word == WORD_LEVEL:
            return self.level
        return 0

    def outputs(self, inputs):
        dropped = self.dropped(inputs)
        error = (inputs.read and inputs.word not in READABLE) or \
                (inputs.write and inputs.word not in WRITABLE)
        late = 0
        if inputs.read and is_low_word(inputs.word):
            late = self.port_value
        elif inputs.read and is_high_word(inputs.word):
            late = self.port_value if self.hold_fill else self.hold
        return CycleOutputs(
            req_valid=int(self.request_open()),
            req_tag=self.request_cluster,
            rdata=self.read_word(inputs.word),
            late_rdata=late,
            error=int(bool(error)),
            log_level=int(self.level != 0 and len(self.log) >= self.level),
            log_drop=int(inputs.rec_lost + dropped > 0))

    def popping(self, inputs):
        return bool(inputs.read and inputs.word == WORD_POP and self.pop_armed)

    def dropped(self, inputs):
        return int(bool(inputs.rec_valid and len(self.log) == LOG_DEPTH
                        and not self.popping(inputs)))

    # ------------------------------------------------------------------------
    # Clock edge at the end of the cycle
    # ------------------------------------------------------------------------
    def step(self, inputs):
        popping = self.popping(inputs)
        dropped = self.dropped(inputs)

        self.step_energy(inputs)

        # Log
        armed_next = bool(inputs.setup and inputs.word == WORD_POP and self.log)
        if popping:
            self.log.pop(0)
        if inputs.rec_valid and not dropped:
            self.log.append(inputs.rec & WORD_MASK)
        self.pop_armed = armed_next

        # Lost records and level
        lost = inputs.rec_lost + dropped
        if inputs.write and inputs.word == WORD_DROPS:
            self.drops = lost
        else:
            self.drops = min(self.drops + lost, DROPS_MAX)
        if inputs.write and inputs.word == WORD_LEVEL:
            self.level = inputs.wdata & LEVEL_MASK

    # ------------------------------------------------------------------------
    # Counters, adder and holding register at the edge that ends the cycle
    # ------------------------------------------------------------------------
    def step_energy(self, inputs):
        response = bool(inputs.rsp_valid and inputs.rsp_src == SRC_TELEMETRY)
        low_setup = bool(inputs.setup and is_low_word(inputs.word))
        hold_forced = bool(inputs.setup and is_high_word(inputs.word) and self.hold_pending)
        bus_port = low_setup or hold_forced
        low_wanted = self.step_state == "low" or response
        high_wanted = self.step_state in ("sum", "high")
        low_go = low_wanted and not bus_port
        high_go = high_wanted and not bus_port
        hold_free = self.hold_pending and not (bus_port or low_wanted or high_wanted)
        hold_serve = hold_forced or hold_free or \
            (high_go and self.hold_pending and self.cluster == self.hold_cluster)
        response_cluster = inputs.rsp_tag % NUM_CLUSTERS
        stored = self.port_value
        taken = self.request_open() and inputs.ready

        # Read port
        if low_setup:
            address = 2 * (inputs.word // 2)
        elif hold_forced:
            address = 2 * self.hold_cluster + 1
        elif low_go:
            address = 2 * (response_cluster if response else self.cluster)
        elif high_go:
            address = 2 * self.cluster + 1
        elif hold_free:
            address = 2 * self.hold_cluster + 1
        else:
            address = None
        read_value = self.halves[address] if address is not None else 0

        # Write port
        low_sum = stored + self.adder
        if self.high_stage:
            self.halves[2 * self.cluster + 1] = (stored + self.carry) & WORD_MASK
        elif high_go:
            value = low_sum if self.step_state == "sum" else self.adder
            self.halves[2 * self.cluster] = value & WORD_MASK
            self.low_writes.append(self.cluster)

        # Adder and step
        if response:
            self.adder = inputs.rsp_res & WORD_MASK
        elif self.step_state == "sum":
            self.adder = low_sum & WORD_MASK
            self.carry = low_sum >> 32
        if self.step_state == "idle" and response:
            self.step_state = "sum" if low_go else "low"
        elif self.step_state == "low" and low_go:
            self.step_state = "sum"
        elif self.step_state == "sum":
            self.step_state = "idle" if high_go else "high"
        elif self.step_state == "high" and high_go:
            self.step_state = "idle"
        if response:
            self.cluster = response_cluster
        self.high_stage = high_go

        # Holding register
        if self.hold_fill:
            self.hold = stored
        if low_setup:
            self.hold_pending = True
            self.hold_cluster = inputs.word // 2
        elif hold_serve:
            self.hold_pending = False
        self.hold_fill = hold_serve
        self.port_value = read_value

        # Requests
        if response:
            self.outstanding = False
        if taken:
            self.outstanding = True
        if inputs.epoch_last:
            self.request_active = True
            self.request_cluster = 0
        elif taken:
            self.request_active = self.request_cluster != NUM_CLUSTERS - 1
            self.request_cluster = (self.request_cluster + 1) % NUM_CLUSTERS
