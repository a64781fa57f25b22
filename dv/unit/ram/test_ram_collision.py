# ============================================================================
# test_ram_collision.py : read of the word written in the same cycle
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.regression import SimFailure
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_PERIOD_PS = 3126


@cocotb.test(expect_error=SimFailure)
async def test_read_during_write_stops(dut):
    """The model's same-word assertion stops the simulation."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
    dut.write_en_i.value = 0
    dut.read_en_i.value = 0
    dut.write_mask_i.value = 0
    dut.write_data_i.value = 0
    dut.write_addr_i.value = 0
    dut.read_addr_i.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)

    # Different words in one cycle are allowed
    dut.write_en_i.value = 1
    dut.write_addr_i.value = 6
    dut.write_mask_i.value = 0xFFFF_FFFF
    dut.read_en_i.value = 1
    dut.read_addr_i.value = 7
    await FallingEdge(dut.clk)
    dut.read_addr_i.value = 6
    await ClockCycles(dut.clk, 4)
