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
    error: int
    log_level: int
    log_drop: int


@dataclass
class TelemetryModel:
    energy: list = field(default_factory=lambda: [0] * NUM_CLUSTERS)
    hold: int = 0
    log: list = field(default_factory=list)
    drops: int = 0
    level: int = LEVEL_RESET
    request_active: bool = False
    request_cluster: int = 0
    pop_armed: bool = False
    landing: list = field(default_factory=list)

    # ------------------------------------------------------------------------
    # Values seen during a cycle
    # ------------------------------------------------------------------------
    def read_word(self, word):
        if word < 16:
            cluster = word // 2
            return self.hold if word % 2 else self.energy[cluster] & WORD_MASK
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
        return CycleOutputs(
            req_valid=int(self.request_active),
            req_tag=self.request_cluster,
            rdata=self.read_word(inputs.word),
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

        # Energy: a response lands on the edge that ends the cycle after it
        landing = self.landing
        self.landing = []
        if inputs.rsp_valid and inputs.rsp_src == SRC_TELEMETRY:
            self.landing.append((inputs.rsp_tag % NUM_CLUSTERS, inputs.rsp_res & WORD_MASK))
        hold_next = self.hold
        if inputs.setup and inputs.word < 16 and inputs.word % 2 == 0:
            hold_next = self.energy[inputs.word // 2] >> 32
        for cluster, addend in landing:
            self.energy[cluster] = (self.energy[cluster] + addend) & ENERGY_MASK
        self.hold = hold_next

        # Requests
        if inputs.epoch_last:
            self.request_active = True
            self.request_cluster = 0
        elif self.request_active and inputs.ready:
            self.request_active = self.request_cluster != NUM_CLUSTERS - 1
            self.request_cluster = (self.request_cluster + 1) % NUM_CLUSTERS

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
