# ============================================================================
# clocking.py : clock, reset, cycle count and watchdog
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge
from pyuvm import uvm_component

CLOCK_PERIOD_PS   = 3126
RESET_SYNC_STAGES = 2
EPOCH_CYCLES      = 320


class WatchdogExpired(Exception):
    pass


class ClockReset(uvm_component):
    """Owns the clock, rst_n and the one per-cycle loop of the testbench.

    Cycle n starts at the n-th rising edge. Every port is sampled and every
    input is driven at the falling edge inside the cycle, so a value driven in
    cycle n is captured by the design at the edge that starts cycle n + 1.
    """

    def build_phase(self):
        self.dut = cocotb.top

        # Reset is written at once, not at the next ReadWrite phase, because
        # the first evaluation at time zero can see a rising clock edge from
        # the randomized initial state, and it must find rst_n already low.
        self.dut.rst_n.value = Immediate(0)
        self.dut.clk.value = Immediate(0)

        self.cycle = -1
        self.samplers = []
        self.listeners = []
        self.drivers = []
        self.checkers = []
        self.watchdog_limit = None
        self.in_reset = True
        self.reset_count = 0
        self.release_cycle = None
        self._tick = Event()

    def start(self):
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(self._loop())

    def set_watchdog(self, cycles):
        """Fail the test once the cycle count passes `cycles` from now."""
        self.watchdog_limit = self.cycle + cycles

    # ========================================================================
    # Per-cycle loop
    # ========================================================================
    async def _loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if self.watchdog_limit is not None and self.cycle > self.watchdog_limit:
                raise WatchdogExpired(f"watchdog expired at cycle {self.cycle}")
            if self.in_reset and self.release_cycle is not None and self.cycle >= self.release_cycle:
                self.in_reset = False

            for sample in self.samplers:
                sample(self.cycle)
            for listen in self.listeners:
                listen(self.cycle)
            for drive in self.drivers:
                drive(self.cycle)
            for check in self.checkers:
                check(self.cycle)

            tick = self._tick
            self._tick = Event()
            tick.set()

    async def next_cycle(self):
        """Return in the next cycle, once the loop has sampled and driven."""
        await self._tick.wait()

    async def cycles(self, count):
        await self.until(self.cycle + count)

    async def until(self, cycle):
        """Return in `cycle`, once the loop has sampled and driven."""
        while self.cycle < cycle:
            await self._tick.wait()

    # ========================================================================
    # Reset
    # ========================================================================
    def assert_reset(self):
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.release_cycle = None
        self.reset_count += 1

    async def reset(self, cycles=8):
        """Hold rst_n low for `cycles` cycles and release it at a falling edge.

        Returns the first cycle in which the synchronized reset is released.
        """
        await self.next_cycle()
        self.assert_reset()
        await self.cycles(cycles)
        self.release()
        await self.until(self.release_cycle)
        return self.release_cycle

    def release(self):
        """Raise rst_n now, in the falling-edge phase. Returns the first cycle out of reset."""
        self.dut.rst_n.value = 1
        self.release_cycle = self.cycle + RESET_SYNC_STAGES
        return self.release_cycle

    # ========================================================================
    # Timing base
    # ========================================================================
    def epoch_cycle(self, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        return (cycle - self.release_cycle) % EPOCH_CYCLES

    def epoch(self, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        return (cycle - self.release_cycle) // EPOCH_CYCLES

    def cycle_of(self, epoch, epoch_cycle):
        return self.release_cycle + epoch * EPOCH_CYCLES + epoch_cycle

    async def until_epoch_cycle(self, epoch_cycle):
        """Wait for the next cycle whose epoch cycle is `epoch_cycle`."""
        target = self.cycle_of(self.epoch(), epoch_cycle)
        if target <= self.cycle:
            target += EPOCH_CYCLES
        await self.until(target)
        return target
