# ============================================================================
# agents.py : core, sensor and platform input agents
# ============================================================================

import cocotb
from pyuvm import uvm_component

NUM_CORES         = 32
NUM_CLUSTERS      = 8
CORES_PER_CLUSTER = 4
NUM_SENSORS       = 8
NUM_EVENTS        = 8
MARGIN_W          = 6
EVENT_INC_W       = 3
THERMAL_W         = 10
MARGIN_MAX        = (1 << MARGIN_W) - 1


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


class CoreAgent(uvm_component):
    """Drives margin codes and event increments, one packed write per change.

    Margin codes are held as a list of 32 codes. A schedule of future codes
    can be queued by cycle. Event increments come either from a constant word
    or from a pattern of packed words replayed one per cycle.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.margin = [MARGIN_MAX] * NUM_CORES
        self.margin_schedule = {}
        self.event_word = 0
        self.event_pattern = None
        self.event_pattern_start = 0
        self.event_source = None
        self._margin_driven = None
        self._event_driven = None

    def connect(self, clock):
        self.clock = clock
        clock.drivers.append(self._drive)

    # ========================================================================
    # Margin codes
    # ========================================================================
    def set_margin(self, core, code):
        self.margin[core] = code

    def set_all_margin(self, code):
        self.margin = [code] * NUM_CORES

    def schedule_margin(self, cycle, core, code):
        """Drive `code` on `core` so the input register captures it at the edge that ends `cycle`."""
        self.margin_schedule.setdefault(cycle, []).append((core, code))

    # ========================================================================
    # Event increments
    # ========================================================================
    def set_events(self, increments):
        """Constant increments, increments[core][event] each 0..7."""
        self.event_pattern = None
        self.event_source = None
        self.event_word = pack([pack(row, EVENT_INC_W) for row in increments], NUM_EVENTS * EVENT_INC_W)

    def set_event_pattern(self, words, start_cycle=None):
        """Replay packed 768-bit words one per cycle, wrapping at the end."""
        self.event_source = None
        self.event_pattern = list(words)
        self.event_pattern_start = self.clock.cycle + 1 if start_cycle is None else start_cycle

    def set_event_source(self, source):
        """source(cycle) returns the packed word to drive for that cycle."""
        self.event_pattern = None
        self.event_source = source

    @property
    def driven_events(self):
        """Packed increments on the port in this cycle."""
        return self._event_driven or 0

    @staticmethod
    def pack_events(increments):
        return pack([pack(row, EVENT_INC_W) for row in increments], NUM_EVENTS * EVENT_INC_W)

    # ========================================================================
    # Driver
    # ========================================================================
    def _drive(self, cycle):
        for core, code in self.margin_schedule.pop(cycle, ()):
            self.margin[core] = code
        word = pack(self.margin, MARGIN_W)
        if word != self._margin_driven:
            self.dut.margin_code.value = word
            self._margin_driven = word

        if self.event_source is not None:
            events = self.event_source(cycle)
        elif self.event_pattern:
            events = self.event_pattern[(cycle - self.event_pattern_start) % len(self.event_pattern)]
        else:
            events = self.event_word
        if events != self._event_driven:
            self.dut.event_inc.value = events
            self._event_driven = events


class SensorAgent(uvm_component):
    """Drives thermal codes, their valid bits and the external throttle pin."""

    def build_phase(self):
        self.dut = cocotb.top
        self.code = [300] * NUM_SENSORS
        self.valid = [1] * NUM_SENSORS
        self.ext_throttle = 0
        self.schedule = {}
        self._driven = None

    def connect(self, clock):
        self.clock = clock
        clock.drivers.append(self._drive)

    def set_code(self, sensor, code, valid=1):
        self.code[sensor] = code
        self.valid[sensor] = valid

    def set_all(self, code, valid=1):
        self.code = [code] * NUM_SENSORS
        self.valid = [valid] * NUM_SENSORS

    def set_ext_throttle(self, value):
        self.ext_throttle = value

    def at(self, cycle, action):
        """Run action() as the inputs for `cycle` are driven."""
        self.schedule.setdefault(cycle, []).append(action)

    def _drive(self, cycle):
        for action in self.schedule.pop(cycle, ()):
            action()
        state = (tuple(self.code), tuple(self.valid), self.ext_throttle)
        if state != self._driven:
            self.dut.thermal_code.value = pack(self.code, THERMAL_W)
            self.dut.thermal_valid.value = pack(self.valid, 1)
            self.dut.ext_throttle_in.value = self.ext_throttle
            self._driven = state
