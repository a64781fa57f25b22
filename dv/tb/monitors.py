# ============================================================================
# monitors.py : output port monitor and scoreboard base
# ============================================================================

import cocotb
from pyuvm import uvm_component

from .agents import NUM_CORES, unpack
from .failures import FailureTally, raise_failures

THROTTLE_W = 3


class PortMonitor(uvm_component):
    """Samples the fast-path and platform outputs once per cycle.

    The latest values are kept as attributes, and every change is logged as
    (cycle, value) so checkers can replay a run after the fact.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.throttle_word = 0
        self.throttle = [0] * NUM_CORES
        self.stretch = 0
        self.ext_out = 0
        self.irq = 0
        self.throttle_log = []
        self.stretch_log = []
        self.ext_out_log = []
        self.irq_log = []

    def connect(self, clock):
        self.clock = clock
        clock.samplers.append(self._sample)

    def _sample(self, cycle):
        dut = self.dut
        word = int(dut.issue_throttle.value)
        if word != self.throttle_word:
            self.throttle_word = word
            self.throttle = unpack(word, THROTTLE_W, NUM_CORES)
            self.throttle_log.append((cycle, self.throttle))
        stretch = int(dut.clock_stretch.value)
        if stretch != self.stretch:
            self.stretch = stretch
            self.stretch_log.append((cycle, stretch))
        ext_out = int(dut.ext_throttle_out.value)
        if ext_out != self.ext_out:
            self.ext_out = ext_out
            self.ext_out_log.append((cycle, ext_out))
        irq = int(dut.irq.value)
        if irq != self.irq:
            self.irq = irq
            self.irq_log.append((cycle, irq))

    def cluster_throttle(self, cluster):
        return self.throttle[cluster * 4:(cluster + 1) * 4]

    def stretch_of(self, cluster):
        return (self.stretch >> cluster) & 1


class Scoreboard(uvm_component):
    """Collects mismatches between the design and a model, counted by kind.

    Subclasses call `compare` or `fail` with a short fixed kind. A test ends
    with `check`, which raises if anything was recorded, with one line
    `checker: kind: detail` per kind. Every enabled scoreboard is also swept
    by `final_report` when the test body returns, so a mismatch is never left
    unreported.
    """

    def build_phase(self):
        self.failures = FailureTally(self.get_name())
        self.compared = 0
        self.enabled = True

    def compare(self, what, seen, expected, kind):
        self.compared += 1
        if seen != expected:
            self.failures.add(kind, f"{what}: seen {seen}, expected {expected}")

    def fail(self, kind, detail):
        self.failures.add(kind, detail)

    def report(self):
        """Failure lines, one per kind, after logging the first details."""
        for line in self.failures.details[:20]:
            self.logger.error(line)
        return self.failures.lines()

    def check_report(self):
        lines = self.report()
        if not self.compared:
            lines.append(f"{self.get_name()}: nothing compared: the scoreboard made no check")
        return lines

    def check(self):
        raise_failures(self.check_report())

    def final_report(self):
        """Mismatches still recorded at the end of a test.

        Unlike `check`, a scoreboard that compared nothing passes here,
        because a test may not exercise the unit it watches.
        """
        return self.report() if self.enabled else []

    def final_check(self):
        raise_failures(self.final_report())
