# ============================================================================
# test_dvfs.py : DVFS sequencer unit tests against the cycle model
# ============================================================================

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from dvfs_model import (NUM_CORES, NUM_OP_POINTS, TICK_SHIFT, TIMER_W, DvfsConfig, DvfsInputs,
                        DvfsModel)

CLUSTERS = 8
CORES_PER_CLUSTER = NUM_CORES // CLUSTERS
BOOT_RATIO = 16
BOOT_VCODE = 64
BOOT_CORE_VCODE = 64

SEED_RANDOM_TRAFFIC = 0x5EED_0901
SEED_RANDOM_MISBEHAVE = 0x5EED_0902
SEED_RANDOM_RESET = 0x5EED_0903
SEED_RANDOM_CORES = 0x5EED_0904

# Timeouts count ticks of 32 visits
TICK_CYCLES = (1 << TICK_SHIFT) * CLUSTERS
EPOCH_CYCLES = 320

OUTPUT_BYTES = ("freq_ratio", "volt_target", "vcode", "status_ratio", "status_vcode")
OUTPUT_BITS = ("freq_req", "volt_req", "fault", "stuck", "status_busy", "status_fault",
               "status_stuck")
CORE_BYTES = ("core_vtarget", "status_core_vcode")
CORE_BITS = ("core_vreq", "status_core_req", "status_core_uncertain", "status_core_cause")


# ============================================================================
# Regulator and PLL responder
# ============================================================================
@dataclass
class Responder:
    """One acknowledge pin. Modes: normal, late, never, stuck, double."""

    mode: str = "normal"
    rise_delay: int = 12
    fall_delay: int = 3
    late_delay: int = 200
    echo_gap: int = 6
    echo_length: int = 10
    ack: int = 0
    request_seen: int = 0
    count: int = 0
    fall_count: int = 0
    late_pending: bool = False
    echo: int = -1
    payload: int = 0
    value: int = 0

    def tick(self, request, payload):
        rose = request and not self.request_seen
        self.request_seen = request
        self.count += 1
        if rose:
            self.payload = payload
            if not self.late_pending:
                self.count = 0
            self.late_pending = self.mode == "late"

        # Second acknowledge of a double answer, blind to the request
        if self.echo >= 0:
            self.echo += 1
            if self.echo == self.echo_gap:
                self.ack = 1
            if self.echo >= self.echo_gap + self.echo_length:
                self.ack = 0
                self.echo = -1
            return self.ack

        if self.mode == "never":
            self.ack = 0
        elif self.ack:
            if request:
                self.fall_count = 0
            elif self.mode != "stuck":
                self.fall_count += 1
                if self.fall_count >= self.fall_delay:
                    self.ack = 0
                    self.fall_count = 0
                    if self.mode == "double":
                        self.echo = 0
        elif self.mode == "late":
            # Counted from the first request, so it may land on the retry
            if self.late_pending and self.count >= self.late_delay:
                self.ack = 1
                self.value = self.payload
                self.late_pending = False
        elif request and self.count >= self.rise_delay:
            self.ack = 1
            self.value = self.payload
        return self.ack


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, cfg=None, clusters=CLUSTERS, cores=NUM_CORES):
        self.dut = dut
        self.clusters = clusters
        self.cores = cores
        self.per_cluster = cores // clusters
        self.cfg = cfg or DvfsConfig()
        self.inputs = DvfsInputs()
        self.model = DvfsModel(clusters, BOOT_RATIO, BOOT_VCODE, cores, BOOT_CORE_VCODE)
        self.volt = [Responder() for _ in range(clusters)]
        self.freq = [Responder(rise_delay=9) for _ in range(clusters)]
        self.core = [Responder(rise_delay=5 + n % 7) for n in range(cores)]
        self.cycle = 0
        self.checked = 0
        self.rises = {"volt": 0, "freq": 0, "core": 0}
        self.rail_volt = [BOOT_VCODE] * clusters
        self.rail_ratio = [BOOT_RATIO] * clusters
        self.core_volt = [BOOT_CORE_VCODE] * cores
        self.core_log = []
        self.order_checks = 0

        # The boot point, tables written here without the commit hold and faulted clusters
        # can leave a ratio above its need, so rail order is checked only where a test
        # turns it on.
        self.check_rails = False
        self.previous = None

    async def start(self):
        Clock(self.dut.clk, 10, unit="ns").start(start_high=False)
        self.dut.rst_n.value = 0
        self.drive()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.release()

    def release(self):
        """Release reset mid-cycle, so this cycle is the first one after reset."""
        self.dut.rst_n.value = 1
        self.model.reset()
        self.model.step(self.cfg, self.inputs, self.cycle)
        self.cycle += 1
        self.previous = None

    async def reset_pulse(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.model.reset()
        await FallingEdge(self.dut.clk)
        outputs = self.read()
        for name, value in self.model.outputs().items():
            assert outputs[name] == value, f"in reset: {name} is {outputs[name]}"
        self.release()

    def drive(self):
        dut, cfg, inputs = self.dut, self.cfg, self.inputs
        dut.op_ratio.value = pack(cfg.op_ratio, 8)
        dut.op_vcode.value = pack(cfg.op_vcode, 8)
        dut.volt_slew.value = cfg.volt_slew
        dut.volt_timeout.value = cfg.volt_timeout
        dut.pll_timeout.value = cfg.pll_timeout
        dut.drain_time.value = cfg.drain_time
        dut.safe_ratio.value = cfg.safe_ratio
        dut.hot_ratio.value = cfg.hot_ratio
        dut.ext_ratio.value = cfg.ext_ratio
        dut.manual_enable.value = cfg.manual_enable
        dut.manual_ratio.value = pack(cfg.manual_ratio, 8)
        dut.core_trim.value = pack(cfg.core_trim, 4)
        dut.dropout.value = cfg.dropout
        dut.core_slew.value = cfg.core_slew
        dut.core_timeout.value = cfg.core_timeout
        dut.commit_pending.value = inputs.commit_pending
        dut.epoch_last.value = inputs.epoch_last
        dut.target_ratio.value = pack(inputs.target_ratio, 8)
        dut.hot.value = inputs.hot
        dut.critical.value = inputs.critical
        dut.ext_active.value = inputs.ext_active
        dut.fault_clear.value = inputs.fault_clear
        dut.freq_lock.value = inputs.freq_lock
        dut.volt_done.value = inputs.volt_done
        dut.core_vdone.value = inputs.core_vdone

    def read(self):
        dut = self.dut
        seen = {}
        for name in OUTPUT_BYTES:
            seen[name] = unpack(int(getattr(dut, name).value), 8, self.clusters)
        seen["volt_slew_out"] = unpack(int(dut.volt_slew_out.value), 3, self.clusters)
        for name in OUTPUT_BITS:
            seen[name] = unpack(int(getattr(dut, name).value), 1, self.clusters)
        for name in CORE_BYTES:
            seen[name] = unpack(int(getattr(dut, name).value), 8, self.cores)
        for name in CORE_BITS:
            seen[name] = unpack(int(getattr(dut, name).value), 1, self.cores)
        seen["status_timeout"] = int(dut.status_timeout.value)
        seen["commit_hold"] = int(dut.commit_hold.value)
        seen["status_fault_rise"] = int(dut.status_fault_rise.value)
        seen["code_cluster"] = int(dut.code_cluster.value)
        seen["code_payload"] = unpack(int(dut.code_payload.value), 8, self.per_cluster)
        return seen

    async def run(self, cycles, stimulus=None):
        """Compare every output with the model, one cycle at a time."""
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            seen = self.read()
            expected = self.model.outputs()
            for name, value in expected.items():
                assert seen[name] == value, (
                    f"cycle {self.cycle}: {name} is {seen[name]}, model gives {value}")
            self.checked += 1
            self.observe(seen)

            if stimulus is not None:
                stimulus(self, self.cycle)
            lock = 0
            done = 0
            for c in range(self.clusters):
                lock |= self.freq[c].tick(seen["freq_req"][c], seen["freq_ratio"][c]) << c
                done |= self.volt[c].tick(seen["volt_req"][c], seen["volt_target"][c]) << c
            core_done = 0
            for n in range(self.cores):
                core_done |= self.core[n].tick(seen["core_vreq"][n], seen["core_vtarget"][n]) << n
            self.inputs.freq_lock = lock
            self.inputs.volt_done = done
            self.inputs.core_vdone = core_done
            self.inputs.epoch_last = int(self.cycle % EPOCH_CYCLES == EPOCH_CYCLES - 1)
            self.drive()
            self.model.step(self.cfg, self.inputs, self.cycle)
            self.cycle += 1
            self.inputs.fault_clear = 0

    def observe(self, seen):
        """Follow the rails from the pins and check their physical order."""
        previous = self.previous or seen
        for c in range(self.clusters):
            self.rises["volt"] += seen["volt_req"][c] and not previous["volt_req"][c]
            self.rises["freq"] += seen["freq_req"][c] and not previous["freq_req"][c]
            if self.volt[c].ack and self.volt[c].mode == "normal":
                self.rail_volt[c] = self.volt[c].value
            if self.freq[c].ack and self.freq[c].mode == "normal":
                self.rail_ratio[c] = self.freq[c].value
            if self.check_rails:
                assert self.cfg.need(self.rail_ratio[c]) <= self.rail_volt[c], (
                    f"cycle {self.cycle}: cluster {c} runs ratio {self.rail_ratio[c]} "
                    f"at code {self.rail_volt[c]}")
                self.order_checks += 1
        for n in range(self.cores):
            c = n // self.per_cluster
            if seen["core_vreq"][n] and not previous["core_vreq"][n]:
                self.rises["core"] += 1
                self.core_log.append((self.cycle, n, seen["core_vtarget"][n]))
            if self.core[n].ack and self.core[n].mode == "normal":
                self.core_volt[n] = self.core[n].value
            if self.check_rails:
                need = self.cfg.need(self.rail_ratio[c]) + self.cfg.core_trim[n]
                assert need <= self.core_volt[n], (
                    f"cycle {self.cycle}: core {n} runs ratio {self.rail_ratio[c]} "
                    f"at code {self.core_volt[n]}")
                assert self.core_volt[n] + self.cfg.dropout <= self.rail_volt[c], (
                    f"cycle {self.cycle}: core {n} at code {self.core_volt[n]} under rail "
                    f"{self.rail_volt[c]}")
                self.order_checks += 1
        self.previous = seen

    def cores_of(self, cluster):
        return range(cluster * self.per_cluster, (cluster + 1) * self.per_cluster)

    def set_targets(self, targets):
        self.inputs.target_ratio = list(targets)

    def settled(self, targets, exact=False):
        """Every cluster is idle at its target with at least the code it needs."""
        outputs = self.read()
        for c in range(self.clusters):
            if outputs["status_ratio"][c] != targets[c]:
                return False
            need = self.cfg.need(targets[c])
            if outputs["vcode"][c] < need or (exact and outputs["vcode"][c] != need):
                return False
            if outputs["status_busy"][c]:
                return False
        return True


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def event_count(bench, kind, cluster=None):
    return sum(1 for _, c, name in bench.model.events
               if name == kind and (cluster is None or c == cluster))


def events_of(bench, cluster, kind=None):
    return [(cycle, name) for cycle, c, name in bench.model.events
            if c == cluster and (kind is None or name == kind)]


def sequence(bench, cluster):
    """Transactions of one cluster in order, a core step from its start to its end."""
    return [name for _, name in events_of(bench, cluster) if not name.startswith("core_done")]


def next_epoch_cycle(bench, offset):
    """First cycle from now at the given offset into an epoch."""
    cycle = bench.cycle - bench.cycle % EPOCH_CYCLES + offset
    return cycle if cycle >= bench.cycle else cycle + EPOCH_CYCLES


# ============================================================================
# Register block side of the table commit
# ============================================================================
class TableCommit:
    """Makes a pending table commit at the end of cycle 319 of an epoch unless the
    hold is high in that cycle, so the new table is used from cycle 0."""

    def __init__(self, table):
        self.table = list(table)
        self.request_cycle = None
        self.due = False
        self.held = 0
        self.commits = []
        self.hold = {}

    def request(self, bench, table):
        self.table = list(table)
        self.request_cycle = bench.cycle

    def __call__(self, bench, cycle):
        seen = bench.read()
        self.hold[cycle] = seen["commit_hold"]
        if self.due:
            bench.cfg.op_vcode = list(self.table)
            bench.inputs.commit_pending = 0
            self.due = False
            self.commits.append(cycle)
        if cycle == self.request_cycle:
            bench.inputs.commit_pending = 1
        if cycle % EPOCH_CYCLES == EPOCH_CYCLES - 1 and bench.inputs.commit_pending:
            if seen["commit_hold"]:
                self.held += 1
            else:
                self.due = True


# ============================================================================
# Wait length against the bounds in force
# ============================================================================
def bound_ticks(visits):
    return min(-(-visits // (1 << TICK_SHIFT)), (1 << TIMER_W) - 1)


class WaitRecorder:
    """Measures every request of one rail of one cluster and checks its length
    against the smallest and largest bound in force while it was high."""

    def __init__(self, cluster, rail):
        self.cluster = cluster
        self.rail = rail
        self.ticks = None
        self.lengths = []

    def bound(self, bench, seen):
        cfg = bench.cfg
        if self.rail == "freq":
            return bound_ticks(cfg.pll_timeout)
        state = bench.model.bank[self.cluster]
        distance = 255 if state.uncertain else abs(state.volt_target - state.vcode_low)
        return bound_ticks(cfg.volt_timeout + (distance << seen["volt_slew_out"][self.cluster]))

    def __call__(self, bench, seen, cycle):
        high = seen[f"{self.rail}_req"][self.cluster]
        if high:
            if self.ticks is None:
                self.ticks = []
                self.rise = cycle
            self.ticks.append(self.bound(bench, seen))
        elif self.ticks is not None:
            length = cycle - self.rise
            low, top = min(self.ticks), max(self.ticks)
            assert TICK_CYCLES * low < length <= TICK_CYCLES * (top + 1), (
                f"cycle {cycle}: {self.rail} request of cluster {self.cluster} high for "
                f"{length} cycles, bounds {low} to {top} ticks")
            self.lengths.append((length, low, top))
            self.ticks = None


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_reset_state(dut):
    """Reset values and no request before the first visits."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(2)
    outputs = bench.read()
    assert outputs["freq_ratio"] == [BOOT_RATIO] * CLUSTERS
    assert outputs["vcode"] == [BOOT_VCODE] * CLUSTERS
    assert not any(outputs["freq_req"]) and not any(outputs["volt_req"])
    await bench.run(200)
    # The default table needs code 48 at ratio 16, so every core and then every rail is lowered
    # once from the boot code
    assert bench.rises == {"volt": CLUSTERS, "freq": 0, "core": NUM_CORES}
    assert bench.read()["vcode"] == [bench.cfg.need(BOOT_RATIO)] * CLUSTERS
    assert bench.read()["status_core_vcode"] == [bench.cfg.need(BOOT_RATIO)] * NUM_CORES
    assert event_count(bench, "volt_lower") == CLUSTERS
    for c in range(CLUSTERS):
        assert sequence(bench, c) == ["core_step", "core_end", "volt_lower", "done"], c


@cocotb.test()
async def test_raise_then_lower(dut):
    """Voltage leads a raise, frequency leads a lower, every cluster settles."""
    bench = Bench(dut)
    bench.check_rails = True
    await bench.start()
    up = [40, 64, 96, 128, 24, 56, 80, 112]
    down = [8, 16, 24, 32, 16, 8, 40, 48]
    bench.set_targets(up)
    await bench.run(1200)
    assert bench.settled(up, exact=True), bench.read()
    lowers = event_count(bench, "volt_lower")
    bench.set_targets(down)
    await bench.run(1200)
    assert bench.settled(down, exact=True), bench.read()
    assert event_count(bench, "volt_lower") == lowers + CLUSTERS
    assert bench.order_checks > 10000


@cocotb.test()
async def test_caps_and_manual(dut):
    """Critical, external, hot and manual sources limit the target at every visit."""
    bench = Bench(dut)
    bench.check_rails = True
    await bench.start()
    high = [120] * CLUSTERS
    bench.set_targets(high)
    await bench.run(1000)
    assert bench.settled(high)

    bench.inputs.hot = 0b0000_0011
    bench.inputs.critical = 0b0000_0100
    bench.inputs.ext_active = 1
    await bench.run(1000)
    ratios = bench.read()["status_ratio"]
    assert ratios[0] == 32 and ratios[2] == 8 and ratios[5] == 32, ratios

    bench.inputs.ext_active = 0
    await bench.run(1000)
    ratios = bench.read()["status_ratio"]
    assert ratios[0] == 48 and ratios[2] == 8 and ratios[5] == 120, ratios

    bench.inputs.hot = 0
    bench.inputs.critical = 0
    bench.cfg.manual_enable = 1
    bench.cfg.manual_ratio = [8, 16, 24, 32, 40, 48, 56, 64]
    await bench.run(1200)
    assert bench.settled(bench.cfg.manual_ratio)


@cocotb.test()
async def test_late_ack_retry(dut):
    """A late done times out, drains, and the retry completes."""
    bench = Bench(dut)
    bench.cfg.volt_slew = 0
    await bench.start()
    bench.volt[3] = Responder(mode="late", late_delay=4 * TICK_CYCLES, fall_delay=4)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[3] = 40
    bench.set_targets(targets)
    await bench.run(4 * TICK_CYCLES)
    assert event_count(bench, "volt_timeout", 3) >= 1
    assert event_count(bench, "volt_retry", 3) >= 1
    bench.volt[3] = Responder()
    await bench.run(1200)
    assert not any(bench.read()["fault"])
    assert bench.settled(targets)


@cocotb.test()
async def test_never_ack_fault(dut):
    """Two timeouts fault the cluster, which then only drops to the safe ratio."""
    bench = Bench(dut)
    bench.cfg.volt_slew = 0
    await bench.start()
    targets = [60] * CLUSTERS
    bench.set_targets(targets)
    await bench.run(800)
    assert bench.settled(targets)

    bench.volt[6] = Responder(mode="never")
    bench.set_targets([120] * CLUSTERS)
    fault_rises = []

    def watch(b, cycle):
        if int(b.dut.status_fault_rise.value):
            fault_rises.append(cycle)
    await bench.run(30 * TICK_CYCLES, watch)
    outputs = bench.read()
    assert outputs["fault"] == [0, 0, 0, 0, 0, 0, 1, 0]
    assert len(fault_rises) == 1
    assert outputs["status_ratio"][6] == bench.cfg.safe_ratio
    assert event_count(bench, "volt_timeout", 6) == 2
    volt_rises = bench.rises["volt"]
    await bench.run(600)
    assert bench.rises["volt"] == volt_rises

    bench.volt[6] = Responder()

    def clear(b, cycle):
        if cycle == b.cycle_clear:
            b.inputs.fault_clear = 1 << 6
    bench.cycle_clear = bench.cycle + 5
    await bench.run(3000, clear)
    assert not any(bench.read()["fault"])
    assert bench.settled([120] * CLUSTERS)


@cocotb.test()
async def test_stuck_ack(dut):
    """An acknowledge stuck high after its request faults the cluster as stuck."""
    bench = Bench(dut)
    await bench.start()
    bench.freq[1] = Responder(mode="stuck", rise_delay=9)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[1] = 40
    bench.set_targets(targets)
    await bench.run(800)
    outputs = bench.read()
    assert outputs["stuck"][1] and outputs["fault"][1]
    assert event_count(bench, "stuck", 1) >= 1
    # Released, cleared, and the cluster moves on
    bench.freq[1] = Responder(rise_delay=9)
    bench.freq[1].request_seen = 1
    bench.cycle_clear = bench.cycle + 100

    def clear(b, cycle):
        if cycle == b.cycle_clear:
            b.inputs.fault_clear = 0b10
    await bench.run(800, clear)
    assert not bench.read()["stuck"][1]
    bench.set_targets([48] * CLUSTERS)
    await bench.run(1000)
    assert bench.settled([48] * CLUSTERS)


@cocotb.test()
async def test_ack_high_after_reset(dut):
    """An acknowledge left high through reset drains before any request."""
    bench = Bench(dut)
    for c in (0, 5):
        bench.volt[c].ack = 1
        bench.volt[c].mode = "stuck"
    bench.inputs.volt_done = 0b0010_0001
    bench.freq[2].ack = 1
    bench.freq[2].request_seen = 1
    bench.inputs.freq_lock = 0b100
    await bench.start()
    bench.set_targets([100] * CLUSTERS)
    await bench.run(30)
    outputs = bench.read()
    assert not outputs["volt_req"][0] and not outputs["volt_req"][5]
    await bench.run(600)
    outputs = bench.read()
    assert outputs["stuck"] == [1, 0, 0, 0, 0, 1, 0, 0]
    assert bench.rises["volt"] >= 6
    assert outputs["status_ratio"][2] == 100


@cocotb.test()
async def test_double_ack(dut):
    """A second acknowledge with no request is drained and completes nothing."""
    bench = Bench(dut)
    await bench.start()
    bench.volt[4] = Responder(mode="double", echo_gap=2, echo_length=20)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[4] = 90
    bench.set_targets(targets)
    await bench.run(1500)
    assert bench.settled(targets)
    assert not any(bench.read()["fault"])


@cocotb.test()
async def test_table_change_in_flight(dut):
    """A table raised while a raise is in flight sends the voltage up again first."""
    bench = Bench(dut)
    await bench.start()
    targets = [100] * CLUSTERS
    bench.set_targets(targets)

    def rewrite(b, cycle):
        if cycle == 20:
            b.cfg.op_vcode = [code + 20 for code in b.cfg.op_vcode]
    await bench.run(1600, rewrite)
    assert bench.settled(targets)
    for c in range(CLUSTERS):
        kinds = [name for _, cluster, name in bench.model.events if cluster == c]
        assert kinds[:4] == ["volt_raise", "done", "volt_raise", "done"], kinds
    bench.check_rails = True
    await bench.run(200)


@cocotb.test()
async def test_commit_during_lower(dut):
    """A commit that raises the need of a ratio waits until the lower to it is done."""
    bench = Bench(dut)
    bench.cfg.op_ratio = [10 * (i + 1) for i in range(NUM_OP_POINTS)]
    bench.cfg.op_vcode = [60 + 10 * i for i in range(NUM_OP_POINTS)]
    bench.cfg.op_vcode[2] = 100
    bench.cfg.op_vcode[3] = 120
    raised = list(bench.cfg.op_vcode)
    raised[2] = 110
    await bench.start()
    bench.set_targets([40] * CLUSTERS)
    await bench.run(1000)
    assert bench.settled([40] * CLUSTERS)
    assert bench.read()["vcode"][2] == 120

    bench.cfg.volt_timeout = 200
    for c in range(CLUSTERS):
        bench.volt[c] = Responder(rise_delay=900)
    log = {"held": 0, "commits": [], "lower_checks": 0}

    def firmware(b, cycle):
        seen = b.read()
        for c in range(CLUSTERS):
            if seen["volt_req"][c] and seen["volt_target"][c] <= seen["vcode"][c]:
                need = b.cfg.need(seen["status_ratio"][c])
                assert seen["volt_target"][c] >= need, (
                    f"cycle {cycle}: cluster {c} lowers to {seen['volt_target'][c]}, "
                    f"ratio {seen['status_ratio'][c]} needs {need}")
                log["lower_checks"] += 1
        if cycle == b.commit_request:
            b.inputs.commit_pending = 1
        if cycle % 320 == 319 and b.inputs.commit_pending:
            if seen["commit_hold"]:
                log["held"] += 1
            else:
                b.cfg.op_vcode = list(b.pending_table)
                b.inputs.commit_pending = 0
                log["commits"].append(cycle)

    # Cluster 2 lowers from 120 to 100 for ratio 30, the commit comes while it is in flight
    targets = [40] * CLUSTERS
    targets[2] = 30
    bench.set_targets(targets)
    bench.pending_table = raised
    bench.commit_request = -1
    await bench.run(300, firmware)
    lowers = [cycle for cycle, c, name in bench.model.events if name == "volt_lower" and c == 2]
    assert len(lowers) == 1 and bench.read()["volt_req"][2], bench.model.events[-6:]
    bench.commit_request = bench.cycle + 10
    await bench.run(3000, firmware)
    assert log["held"] >= 1 and len(log["commits"]) == 1, log
    kinds = sequence(bench, 2)[-6:]
    assert kinds == ["volt_lower", "done", "volt_raise", "done", "core_step", "core_end"], kinds
    assert bench.read()["vcode"][2] == 110 and bench.read()["status_ratio"][2] == 30

    # A pending commit holds back a lower that has not started
    bench.pending_table = list(bench.cfg.op_vcode)
    bench.commit_request = bench.cycle + 2
    targets[5] = 30
    bench.set_targets(targets)
    held = log["held"]
    await bench.run(3000, firmware)
    commit = log["commits"][-1]
    assert len(log["commits"]) == 2 and log["held"] == held, log
    lowers = [cycle for cycle, c, name in bench.model.events if name == "volt_lower" and c == 5]
    locks = [cycle for cycle, c, name in bench.model.events if name == "lock" and c == 5]
    assert locks and locks[-1] < commit < lowers[0], (locks, commit, lowers)
    assert bench.settled(targets) and log["lower_checks"] > 100


@cocotb.test()
async def test_commit_blocks_raise_start(dut):
    """A pending table commit holds back a frequency raise and a lower, not a voltage raise or a
    frequency lower."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    assert bench.settled([BOOT_RATIO] * CLUSTERS, exact=True)

    # Ratio 40 needs 72 in the active table and 78 in the pending one
    raised = list(bench.cfg.op_vcode)
    raised[4] = 78
    firmware = TableCommit(raised)
    await bench.run(next_epoch_cycle(bench, 20) - bench.cycle, firmware)
    firmware.request(bench, raised)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[3] = 40
    targets[5] = 8
    bench.set_targets(targets)
    await bench.run(1600, firmware)

    assert firmware.held == 0 and len(firmware.commits) == 1, (firmware.held, firmware.commits)
    commit = firmware.commits[0]
    assert firmware.request_cycle + 250 < commit

    # Cluster 3 raises its rail while the commit waits, and its frequency only after the commit
    kinds = sequence(bench, 3)[-12:]
    assert kinds == ["core_step", "core_end", "volt_lower", "done", "volt_raise", "done",
                     "volt_raise", "done", "core_step", "core_end", "freq", "lock"], kinds
    raises = [cycle for cycle, _ in events_of(bench, 3, "volt_raise")]
    steps = [cycle for cycle, _ in events_of(bench, 3, "core_step")]
    freqs = [cycle for cycle, _ in events_of(bench, 3, "freq")]
    assert raises[0] < commit <= raises[1] < steps[-1] < freqs[0], (raises, commit, steps, freqs)

    # Cluster 5 lowers its frequency at once and its rail only after the commit
    locks = [cycle for cycle, _ in events_of(bench, 5, "lock")]
    lowers = [cycle for cycle, _ in events_of(bench, 5, "volt_lower")]
    steps = [cycle for cycle, _ in events_of(bench, 5, "core_step")]
    assert locks[-1] < commit <= steps[-1] < lowers[-1], (locks, commit, steps, lowers)

    assert bench.settled(targets)
    assert bench.read()["vcode"][3] == 78 and bench.read()["vcode"][5] == bench.cfg.need(8)


@cocotb.test()
async def test_commit_during_raise(dut):
    """A table commit waits while a frequency raise is in flight, through its retry, until it locks
    or its second timeout faults the cluster."""
    bench = Bench(dut)
    bench.cfg.pll_timeout = 200
    await bench.start()
    await bench.run(300)
    firmware = TableCommit(bench.cfg.op_vcode)

    # Cluster 2 raises 16 to 24 on a slow PLL, ratio 24 needs 60 in the new table
    bench.freq[2] = Responder(rise_delay=500)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[2] = 24
    bench.set_targets(targets)
    raised = list(bench.cfg.op_vcode)
    raised[2] = 60

    def firmware_on_raise(cluster, table):
        def stimulus(b, cycle):
            seen = b.read()
            if (firmware.request_cycle is None and seen["freq_req"][cluster]
                    and seen["freq_ratio"][cluster] > seen["status_ratio"][cluster]):
                firmware.request(b, table)
            firmware(b, cycle)
        return stimulus

    await bench.run(2400, firmware_on_raise(2, raised))
    start = events_of(bench, 2, "freq")[-1][0]
    lock = events_of(bench, 2, "lock")[-1][0]
    assert firmware.held >= 1 and len(firmware.commits) == 1, (firmware.held, firmware.commits)
    assert all(firmware.hold[cycle] for cycle in range(start + 1, lock + 1))
    assert not firmware.hold[lock + 1]
    assert lock < firmware.commits[0]
    kinds = sequence(bench, 2)[-6:]
    assert kinds == ["freq", "lock", "volt_raise", "done", "core_step", "core_end"], kinds
    assert bench.read()["vcode"][2] == 60 and bench.read()["status_ratio"][2] == 24
    assert bench.read()["status_core_vcode"][8:12] == [60] * CORES_PER_CLUSTER

    # Cluster 4 locks only on the retry, and the hold covers the timeout and the drain
    bench.cfg.pll_timeout = 64
    bench.freq[4] = Responder(mode="late", late_delay=900, rise_delay=9)
    targets[4] = 24
    bench.set_targets(targets)
    firmware = TableCommit(bench.cfg.op_vcode)
    await bench.run(2400, firmware_on_raise(4, bench.cfg.op_vcode))
    start = events_of(bench, 4, "freq")[-1][0]
    lock = events_of(bench, 4, "lock")[-1][0]
    timeouts = [cycle for cycle, _ in events_of(bench, 4, "freq_timeout")]
    retries = [cycle for cycle, _ in events_of(bench, 4, "freq_retry")]
    assert len(timeouts) == 1 and len(retries) == 1
    assert start < timeouts[0] < retries[0] < lock
    assert all(firmware.hold[cycle] for cycle in range(start + 1, lock + 1))
    assert len(firmware.commits) == 1 and lock < firmware.commits[0]
    assert not any(bench.read()["fault"])

    # Cluster 6 never locks, and the fault of the second timeout ends the hold
    bench.freq[6] = Responder(mode="never")
    targets[6] = 24
    bench.set_targets(targets)
    firmware = TableCommit(bench.cfg.op_vcode)
    await bench.run(2400, firmware_on_raise(6, bench.cfg.op_vcode))
    start = events_of(bench, 6, "freq")[0][0]
    timeouts = [cycle for cycle, _ in events_of(bench, 6, "freq_timeout")]
    assert len(timeouts) >= 2 and start < timeouts[0]
    assert all(firmware.hold[cycle] for cycle in range(start + 1, timeouts[1] + 1))
    assert not any(firmware.hold[cycle] for cycle in range(timeouts[1] + 1, bench.cycle))
    assert len(firmware.commits) == 1 and timeouts[1] < firmware.commits[0]
    assert bench.read()["fault"] == [0, 0, 0, 0, 0, 0, 1, 0]


@cocotb.test()
async def test_cap_cuts_raise(dut):
    """A hot cap that cuts a raise short leaves the rail to be lowered to the need of the ratio
    reached."""
    bench = Bench(dut)
    bench.check_rails = True
    bench.cfg.hot_ratio = 24
    await bench.start()
    await bench.run(300)
    bench.volt[1] = Responder(rise_delay=150)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[1] = 40
    bench.set_targets(targets)

    def heat(b, cycle):
        if b.read()["volt_req"][1]:
            b.inputs.hot = 0b10
    await bench.run(1200, heat)
    kinds = sequence(bench, 1)
    assert kinds == ["core_step", "core_end", "volt_lower", "done", "volt_raise", "done",
                     "core_step", "core_end", "freq", "lock", "volt_lower", "done"], kinds
    outputs = bench.read()
    assert outputs["status_ratio"][1] == 24 and outputs["vcode"][1] == bench.cfg.need(24)

    bench.inputs.hot = 0
    await bench.run(1200)
    assert bench.settled(targets, exact=True)


@cocotb.test()
async def test_uncertain_settle(dut):
    """A rail left uncertain by a voltage timeout is requested again at its need while the
    frequency is at its target."""
    bench = Bench(dut)
    bench.cfg.volt_slew = 0
    bench.cfg.safe_ratio = BOOT_RATIO
    await bench.start()
    await bench.run(300)
    bench.volt[3] = Responder(mode="never")
    targets = [BOOT_RATIO] * CLUSTERS
    targets[3] = 40
    bench.set_targets(targets)
    await bench.run(4000)
    assert event_count(bench, "volt_timeout", 3) == 2
    assert bench.read()["fault"][3] and bench.model.bank[3].uncertain
    need = bench.cfg.need(BOOT_RATIO)
    assert bench.read()["vcode"][3] == need and bench.read()["status_ratio"][3] == BOOT_RATIO

    # At the target ratio with the code at its need, only U calls for a request
    bench.volt[3] = Responder()
    targets[3] = BOOT_RATIO
    bench.set_targets(targets)
    holds = []

    def clear(b, cycle):
        holds.append(b.read()["commit_hold"])
        if cycle == b.cycle_clear:
            b.inputs.fault_clear = 1 << 3
    bench.cycle_clear = bench.cycle + 3
    await bench.run(400, clear)
    kinds = [name for _, name in events_of(bench, 3)][-2:]
    assert kinds == ["volt_lower", "done"], kinds
    assert any(holds)
    outputs = bench.read()
    assert outputs["vcode"][3] == need and outputs["volt_target"][3] == need
    assert not outputs["fault"][3] and not bench.model.bank[3].uncertain
    assert bench.settled(targets, exact=True)


@cocotb.test()
async def test_timeout_change_mid_request(dut):
    """Timeout settings raised and lowered while requests wait bound each request by the smallest
    and largest setting in force."""
    bench = Bench(dut)
    bench.cfg.volt_slew = 0
    bench.cfg.pll_timeout = 64
    await bench.start()
    await bench.run(300)

    # Cluster 1 never locks: the first raise sees its timeout go up, the retry sees it go down
    bench.freq[1] = Responder(mode="never")
    targets = [BOOT_RATIO] * CLUSTERS
    targets[1] = 24
    bench.set_targets(targets)
    recorder = WaitRecorder(1, "freq")
    changes = []

    def pll_changes(b, cycle):
        seen = b.read()
        rises = len(recorder.lengths) + (recorder.ticks is not None)
        if recorder.ticks is not None and cycle - recorder.rise == 300 and rises == 1:
            b.cfg.pll_timeout = 200
            changes.append(cycle)
        if recorder.ticks is not None and cycle - recorder.rise == 900 and rises == 2:
            b.cfg.pll_timeout = 4
            changes.append(cycle)
        recorder(b, seen, cycle)
    await bench.run(5000, pll_changes)
    assert len(changes) == 2 and len(recorder.lengths) >= 2, (changes, recorder.lengths)
    first, retry = recorder.lengths[:2]
    assert (first[1], first[2]) == (2, 7) and (retry[1], retry[2]) == (1, 7), recorder.lengths
    # The retry was past its new bound, so it ends at the next tick visit
    assert retry[0] <= 900 + TICK_CYCLES
    assert event_count(bench, "freq_timeout", 1) >= 2 and bench.read()["fault"][1]

    # Cluster 5 never answers: its raise sees the timeout go up, its retry sees it go down
    bench.volt[5] = Responder(mode="never")
    bench.cfg.volt_timeout = 64
    targets[5] = 40
    bench.set_targets(targets)
    recorder = WaitRecorder(5, "volt")
    changes.clear()

    def volt_changes(b, cycle):
        seen = b.read()
        rises = len(recorder.lengths) + (recorder.ticks is not None)
        if recorder.ticks is not None and cycle - recorder.rise == 400 and rises == 1:
            b.cfg.volt_timeout = 1000
            changes.append(cycle)
        if recorder.ticks is not None and cycle - recorder.rise == 2600 and rises == 2:
            b.cfg.volt_timeout = 1
            changes.append(cycle)
        recorder(b, seen, cycle)
    await bench.run(14000, volt_changes)
    assert len(changes) == 2 and len(recorder.lengths) >= 2, (changes, recorder.lengths)
    first, retry = recorder.lengths[:2]
    # Code 48 to 72 is a distance of 24, and the retry counts 255 for the uncertain rail
    assert (first[1], first[2]) == (3, 32) and (retry[1], retry[2]) == (8, 40), recorder.lengths
    assert retry[0] <= 2600 + TICK_CYCLES
    assert event_count(bench, "volt_timeout", 5) == 2 and bench.read()["fault"][5]


def stepped_table(cfg, offset=0):
    """Ratio 16 needs 90, 24 needs 105, 32 needs 120, and so on."""
    cfg.op_ratio = [16 + 8 * i for i in range(NUM_OP_POINTS)]
    cfg.op_vcode = [min(200, 90 + 15 * i) + offset for i in range(NUM_OP_POINTS)]


async def fault_during_lower(bench, cluster, firmware, on_fault):
    """Lowers the cluster from ratio 32 to 24 on a silent regulator, with a table commit that
    raises every need by 20 requested once the rail lower is in flight."""
    targets = [BOOT_RATIO] * CLUSTERS
    targets[cluster] = 32
    bench.set_targets(targets)
    await bench.run(1200)
    assert bench.read()["status_ratio"][cluster] == 32 and bench.read()["vcode"][cluster] == 120

    bench.volt[cluster] = Responder(mode="never")
    targets[cluster] = 24
    bench.set_targets(targets)
    raised = [code + 20 for code in bench.cfg.op_vcode]

    def stimulus(b, cycle):
        seen = b.read()
        if (firmware.request_cycle is None and seen["volt_req"][cluster]
                and seen["volt_target"][cluster] < seen["vcode"][cluster]):
            firmware.request(b, raised)
        if event_count(b, "volt_timeout", cluster) == 2 and not b.faulted:
            b.faulted = cycle
            on_fault(b)
        firmware(b, cycle)
    bench.faulted = 0
    return stimulus


@cocotb.test()
async def test_fault_falls_after_commit(dut):
    """A cluster faulted by a lower falls to the safe ratio under a table that raised its need
    above the rail."""
    bench = Bench(dut)
    stepped_table(bench.cfg)
    bench.cfg.safe_ratio = 16
    bench.cfg.volt_slew = 0
    bench.cfg.pll_timeout = 64
    bench.cfg.drain_time = 200
    await bench.start()
    firmware = TableCommit(bench.cfg.op_vcode)

    # The regulator answers too late, so the drain after the fault lasts across the commit
    def late_done(b):
        b.volt[3] = Responder(mode="stuck", ack=1)
    stimulus = await fault_during_lower(bench, 3, firmware, late_done)

    def release(b, cycle):
        stimulus(b, cycle)
        if firmware.commits and cycle == firmware.commits[0] + 20:
            b.volt[3] = Responder()
    await bench.run(4000, release)

    assert bench.faulted and firmware.held >= 1 and len(firmware.commits) == 1
    commit = firmware.commits[0]
    lower = events_of(bench, 3, "volt_lower")[-1][0]
    assert all(firmware.hold[cycle] for cycle in range(firmware.request_cycle, bench.faulted - 1))
    assert lower < firmware.request_cycle < bench.faulted < commit
    freqs = [cycle for cycle, _ in events_of(bench, 3, "freq")]
    assert freqs[-1] > commit + 20, (freqs, commit)
    outputs = bench.read()
    assert outputs["status_ratio"][3] == 16 and outputs["fault"][3] and not outputs["stuck"][3]
    assert outputs["vcode"][3] == 105 < bench.cfg.need(16)


@cocotb.test()
async def test_fault_lower_retry_after_commit(dut):
    """The retry of a frequency lower still holds when a table commit has raised the need of its
    ratio above the rail."""
    bench = Bench(dut)
    stepped_table(bench.cfg)
    bench.cfg.safe_ratio = 16
    bench.cfg.volt_slew = 0
    bench.cfg.pll_timeout = 64
    await bench.start()
    firmware = TableCommit(bench.cfg.op_vcode)

    # The PLL locks only on the retry of the fall to the safe ratio
    def late_lock(b):
        b.freq[5] = Responder(mode="late", late_delay=900, rise_delay=9)
    stimulus = await fault_during_lower(bench, 5, firmware, late_lock)
    await bench.run(4000, stimulus)

    assert bench.faulted and len(firmware.commits) == 1
    commit = firmware.commits[0]
    start = events_of(bench, 5, "freq")[-1][0]
    retries = [cycle for cycle, _ in events_of(bench, 5, "freq_retry")]
    locks = [cycle for cycle, _ in events_of(bench, 5, "lock")]
    assert bench.faulted < start < commit < retries[0] < locks[-1], (start, commit, retries, locks)
    outputs = bench.read()
    assert outputs["status_ratio"][5] == 16 and outputs["fault"][5]
    assert outputs["vcode"][5] == 105 < bench.cfg.need(16)


# ============================================================================
# Core rails
# ============================================================================
def cores_of(cluster):
    return range(cluster * CORES_PER_CLUSTER, (cluster + 1) * CORES_PER_CLUSTER)


def core_targets(cfg, cluster, ratio, cores=None):
    cores = cores_of(cluster) if cores is None else cores
    return [min(255, max(0, cfg.need(ratio) + cfg.core_trim[n])) for n in cores]


def rail_target(cfg, cluster, ratio, cores=None):
    return min(255, max([cfg.need(ratio)]
                        + [code + cfg.dropout for code in core_targets(cfg, cluster, ratio, cores)]))


def at_point(bench, cluster, ratio):
    """Cluster idle at the ratio with every core and the rail exactly at their targets."""
    seen = bench.read()
    cores = bench.cores_of(cluster)
    codes = [seen["status_core_vcode"][n] for n in cores]
    return (seen["status_ratio"][cluster] == ratio and not seen["status_busy"][cluster]
            and codes == core_targets(bench.cfg, cluster, ratio, cores)
            and seen["vcode"][cluster] == rail_target(bench.cfg, cluster, ratio, cores)
            and not any(seen["status_core_uncertain"][n] for n in cores))


class BankCommit:
    """Register block side of a commit of the table bank (table, trims and dropout): made at
    the end of cycle 319 unless the hold is high in that cycle."""

    def __init__(self, change):
        self.change = change
        self.request_cycle = None
        self.due = False
        self.held = 0
        self.commits = []
        self.hold = {}

    def __call__(self, bench, cycle):
        seen = bench.read()
        self.hold[cycle] = seen["commit_hold"]
        if self.due:
            self.change(bench.cfg)
            bench.inputs.commit_pending = 0
            self.due = False
            self.commits.append(cycle)
        if cycle == self.request_cycle:
            bench.inputs.commit_pending = 1
        if cycle % EPOCH_CYCLES == EPOCH_CYCLES - 1 and bench.inputs.commit_pending:
            if seen["commit_hold"]:
                self.held += 1
            else:
                self.due = True


@cocotb.test()
async def test_core_trims_raise_lower(dut):
    """A raise orders rail, cores and PLL, and a lower PLL, cores and rail, with trims of both
    signs at their limits and a nonzero dropout."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    bench.cfg.core_trim[8:12] = [-8, 7, -3, 2]
    bench.cfg.core_trim[20:24] = [3, -1, 0, -8]
    bench.cfg.dropout = 12
    await bench.run(600)
    for c in range(CLUSTERS):
        assert at_point(bench, c, BOOT_RATIO), (c, bench.read()["status_core_vcode"])
    bench.check_rails = True
    first_step = len(bench.core_log)

    marks = {}
    for name, ratio in (("raise", 64), ("lower", BOOT_RATIO)):
        marks[name] = len(bench.model.events)
        bench.set_targets([ratio] * CLUSTERS)
        await bench.run(1600)
        for c in range(CLUSTERS):
            assert at_point(bench, c, ratio), (name, c)

    # Ratio 16 needs 48, so cluster 2 ends with its cores at 40, 55, 45 and 50 under a rail at
    # 67, and its raise to ratio 64 (need 96) took them to 88, 103, 93 and 98
    seen = bench.read()
    assert [seen["status_core_vcode"][n] for n in cores_of(2)] == [40, 55, 45, 50]
    assert seen["vcode"][2] == 67 and seen["vcode"][0] == 60
    up = [name for _, c, name in bench.model.events[marks["raise"]:marks["lower"]]
          if c == 2 and not name.startswith("core_done")]
    down = [name for _, c, name in bench.model.events[marks["lower"]:]
            if c == 2 and not name.startswith("core_done")]
    assert up == ["volt_raise", "done", "core_step", "core_end", "freq", "lock"], up
    assert down == ["freq", "lock", "core_step", "core_end", "volt_lower", "done"], down
    raised = [code for _, n, code in bench.core_log[first_step:] if n in cores_of(2)]
    assert sorted(set(raised)) == sorted(set([88, 103, 93, 98, 40, 55, 45, 50])), raised
    assert bench.order_checks > 50000


@cocotb.test()
async def test_cores_complete_apart(dut):
    """Each core of a step completes on its own done, and the frequency follows the last."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    delays = [5, 60, 130, 210]
    for n, delay in zip(cores_of(4), delays):
        bench.core[n] = Responder(rise_delay=delay, fall_delay=3)
    falls = {}
    mixed = []

    def watch(b, cycle):
        seen = b.read()
        requests = [seen["core_vreq"][n] for n in cores_of(4)]
        for n in cores_of(4):
            if b.previous_requests[n % CORES_PER_CLUSTER] and not seen["core_vreq"][n]:
                falls[n] = cycle
            assert seen["status_core_req"][n] == seen["core_vreq"][n]
        if any(requests) and not all(requests):
            mixed.append(cycle)
        b.previous_requests = requests
    bench.previous_requests = [0] * CORES_PER_CLUSTER
    targets = [BOOT_RATIO] * CLUSTERS
    targets[4] = 40
    bench.set_targets(targets)
    await bench.run(1200, watch)

    order = sorted(falls, key=falls.get)
    assert order == list(cores_of(4)), falls
    assert falls[19] - falls[16] > 150 and mixed
    end = events_of(bench, 4, "core_end")[-1][0]
    freq = events_of(bench, 4, "freq")[-1][0]
    assert falls[19] <= end + 1 < freq
    assert at_point(bench, 4, 40)


@cocotb.test()
async def test_core_timeout_retry(dut):
    """A core that answers late times out, drains and completes on the retry, which raises only
    that core again."""
    bench = Bench(dut)
    bench.cfg.core_timeout = 4
    await bench.start()
    await bench.run(300)
    bench.core[13] = Responder(mode="late", late_delay=700)
    first_step = len(bench.core_log)
    cause = []

    def watch(b, cycle):
        seen = b.read()
        if seen["status_core_cause"][13]:
            cause.append((cycle, seen["status_core_uncertain"][13]))
    targets = [BOOT_RATIO] * CLUSTERS
    targets[3] = 40
    bench.set_targets(targets)
    await bench.run(3000, watch)

    kinds = sequence(bench, 3)
    assert kinds[-8:] == ["volt_raise", "done", "core_step", "core_timeout", "core_retry",
                          "core_end", "freq", "lock"], kinds
    rises = [n for _, n, _ in bench.core_log[first_step:] if n in cores_of(3)]
    assert sorted(rises) == [12, 13, 13, 14, 15], rises
    assert cause and cause[0][1] == 1
    seen = bench.read()
    assert not seen["fault"][3] and seen["status_core_cause"][12:16] == [0, 1, 0, 0]
    assert at_point(bench, 3, 40)


@cocotb.test()
async def test_core_fault_safe_ratio(dut):
    """A core that never answers times out twice, faults its cluster, which falls to the safe
    ratio and requests no rail or core again."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    bench.core[26] = Responder(mode="never")
    targets = [BOOT_RATIO] * CLUSTERS
    targets[6] = 64
    bench.set_targets(targets)
    await bench.run(3000)

    assert event_count(bench, "core_timeout", 6) == 2 and event_count(bench, "core_retry", 6) == 1
    seen = bench.read()
    assert seen["fault"] == [0, 0, 0, 0, 0, 0, 1, 0]
    assert seen["status_ratio"][6] == bench.cfg.safe_ratio
    assert seen["status_core_cause"][24:28] == [0, 0, 1, 0]
    assert seen["status_core_uncertain"][24:28] == [0, 0, 1, 0]
    # The core may be anywhere between its old code and the payload, and status shows the payload
    assert seen["core_vtarget"][26] == bench.cfg.need(64)
    assert seen["status_core_vcode"][26] == bench.cfg.need(64)
    rises = dict(bench.rises)
    await bench.run(800)
    assert bench.rises["volt"] == rises["volt"] and bench.rises["core"] == rises["core"]


@cocotb.test()
async def test_core_done_stuck(dut):
    """A core done stuck high faults the cluster as stuck with its cause bit, and the PLL is still
    lowered to the safe ratio."""
    bench = Bench(dut)
    await bench.start()
    targets = [BOOT_RATIO] * CLUSTERS
    targets[1] = 64
    bench.set_targets(targets)
    await bench.run(1500)
    assert at_point(bench, 1, 64)

    bench.core[6] = Responder(mode="stuck")
    targets[1] = 32
    bench.set_targets(targets)
    await bench.run(2500)
    seen = bench.read()
    assert seen["stuck"][1] and seen["fault"][1]
    assert seen["status_core_cause"][4:8] == [0, 0, 1, 0]
    assert seen["status_ratio"][1] == bench.cfg.safe_ratio and not seen["freq_req"][1]
    # Each drain wait after the lower expires on the done again and sets stuck once more
    kinds = sequence(bench, 1)
    first = kinds.index("stuck")
    assert kinds[first - 4:first + 3] == ["freq", "lock", "core_step", "core_end", "stuck", "freq",
                                          "lock"], kinds
    assert set(kinds[first + 3:]) == {"stuck"}, kinds
    assert bench.core[6].ack


@cocotb.test()
async def test_core_spurious_done(dut):
    """A core done with no request drains before the cluster issues any request."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    bench.core[21] = Responder(fall_delay=160)
    bench.core[21].ack = 1
    await bench.run(20)
    assert bench.read()["status_busy"][5]
    targets = [BOOT_RATIO] * CLUSTERS
    targets[5] = 40
    bench.set_targets(targets)
    quiet = []

    def watch(b, cycle):
        seen = b.read()
        if b.spurious and b.core[21].ack:
            quiet.append(seen["volt_req"][5] or any(seen["core_vreq"][n] for n in cores_of(5)))
        b.spurious = b.spurious and b.core[21].ack
    bench.spurious = True
    await bench.run(1500, watch)
    assert len(quiet) >= 120 and not any(quiet), quiet
    assert not bench.read()["fault"][5]
    assert sequence(bench, 5)[-6:] == ["volt_raise", "done", "core_step", "core_end", "freq",
                                       "lock"]
    assert at_point(bench, 5, 40)


@cocotb.test()
async def test_trim_commit_held_by_step(dut):
    """A trim commit waits for a core step in flight, and the trim then raises its core with the
    rail first."""
    bench = Bench(dut)
    bench.cfg.core_timeout = 400
    await bench.start()
    await bench.run(300)
    for n in cores_of(5):
        bench.core[n] = Responder(rise_delay=500)

    def trim(cfg):
        cfg.core_trim[21] = 5
    firmware = BankCommit(trim)

    def stimulus(b, cycle):
        seen = b.read()
        if firmware.request_cycle is None and seen["core_vreq"][21]:
            firmware.request_cycle = cycle + 1
        firmware(b, cycle)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[5] = 40
    bench.set_targets(targets)
    await bench.run(3000, stimulus)

    step = events_of(bench, 5, "core_step")[-2][0]
    end = events_of(bench, 5, "core_end")[-2][0]
    assert firmware.held >= 1 and len(firmware.commits) == 1, (firmware.held, firmware.commits)
    commit = firmware.commits[0]
    assert all(firmware.hold[cycle] for cycle in range(step + 1, end + 1))
    assert end < commit
    kinds = sequence(bench, 5)[-10:]
    assert kinds == ["volt_raise", "done", "core_step", "core_end", "volt_raise", "done",
                     "core_step", "core_end", "freq", "lock"], kinds
    assert commit < events_of(bench, 5, "volt_raise")[-1][0]
    assert bench.read()["status_core_vcode"][20:24] == [72, 77, 72, 72]
    assert at_point(bench, 5, 40)


@cocotb.test()
async def test_restore_under_second_commit(dut):
    """A trim commit that raises a core at the running ratio raises the rail and then the core
    while a second commit is pending, and the second commit lands after the step."""
    bench = Bench(dut)
    bench.cfg.core_timeout = 400
    await bench.start()
    await bench.run(300)
    for n in cores_of(3):
        bench.core[n] = Responder(rise_delay=300)

    def raise_trim(cfg):
        cfg.core_trim[13] = 6

    def lower_trim(cfg):
        cfg.core_trim[30] = -2
    changes = [raise_trim, lower_trim]
    firmware = BankCommit(lambda cfg: changes.pop(0)(cfg))
    firmware.request_cycle = bench.cycle + 10
    pending = {}

    def stimulus(b, cycle):
        firmware(b, cycle)
        if len(firmware.commits) == 1 and firmware.request_cycle < firmware.commits[0]:
            firmware.request_cycle = cycle + 1
        pending[cycle] = b.inputs.commit_pending
    await bench.run(1600, stimulus)

    assert len(firmware.commits) == 2, firmware.commits
    first, second = firmware.commits
    kinds = [(cycle, name) for cycle, name in events_of(bench, 3)
             if cycle >= first and not name.startswith("core_done")]
    assert [name for _, name in kinds] == ["volt_raise", "done", "core_step", "core_end"], kinds
    step, end = kinds[2][0], kinds[3][0]

    # The step starts under the second commit, which then waits for it
    assert pending[step] and firmware.held >= 1
    assert all(firmware.hold[cycle] for cycle in range(step + 1, end + 1))
    boundary = end + 1 + (EPOCH_CYCLES - 2 - end) % EPOCH_CYCLES
    assert second == boundary + 1, (second, end)
    assert bench.read()["status_core_vcode"][12:16] == [48, 54, 48, 48]
    assert at_point(bench, 3, BOOT_RATIO)


@cocotb.test()
async def test_uncertain_core_after_clear(dut):
    """A core left uncertain by a fault steps to its higher bound first after the clear, and
    only then down to its target."""
    bench = Bench(dut)
    bench.cfg.safe_ratio = BOOT_RATIO
    await bench.start()
    await bench.run(300)
    bench.core[29] = Responder(mode="never")
    targets = [BOOT_RATIO] * CLUSTERS
    targets[7] = 40
    bench.set_targets(targets)
    await bench.run(3000)
    seen = bench.read()
    assert seen["fault"][7] and seen["status_core_uncertain"][28:32] == [0, 1, 0, 0]
    low, high = bench.cfg.need(BOOT_RATIO), bench.cfg.need(40)
    assert seen["status_core_vcode"][28:32] == [high] * CORES_PER_CLUSTER

    bench.core[29] = Responder()
    targets[7] = BOOT_RATIO
    bench.set_targets(targets)
    first_step = len(bench.core_log)

    def clear(b, cycle):
        if cycle == b.cycle_clear:
            b.inputs.fault_clear = 1 << 7
    bench.cycle_clear = bench.cycle + 4
    await bench.run(2000, clear)
    steps = {}
    for cycle, n, code in bench.core_log[first_step:]:
        if n in cores_of(7):
            steps.setdefault(cycle, {})[n] = code
    payloads = [steps[cycle] for cycle in sorted(steps)]
    assert payloads == [{28: low, 29: high, 30: low, 31: low}, {29: low}], payloads
    assert sequence(bench, 7)[-6:] == ["core_step", "core_end", "core_step", "core_end",
                                       "volt_lower", "done"]
    assert at_point(bench, 7, BOOT_RATIO)


@cocotb.test()
async def test_core_reset_mid_step(dut):
    """A reset in the middle of a core step returns every core to the boot code, and no request
    rises before the first visits or while a done is still high."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    for n in cores_of(2):
        bench.core[n] = Responder(rise_delay=400, fall_delay=20)
    bench.core[9] = Responder(rise_delay=40, fall_delay=60)
    targets = [BOOT_RATIO] * CLUSTERS
    targets[2] = 64
    bench.set_targets(targets)

    def started(b, cycle):
        if b.core[9].ack and any(b.read()["core_vreq"][n] for n in cores_of(2)):
            b.mid_step = cycle
    bench.mid_step = None
    while bench.mid_step is None:
        await bench.run(1, started)
    await bench.reset_pulse()

    seen = bench.read()
    assert seen["core_vtarget"] == [BOOT_CORE_VCODE] * NUM_CORES
    assert seen["status_core_vcode"] == [BOOT_CORE_VCODE] * NUM_CORES
    assert not any(seen["core_vreq"]) and not any(seen["status_core_uncertain"])
    assert bench.inputs.core_vdone & (1 << 9)
    early = []
    done_seen = []
    requests = [0] * NUM_CORES

    # A done driven in cycle k reaches the sequencer in cycle k + 2, and a request it saw high
    # would rise in the cycle after
    def watch(b, cycle):
        seen = b.read()
        early.append(any(seen["core_vreq"]) or any(seen["volt_req"]) or any(seen["freq_req"]))
        for n in cores_of(2):
            rose = seen["core_vreq"][n] and not requests[n]
            assert not rose or not any(word >> n & 1 for word in done_seen[-3:]), (cycle, n)
        requests[:] = seen["core_vreq"]
        done_seen.append(b.inputs.core_vdone)
    await bench.run(3, watch)
    assert not any(early)
    await bench.run(2000, watch)
    kinds = sequence(bench, 2)
    assert "core_step" in kinds and kinds[-2:] == ["freq", "lock"], kinds
    assert at_point(bench, 2, 64)


@cocotb.test()
async def test_core_code_limit(dut):
    """A core whose target needs a rail above code 255 is not stepped, and the frequency is not
    raised to a ratio that a core cannot reach."""
    bench = Bench(dut)
    bench.cfg.op_vcode[NUM_OP_POINTS - 1] = 250
    top_ratio = bench.cfg.op_ratio[NUM_OP_POINTS - 1]
    start_ratio = bench.cfg.op_ratio[NUM_OP_POINTS - 2]
    await bench.start()
    targets = [BOOT_RATIO] * CLUSTERS
    targets[0] = start_ratio
    bench.set_targets(targets)
    await bench.run(1500)
    assert at_point(bench, 0, start_ratio)

    # Core 0 needs 257 at the top ratio, and the dropout puts every core out of reach
    bench.cfg.core_trim[0:4] = [7, 0, -8, 0]
    bench.cfg.dropout = 10
    targets[0] = top_ratio
    bench.set_targets(targets)
    await bench.run(1500)
    seen = bench.read()
    assert seen["vcode"][0] == 255 and seen["status_ratio"][0] == start_ratio
    assert seen["status_core_vcode"][0:4] == [bench.cfg.need(start_ratio)] * CORES_PER_CLUSTER
    assert sequence(bench, 0)[-2:] == ["volt_raise", "done"]
    assert not seen["fault"][0] and not seen["status_busy"][0]

    # Without the dropout the cores step, but core 0 stays short of 257 and holds the PLL
    bench.cfg.dropout = 0
    await bench.run(1000)
    seen = bench.read()
    assert seen["status_core_vcode"][0:4] == [255, 250, 242, 250]
    assert seen["status_ratio"][0] == start_ratio
    assert sequence(bench, 0)[-2:] == ["core_step", "core_end"]

    bench.cfg.core_trim[0] = 5
    await bench.run(1000)
    seen = bench.read()
    assert seen["status_ratio"][0] == top_ratio
    assert seen["status_core_vcode"][0:4] == [255, 250, 242, 250]
    assert sequence(bench, 0)[-2:] == ["freq", "lock"]


@cocotb.test()
async def test_cap_during_core_step(dut):
    """A cap below the running ratio that arrives during the core step of a raise lowers the
    frequency first, and the cores then step once, to their need at the capped ratio."""
    bench = Bench(dut)
    bench.cfg.hot_ratio = 8
    bench.cfg.core_timeout = 400
    await bench.start()
    await bench.run(300)
    for n in cores_of(2):
        bench.core[n] = Responder(rise_delay=300)
    first_step = len(bench.core_log)
    mark = len(bench.model.events)

    def heat(b, cycle):
        if any(b.read()["core_vreq"][n] for n in cores_of(2)):
            b.inputs.hot = 1 << 2
    targets = [BOOT_RATIO] * CLUSTERS
    targets[2] = 40
    bench.set_targets(targets)
    await bench.run(3000, heat)

    kinds = [name for _, c, name in bench.model.events[mark:]
             if c == 2 and not name.startswith("core_done")]
    assert kinds == ["volt_raise", "done", "core_step", "core_end", "freq", "lock", "core_step",
                     "core_end", "volt_lower", "done"], kinds
    codes = [code for _, n, code in bench.core_log[first_step:] if n in cores_of(2)]
    steps = [bench.cfg.need(40)] * CORES_PER_CLUSTER + [bench.cfg.need(8)] * CORES_PER_CLUSTER
    assert codes == steps, codes
    assert at_point(bench, 2, 8)


@cocotb.test()
async def test_raise_under_dropout(dut):
    """A frequency raise waits until need plus trim plus dropout fits under the rail for every
    core, where the rail is held at code 255."""
    bench = Bench(dut)
    bench.cfg.op_vcode = [40, 48, 56, 64] + [230] * (NUM_OP_POINTS - 4)
    bench.cfg.core_trim[0:4] = [0, 3, 0, 0]
    bench.cfg.dropout = 10
    await bench.start()
    targets = [BOOT_RATIO] * CLUSTERS
    targets[0] = 40
    bench.set_targets(targets)
    await bench.run(1500)
    assert at_point(bench, 0, 40) and bench.read()["vcode"][0] == 243

    # Ratio 48 needs the same code as ratio 40, so the cores are already at their targets, and
    # only the dropout holds the PLL back
    bench.cfg.dropout = 40
    await bench.run(600)
    assert bench.read()["vcode"][0] == 255
    mark = len(bench.model.events)
    targets[0] = 48
    bench.set_targets(targets)
    for dropout, ratio in ((40, 40), (25, 40), (22, 48)):
        bench.cfg.dropout = dropout
        await bench.run(800)
        seen = bench.read()
        assert seen["status_ratio"][0] == ratio and not seen["status_busy"][0], dropout
    kinds = [name for _, c, name in bench.model.events[mark:] if c == 0]
    assert kinds == ["freq", "lock"], kinds
    assert bench.read()["vcode"][0] == 255 and not bench.read()["fault"][0]


@cocotb.test()
async def test_freq_retry_under_dropout(dut):
    """A retried frequency raise is dropped when a dropout raised during its drain leaves a core
    too close to the rail."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    bench.freq[4] = Responder(mode="never")

    def raise_dropout(b, cycle):
        if events_of(b, 4, "freq_timeout"):
            b.cfg.dropout = 30
    targets = [BOOT_RATIO] * CLUSTERS
    targets[4] = 40
    bench.set_targets(targets)
    mark = len(bench.model.events)
    await bench.run(2000, raise_dropout)

    kinds = [name for _, c, name in bench.model.events[mark:]
             if c == 4 and not name.startswith("core_done")]
    assert kinds[:6] == ["volt_raise", "done", "core_step", "core_end", "freq",
                         "freq_timeout"], kinds
    assert "freq_retry" not in kinds, kinds
    assert not bench.read()["fault"][4]


@cocotb.test()
async def test_volt_retry_under_dropout(dut):
    """A retried rail raise is dropped when a dropout raised during its drain puts a core within
    the dropout of its code, and rule 1 raises the rail afresh."""
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    bench.volt[3] = Responder(mode="never")
    codes = []

    def watch(b, cycle):
        seen = b.read()
        if seen["volt_req"][3] and not b.previous_volt:
            codes.append(seen["volt_target"][3])
        b.previous_volt = seen["volt_req"][3]
        if events_of(b, 3, "volt_timeout") and b.cfg.dropout == 0:
            b.cfg.dropout = 30
            b.volt[3] = Responder()
    bench.previous_volt = 0
    targets = [BOOT_RATIO] * CLUSTERS
    targets[3] = 40
    bench.set_targets(targets)
    mark = len(bench.model.events)
    await bench.run(2500, watch)

    # The first raise goes to the need of ratio 40, and the raise after the drop keeps the new
    # dropout above the core targets at that ratio
    kinds = [name for _, c, name in bench.model.events[mark:] if c == 3]
    assert kinds[:4] == ["volt_raise", "volt_timeout", "volt_raise", "done"], kinds
    need = bench.cfg.need(40)
    assert codes[:2] == [need, need + 30], codes
    assert at_point(bench, 3, 40)


@cocotb.test()
async def test_random_cores(dut):
    """Random traffic with random trims, dropout and core responders, model compared every
    cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_RANDOM_CORES)

    def stimulus(b, cycle):
        random_stimulus(b, rng, misbehave=True)
        core_stimulus(b, rng)
    await bench.run(30000, stimulus)
    for kind in ("core_step", "core_end", "core_timeout", "core_retry"):
        assert event_count(bench, kind) > 0, kind


def core_stimulus(bench, rng):
    cfg = bench.cfg
    if rng.random() < 0.001:
        cfg.core_trim = [rng.randrange(-8, 8) for _ in range(NUM_CORES)]
        cfg.dropout = rng.choice([0, 0, 5, 12, 63])
        cfg.core_slew = rng.randrange(0, 3)
        cfg.core_timeout = rng.randrange(1, 8)
    if rng.random() < 0.004:
        n = rng.randrange(bench.cores)
        mode = rng.choice(["normal", "normal", "late", "never", "stuck", "double"])
        old = bench.core[n]
        bench.core[n] = Responder(mode=mode, rise_delay=rng.randrange(3, 30),
                                  fall_delay=rng.randrange(1, 40),
                                  late_delay=rng.randrange(30, 120),
                                  echo_gap=rng.randrange(1, 8),
                                  echo_length=rng.randrange(1, 30),
                                  ack=old.ack, request_seen=old.request_seen)


@cocotb.test()
async def test_random_traffic(dut):
    """Random targets, caps, settings and responders, model compared every cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_RANDOM_TRAFFIC)
    await bench.run(20000, lambda b, cycle: random_stimulus(b, rng, misbehave=False))
    assert event_count(bench, "freq") > 100
    assert event_count(bench, "volt_lower") > 10


@cocotb.test()
async def test_random_misbehaviour(dut):
    """Random traffic with responders that are late, double, silent or stuck."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_RANDOM_MISBEHAVE)
    await bench.run(30000, lambda b, cycle: random_stimulus(b, rng, misbehave=True))
    for kind in ("volt_timeout", "freq_timeout", "volt_retry", "freq_retry", "stuck"):
        assert event_count(bench, kind) > 0, kind


@cocotb.test()
async def test_random_reset(dut):
    """Resets in mid-traffic return every cluster to the boot point."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_RANDOM_RESET)
    for _ in range(6):
        await bench.run(rng.randrange(300, 3000),
                        lambda b, cycle: random_stimulus(b, rng, misbehave=True))
        await bench.reset_pulse()
        outputs = bench.read()
        assert outputs["freq_ratio"] == [BOOT_RATIO] * CLUSTERS
        assert not any(outputs["volt_req"]) and not any(outputs["fault"])
    await bench.run(2000, lambda b, cycle: random_stimulus(b, rng, misbehave=False))


def random_stimulus(bench, rng, misbehave):
    cfg = bench.cfg
    if rng.random() < 0.01:
        bench.set_targets([rng.randrange(0, 140) for _ in range(CLUSTERS)])
    if rng.random() < 0.002:
        bench.inputs.hot = rng.randrange(256)
    if rng.random() < 0.002:
        bench.inputs.critical = rng.randrange(256) & rng.randrange(256)
    if rng.random() < 0.002:
        bench.inputs.ext_active = rng.randrange(2)
    if rng.random() < 0.003:
        bench.inputs.fault_clear = rng.randrange(256)
    if rng.random() < 0.001:
        cfg.manual_enable ^= 1
        cfg.manual_ratio = [rng.randrange(0, 140) for _ in range(CLUSTERS)]
    if rng.random() < 0.001:
        base = rng.randrange(20, 60)
        steps = sorted(rng.randrange(0, 8) for _ in range(NUM_OP_POINTS))
        cfg.op_vcode = [min(255, base + 6 * i + steps[i]) for i in range(NUM_OP_POINTS)]
        cfg.op_ratio = [min(255, 8 * (i + 1) + rng.randrange(0, 4)) for i in range(NUM_OP_POINTS)]
        cfg.volt_slew = rng.randrange(0, 3)
        cfg.volt_timeout = rng.randrange(1, 8)
        cfg.pll_timeout = rng.randrange(1, 6)
        cfg.drain_time = rng.randrange(0, 6)
    if misbehave and rng.random() < 0.004:
        cluster = rng.randrange(bench.clusters)
        rails = bench.volt if rng.random() < 0.5 else bench.freq
        mode = rng.choice(["normal", "normal", "late", "never", "stuck", "double"])
        old = rails[cluster]
        rails[cluster] = Responder(mode=mode, rise_delay=rng.randrange(3, 30),
                                   fall_delay=rng.randrange(1, 40),
                                   late_delay=rng.randrange(30, 120),
                                   echo_gap=rng.randrange(1, 8),
                                   echo_length=rng.randrange(1, 30),
                                   ack=old.ack, request_seen=old.request_seen)
