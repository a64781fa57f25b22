# ============================================================================
# env.py : Chambal-PCU environment, base test and Tb handle
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge, Timer
import pyuvm
from pyuvm import uvm_env, uvm_test

from model.dvfs import CORES_PER_CLUSTER, NUM_CLUSTERS
from model.plant import Plant
from model.regs import RegisterMap

from .agents import CoreAgent, SensorAgent
from .apb import ApbAgent
from .clocking import EPOCH_CYCLES, ClockReset
from .failures import raise_failures
from .monitors import PortMonitor, Scoreboard
from .responders import CoreRegulatorResponder, PllResponder, RegulatorResponder
from .scoreboards import (STATUS_BITS, DvfsScoreboard, FastPathScoreboard, IrqScoreboard,
                          ReleaseChecker, status_kind)
from .telemetry import TelemetryScoreboard

DEFAULT_WATCHDOG_CYCLES = 200_000
CORE_MASK               = (1 << CORES_PER_CLUSTER) - 1
IRQ_WORDS = ("IRQ_ENABLE", "DVFS_TIMEOUT_COUNT", "POWER_OVERRUN_COUNT", "LIMIT_OVERRUN_COUNT")


# ============================================================================
# Core rails
# ============================================================================
class CoreDvfsScoreboard(DvfsScoreboard):
    """DVFS scoreboard with the core rails.

    The core dones are handed to the model before each step, and the core
    requests and payloads are compared with the model and checked for
    ordering before the cluster ports.
    """

    core_req_prev = 0

    def _check(self, cycle):
        tb = self.tb
        if tb.clock.in_reset:
            self.core_req_prev = 0
        elif self.enabled:
            self._check_cores(cycle)
        super()._check(cycle)

    def _check_cores(self, cycle):
        tb = self.tb
        model = self.model
        core_req = int(tb.dut.core_vreq.value)
        core_target = int(tb.dut.core_vtarget.value)
        settings = self._settings()
        previous = self.previous_settings or settings
        self.ordering.cores(cycle, previous, core_req, core_target, tb.core_regulators.ack_word(),
                            table_now=settings, stale=self.stale_cluster)

        # A follower takes new core steps from the ports, as it takes the other requests
        rising = core_req & ~self.core_req_prev
        self.core_req_prev = core_req
        if model.follow and rising:
            visit = cycle - tb.clock.release_cycle - 1
            for cluster, state in enumerate(model.clusters):
                bits = rising >> (CORES_PER_CLUSTER * cluster) & CORE_MASK
                if bits and not state.core_step:
                    payloads = {index: core_target >> (8 * (CORES_PER_CLUSTER * cluster + index)) & 0xFF
                                for index in range(CORES_PER_CLUSTER) if bits >> index & 1}
                    self.adopted += model.adopt_cores(visit, cluster, payloads)

        # Model against the ports
        expected = model.core_ports()
        if self.compare_model and (core_req, core_target) != expected:
            self.fail("core ports differ from the model",
                      f"cycle {cycle} (local {cycle - tb.clock.release_cycle}): core_vreq "
                      f"{core_req:08x}/{expected[0]:08x} core_vtarget {core_target:064x}/"
                      f"{expected[1]:064x}")
        model.core_done = tb.core_regulators.synced_word()

    def status_snapshot(self):
        words = super().status_snapshot()
        model = self.model
        busy = sum(int(state.busy) << cluster for cluster, state in enumerate(model.clusters))
        words["DVFS_STATE"] = (words["DVFS_STATE"] & ~0xFF) | busy
        words.update(model.core_status())
        return words


class SupplyChecker(Scoreboard):
    """Runs the supply check of the plant in every cycle out of reset.

    The plant takes the active table bank at every commit. Its own dropout
    is set by the test, at or below the smallest DVFS_DROPOUT it programs.
    Every fault is counted by kind, so one that first shows after many of
    another kind is still reported. Cycles without the need check are
    counted and reported at the end.

    A cluster that the DVFS model shows faulted issues no voltage request, so
    it is exempt from the need check until its ports have been quiet for
    quiet_cycles after the clear. Its new PLL requests must stay at or below
    SAFE_RATIO instead, checked here for a model that follows the ports and
    by the port comparison for one that decides them. The visit that raises
    a request reads SAFE_RATIO in the cycle before it, two cycles before the
    request is seen.
    """

    def attach(self, tb):
        self.tb = tb
        self.plant = tb.plant
        self.in_reset = True
        self.check_need = True
        self.freq_req_before = 0
        self.safe_before = [None, None]
        self.safe_checks = 0
        tb.clock.checkers.append(self._check)

    def _check(self, cycle):
        tb = self.tb
        if tb.clock.in_reset:
            if not self.in_reset:
                self.plant.reset_supplies(cycle)
            self.in_reset = True
            return
        if self.in_reset:
            self.in_reset = False
            self.plant.reset_supplies(cycle)
            self.freq_req_before = 0
            self.safe_before = [None, None]
        settings = tb.dvfs._settings()
        self.plant.set_bank(cycle, settings)
        dut = tb.dut
        freq_req = int(dut.freq_req.value)
        busy = (int(dut.volt_req.value) | freq_req | tb.regulators.ack_word()
                | tb.plls.ack_word())
        cores = int(dut.core_vreq.value) | tb.core_regulators.ack_word()
        faults = self.faults()
        for cluster in range(NUM_CLUSTERS):
            self.plant.set_fault(cluster, faults[cluster])
            active = busy >> cluster & 1 or cores >> (CORES_PER_CLUSTER * cluster) & CORE_MASK
            self.plant.cluster_activity(cluster, bool(active))
        self.compared += 1
        rising = freq_req & ~self.freq_req_before
        self.freq_req_before = freq_req
        safe = self.safe_before[0]
        self.safe_before = [self.safe_before[1], settings["safe_ratio"]]
        if not self.enabled:
            return
        if rising and tb.dvfs.model.follow and safe is not None:
            self._safe_ratio(cycle, rising, faults, safe)
        # The register model follows the held table commits only with the DVFS scoreboard on,
        # so without it the active bank is not known and the need is not checked
        check_need = tb.dvfs.enabled and self.check_need
        for kind, detail in self.plant.check_supplies(cycle, check_need=check_need):
            self.fail(kind, f"cycle {cycle}: {detail}")

    def faults(self):
        """Fault flags of the DVFS model after the visits up to this cycle.

        Only a model in step with the design knows them, so none is taken as
        faulted while the DVFS scoreboard is off or does not compare.
        """
        dvfs = self.tb.dvfs
        if not (dvfs.enabled and dvfs.compare_model):
            return [False] * NUM_CLUSTERS
        return [state.fault for state in dvfs.model.clusters]

    def _safe_ratio(self, cycle, rising, faults, safe):
        """PLL requests that rose on the last edge, with SAFE_RATIO of the visit that raised them.

        A retry keeps the payload of its first request, so only new requests are held to it.
        """
        ratios = int(self.tb.dut.freq_ratio.value)
        for cluster, state in enumerate(self.tb.dvfs.model.clusters):
            if not (rising >> cluster & 1 and faults[cluster]) or state.retry:
                continue
            self.safe_checks += 1
            ratio = ratios >> (8 * cluster) & 0xFF
            if ratio > safe:
                self.fail("faulted cluster PLL request above SAFE_RATIO",
                          f"cycle {cycle}: cluster {cluster} requests ratio {ratio}, SAFE_RATIO "
                          f"is {safe}")

    def final_report(self):
        plant = self.plant
        if self.enabled and plant.need_checks < plant.supply_checks:
            self.logger.info(f"supply need checked in {plant.need_checks} of {plant.supply_checks} "
                             f"cycles since the last reset, the DVFS scoreboard was off in the rest")
        if self.enabled and plant.fault_skips:
            self.logger.info(f"supply need of a cluster skipped in {plant.fault_skips} cluster cycles "
                             f"while it was faulted or following a fault clear, "
                             f"{self.safe_checks} PLL requests of faulted clusters checked against "
                             f"SAFE_RATIO")
        return super().final_report()


# ============================================================================
# Environment
# ============================================================================
class ChbEnv(uvm_env):
    def build_phase(self):
        self.clock = ClockReset("clock", self)
        self.apb = ApbAgent("apb", self)
        self.cores = CoreAgent("cores", self)
        self.sensors = SensorAgent("sensors", self)
        self.regulators = RegulatorResponder("regulators", self)
        self.core_regulators = CoreRegulatorResponder("core_regulators", self)
        self.plls = PllResponder("plls", self)
        self.ports = PortMonitor("ports", self)
        self.fast_path = FastPathScoreboard("fast_path", self)
        self.release = ReleaseChecker("release", self)
        self.dvfs = CoreDvfsScoreboard("dvfs", self)
        self.supply = SupplyChecker("supply", self)
        self.telemetry = TelemetryScoreboard("telemetry", self)
        self.irq = IrqScoreboard("irq", self)
        self.plant = Plant()

    def connect_phase(self):
        for agent in (self.apb, self.ports, self.regulators, self.core_regulators, self.plls,
                      self.cores, self.sensors):
            agent.connect(self.clock)
        for responder in (self.regulators, self.core_regulators, self.plls):
            responder.plant = self.plant


class Tb:
    """Handle on the environment that tests and other models work through."""

    def __init__(self, env):
        self.env = env
        self.dut = cocotb.top
        self.clock = env.clock
        self.apb = env.apb
        self.cores = env.cores
        self.sensors = env.sensors
        self.regulators = env.regulators
        self.core_regulators = env.core_regulators
        self.plls = env.plls
        self.plant = env.plant
        self.ports = env.ports
        self.regs = RegisterMap()
        self.epoch_callbacks = []
        self.clock.listeners.append(self._on_cycle)
        self.fast_path = env.fast_path
        self.release = env.release
        self.dvfs = env.dvfs
        self.telemetry = env.telemetry
        self.irq = env.irq
        self.dvfs.attach(self, self.fast_path)
        self.supply = env.supply
        self.supply.attach(self)
        self.fast_path.attach(self)
        self.release.attach(self)
        self.telemetry.attach(self)
        self.irq.attach(self)
        self.fast_path.fault_source = self.dvfs.stuck_flags
        self.fast_path.limit_source = self.irq.limit_exceeded
        self.fast_path.dvfs_fault_source = self.dvfs.fault_flag
        self.boards = (self.fast_path, self.release, self.dvfs, self.supply, self.telemetry, self.irq)

    def _on_cycle(self, cycle):
        clock = self.clock
        if clock.in_reset or cycle <= clock.release_cycle or clock.epoch_cycle(cycle) != 0:
            return
        hold = self.dvfs.enabled and self.dvfs.commit_hold
        self.regs.boundary(cycle - 1, hold)
        for callback in self.epoch_callbacks:
            callback(clock.epoch(cycle), cycle)

    def on_epoch(self, callback):
        """Call callback(epoch, cycle) in cycle 0 of every epoch after the boundary."""
        self.epoch_callbacks.append(callback)

    # ========================================================================
    # Start and reset
    # ========================================================================
    async def start(self, reset_cycles=8, watchdog=DEFAULT_WATCHDOG_CYCLES):
        """Start the clock, drive idle inputs and leave reset."""
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0
        self.dut.paddr.value = 0
        self.dut.pwdata.value = 0
        self.dut.pstrb.value = 0
        self.dut.pprot.value = 0
        self.dut.freq_lock.value = 0
        self.dut.volt_done.value = 0
        self.dut.core_vdone.value = 0
        self.clock.start()
        self.apb.start()
        self.clock.set_watchdog(watchdog)
        return await self.reset(reset_cycles)

    async def reset(self, cycles=8):
        """Pulse rst_n. Returns the first cycle out of reset."""
        self.apb.abort()
        self.regulators.on_reset()
        self.core_regulators.on_reset()
        self.plls.on_reset()
        self.regs.reset()
        return await self.clock.reset(cycles)

    def assert_reset(self, abort=True):
        """Assert rst_n now, without releasing it.

        With abort False a transfer in flight is kept on the bus, and the
        design holds it until the second cycle out of reset.
        """
        if abort:
            self.apb.abort()
        self.clock.assert_reset()
        self.regulators.on_reset()
        self.core_regulators.on_reset()
        self.plls.on_reset()
        self.regs.reset()

    async def assert_reset_async(self, offset_ps, abort=True):
        """Assert rst_n `offset_ps` after the next rising edge, between clock edges."""
        await RisingEdge(self.dut.clk)
        await Timer(offset_ps, unit="ps")
        self.assert_reset(abort)

    # ========================================================================
    # Time
    # ========================================================================
    @property
    def cycle(self):
        return self.clock.cycle

    def epoch_cycle(self, cycle=None):
        return self.clock.epoch_cycle(cycle)

    def epoch(self, cycle=None):
        return self.clock.epoch(cycle)

    def boundary_cycle(self, epoch=None):
        """Cycle 319 of `epoch` (the current one by default)."""
        epoch = self.epoch() if epoch is None else epoch
        return self.clock.cycle_of(epoch, EPOCH_CYCLES - 1)

    async def cycles(self, count):
        await self.clock.cycles(count)

    async def until(self, cycle):
        await self.clock.until(cycle)

    async def until_epoch_cycle(self, epoch_cycle):
        return await self.clock.until_epoch_cycle(epoch_cycle)

    async def epochs(self, count):
        """Wait for `count` boundaries, returning in cycle 0 of the last new epoch."""
        for _ in range(count):
            await self.clock.until_epoch_cycle(0)

    # ========================================================================
    # Registers by name
    # ========================================================================
    async def write(self, name, value, strb=0xF):
        """Write register `name` and update the model. Returns PSLVERR."""
        register = self.regs.lookup(name)
        error = await self.apb.write(register.address, value, strb)
        done = self.apb.last
        self.regs.apb_write(register.address, value, strb, done.cycle, done.spans_reset)
        return error

    async def read(self, name):
        """Read register `name`. Returns the value; fails on PSLVERR."""
        register = self.regs.lookup(name)
        value, error = await self.apb.read(register.address)
        assert not error, f"PSLVERR reading {name}"
        return value

    async def write_field(self, name, field, value):
        """Change one field of a register from the model's copy of it."""
        register = self.regs.lookup(name)
        word = self.regs.mirror_word(register.address)
        word = register.set_field(word, field, value)
        return await self.write(name, word)

    async def read_field(self, name, field):
        register = self.regs.lookup(name)
        return register.get_field(await self.read(name), field)

    async def compare_status(self, names):
        """Read status registers and compare each with the models in its setup cycle.

        Returns a list of mismatch descriptions.
        """
        return [detail for _, _, detail in await self.status_differences(names)]

    async def status_differences(self, names, values=None):
        """Read status registers and compare each with the models in its setup cycle.

        Returns (scoreboard, kind, detail) for every difference, the scoreboard
        being the one whose model gives the register. With `values` given, the
        words read are stored in it by name.
        """
        differences = []
        for name in names:
            value = await self.read(name)
            setup = self.apb.last.cycle - 1
            if values is not None:
                values[name] = value
            if name in ("IRQ_STATUS", "LNS_STATUS"):
                board = self.irq
                words = board.status_at(setup)
                known = ~words[f"{name}_OPEN"]
                expected = words[name] & known
                value &= known
            elif name in IRQ_WORDS or name.startswith("DROOP_COUNT"):
                board = self.irq
                expected = board.status_at(setup)[name]
            elif name.startswith("DVFS_"):
                board = self.dvfs
                expected = board.status_at(setup)[name]
            else:
                board = self.fast_path
                expected = board.words(board.status_at(setup))[name]
            detail = f"{name} read in cycle {setup + 1}: 0x{value:08x}, model 0x{expected:08x}"
            if name in ("IRQ_STATUS", "LNS_STATUS"):
                kinds = [status_kind(name, bit) for bit in range(STATUS_BITS)
                         if (value ^ expected) >> bit & 1]
            else:
                kinds = [f"{name} differs"] if value != expected else []
            differences += [(board, kind, detail) for kind in kinds]
        return differences

    async def commit(self):
        """Request the programming copies to be taken at the next boundary."""
        await self.write_field(*self.regs.COMMIT_FIELD, 1)

    async def commit_and_wait(self):
        """Commit, then return in cycle 0 of the epoch where every new setting is active.

        A table commit held by a DVFS lower or frequency raise takes a later boundary.
        """
        await self.commit()
        while self.regs.commit_pending:
            await self.clock.until_epoch_cycle(0)


class ChbTest(uvm_test):
    """Base test: builds the environment and runs `body(tb)` under an objection."""

    WATCHDOG_CYCLES = DEFAULT_WATCHDOG_CYCLES

    def build_phase(self):
        self.env = ChbEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        try:
            self.tb = Tb(self.env)
            await self.tb.start(watchdog=self.WATCHDOG_CYCLES)
            await self.body(self.tb)

            # Scoreboards the test did not check itself, every one of them before failing
            lines = []
            for board in self.tb.boards:
                lines += board.final_report()
            raise_failures(lines)
        finally:
            self.drop_objection()

    async def body(self, tb):
        raise NotImplementedError


test = pyuvm.test
