# ============================================================================
# bench.py : clock, reset and cycle loop for the fast-path unit tests
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_PERIOD_PS = 3126
RESET_CYCLES = 3


async def start(dut, drive_idle):
    """Leave the bench at the falling edge of cycle 0, the first cycle out of reset.

    Inputs are driven at the falling edge of a cycle and outputs are read in
    the read-only phase after it, so both belong to that cycle.
    """
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
    dut.rst_n.value = 0
    drive_idle()
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def settle():
    await ReadOnly()


async def next_cycle(dut):
    await FallingEdge(dut.clk)
