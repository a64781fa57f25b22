# ============================================================================
# apb.py : APB4 agent around cocotbext-apb
# ============================================================================

import logging
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Lock
from cocotbext.apb import Apb4Bus, ApbMaster, ApbProt
from pyuvm import uvm_component

SEED_APB_MASTER = 0x5EED_0A9B
DEFAULT_PROT    = ApbProt.NONSECURE


@dataclass
class ApbTransfer:
    cycle: int
    write: bool
    addr: int
    wdata: int
    strb: int
    rdata: int
    error: bool
    setup: int = None
    spans_reset: bool = False

    @property
    def effective(self):
        """No PSLVERR, and no reset from the setup phase to completion."""
        return not self.error and not self.spans_reset


class ApbAgent(uvm_component):
    """Firmware port: reads and writes that return PSLVERR instead of raising.

    The master is given the bus without pslverr, so it never raises on an
    error response. The agent samples pslverr itself in the cycle the transfer
    completes and keeps a log of every completed transfer. Like the master,
    it samples at the falling edge, so a reset meant to meet an access phase
    must be asserted before the falling edge of that cycle.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.clock = None
        self.transfers = []
        self.ready_in_reset = []
        self._lock = Lock()
        self.master = None
        self.last = None
        self._setup = None
        self._spans_reset = False

    def connect(self, clock):
        self.clock = clock
        clock.samplers.append(self._sample)

    def start(self):
        bus = Apb4Bus(self.dut, optional_signals=["penable", "pstrb", "pprot"])
        self.master = ApbMaster(bus, self.dut.clk, timeout_max=64, seednum=SEED_APB_MASTER)
        self.master.log.setLevel(logging.WARNING)

    def _sample(self, cycle):
        dut = self.dut
        if self.clock.in_reset and int(dut.pready.value):
            self.ready_in_reset.append(cycle)

        # Setup phase and any reset cycle up to completion
        if int(dut.psel.value) and not int(dut.penable.value):
            self._setup = cycle
            self._spans_reset = self.clock.in_reset
        elif int(dut.psel.value) and self.clock.in_reset:
            self._spans_reset = True

        if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
            self.transfers.append(ApbTransfer(
                cycle=cycle,
                write=bool(int(dut.pwrite.value)),
                addr=int(dut.paddr.value),
                wdata=int(dut.pwdata.value),
                strb=int(dut.pstrb.value),
                rdata=int(dut.prdata.value),
                error=bool(int(dut.pslverr.value)),
                setup=self._setup,
                spans_reset=self._spans_reset,
            ))

    # ========================================================================
    # Transfers
    # ========================================================================
    async def _complete(self, count):
        """Wait, within the same time step if need be, for the sampler to log the transfer."""
        while len(self.transfers) == count:
            await self.clock.next_cycle()
        self.last = self.transfers[-1]
        return self.last

    async def write(self, addr, data, strb=0xF, prot=DEFAULT_PROT):
        """Write one word. Returns PSLVERR."""
        async with self._lock:
            count = len(self.transfers)
            await self.master.write(addr, data & 0xFFFF_FFFF, strb=strb, prot=prot)
            error = bool(int(self.dut.pslverr.value))
            await self._complete(count)
            return error

    async def read(self, addr, prot=DEFAULT_PROT):
        """Read one word. Returns (data, PSLVERR)."""
        async with self._lock:
            count = len(self.transfers)
            raw = await self.master.read(addr, prot=prot)
            error = bool(int(self.dut.pslverr.value))
            await self._complete(count)
            return int.from_bytes(raw, "little"), error

    async def write_accepted_in(self, cycle, addr, data, strb=0xF, hold_from=None):
        """Write so that the access phase falls in `cycle`.

        The master starts the setup phase at the rising edge after it is
        handed a transfer, so the transfer is queued two cycles ahead. With
        `hold_from` the bus is taken in that cycle and kept idle up to the
        write, so transfers queued in between wait behind it.
        """
        if hold_from is None:
            await self.clock.until(cycle - 2)
            error = await self.write(addr, data, strb)
        else:
            await self.clock.until(hold_from)
            async with self._lock:
                await self.clock.until(cycle - 2)
                count = len(self.transfers)
                await self.master.write(addr, data & 0xFFFF_FFFF, strb=strb, prot=DEFAULT_PROT)
                error = bool(int(self.dut.pslverr.value))
                await self._complete(count)
        assert self.last.cycle == cycle and self.last.addr == addr, (
            f"APB write to 0x{addr:03x} completed in cycle {self.last.cycle}, wanted {cycle}")
        return error

    async def read_accepted_in(self, cycle, addr):
        await self.clock.until(cycle - 2)
        data, error = await self.read(addr)
        assert self.last.cycle == cycle and self.last.addr == addr, (
            f"APB read of 0x{addr:03x} completed in cycle {self.last.cycle}, wanted {cycle}")
        return data, error

    def abort(self):
        """Drop a transfer cut short by reset and idle the bus."""
        self.master.clear()
        self.master._restart()
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        if self._lock.locked():
            self._lock.release()
