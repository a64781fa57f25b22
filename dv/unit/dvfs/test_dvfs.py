# ============================================================================
# test_dvfs.py : DVFS sequencer unit tests against the cycle model
# ============================================================================

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from dvfs_model import NUM_OP_POINTS, DvfsConfig, DvfsInputs, DvfsModel

CLUSTERS = 8
BOOT_RATIO = 16
BOOT_VCODE = 64

SEED_RANDOM_TRAFFIC = 0x5EED_0901
SEED_RANDOM_MISBEHAVE = 0x5EED_0902
SEED_RANDOM_RESET = 0x5EED_0903

# Timeouts count ticks of 32 visits
TICK_CYCLES = 32 * CLUSTERS

OUTPUT_BYTES = ("freq_ratio", "volt_target", "vcode", "status_ratio", "status_vcode")
OUTPUT_BITS = ("freq_req", "volt_req", "fault", "stuck", "status_busy", "status_fault",
               "status_stuck")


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
    def __init__(self, dut, cfg=None):
        self.dut = dut
        self.cfg = cfg or DvfsConfig()
        self.inputs = DvfsInputs()
        self.model = DvfsModel(CLUSTERS, BOOT_RATIO, BOOT_VCODE)
        self.volt = [Responder() for _ in range(CLUSTERS)]
        self.freq = [Responder(rise_delay=9) for _ in range(CLUSTERS)]
        self.cycle = 0
        self.checked = 0
        self.rises = {"volt": 0, "freq": 0}
        self.rail_volt = [BOOT_VCODE] * CLUSTERS
        self.rail_ratio = [BOOT_RATIO] * CLUSTERS
        self.order_checks = 0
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
        dut.commit_pending.value = inputs.commit_pending
        dut.target_ratio.value = pack(inputs.target_ratio, 8)
        dut.hot.value = inputs.hot
        dut.critical.value = inputs.critical
        dut.ext_active.value = inputs.ext_active
        dut.fault_clear.value = inputs.fault_clear
        dut.freq_lock.value = inputs.freq_lock
        dut.volt_done.value = inputs.volt_done

    def read(self):
        dut = self.dut
        seen = {}
        for name in OUTPUT_BYTES:
            seen[name] = unpack(int(getattr(dut, name).value), 8, CLUSTERS)
        seen["volt_slew_out"] = unpack(int(dut.volt_slew_out.value), 3, CLUSTERS)
        for name in OUTPUT_BITS:
            seen[name] = unpack(int(getattr(dut, name).value), 1, CLUSTERS)
        seen["status_timeout"] = int(dut.status_timeout.value)
        seen["commit_hold"] = int(dut.commit_hold.value)
        seen["status_fault_rise"] = int(dut.status_fault_rise.value)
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
            for c in range(CLUSTERS):
                lock |= self.freq[c].tick(seen["freq_req"][c], seen["freq_ratio"][c]) << c
                done |= self.volt[c].tick(seen["volt_req"][c], seen["volt_target"][c]) << c
            self.inputs.freq_lock = lock
            self.inputs.volt_done = done
            self.drive()
            self.model.step(self.cfg, self.inputs, self.cycle)
            self.cycle += 1
            self.inputs.fault_clear = 0

    def observe(self, seen):
        """Follow the rails from the pins and check their physical order."""
        previous = self.previous or seen
        for c in range(CLUSTERS):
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
        self.previous = seen

    def set_targets(self, targets):
        self.inputs.target_ratio = list(targets)

    def settled(self, targets, exact=False):
        """Every cluster is idle at its target with at least the code it needs."""
        outputs = self.read()
        for c in range(CLUSTERS):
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
    # The default table needs code 48 at ratio 16, below the boot code, so nothing moves
    assert bench.rises == {"volt": 0, "freq": 0}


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
    assert bench.settled(up), bench.read()
    assert bench.read()["vcode"] == [max(BOOT_VCODE, bench.cfg.need(t)) for t in up]
    bench.set_targets(down)
    await bench.run(1200)
    assert bench.settled(down, exact=True), bench.read()
    assert event_count(bench, "volt_lower") == CLUSTERS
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
    kinds = [name for _, c, name in bench.model.events if c == 2][-4:]
    assert kinds == ["volt_lower", "done", "volt_raise", "done"], kinds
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
        cluster = rng.randrange(CLUSTERS)
        rails = bench.volt if rng.random() < 0.5 else bench.freq
        mode = rng.choice(["normal", "normal", "late", "never", "stuck", "double"])
        old = rails[cluster]
        rails[cluster] = Responder(mode=mode, rise_delay=rng.randrange(3, 30),
                                   fall_delay=rng.randrange(1, 40),
                                   late_delay=rng.randrange(30, 120),
                                   echo_gap=rng.randrange(1, 8),
                                   echo_length=rng.randrange(1, 30),
                                   ack=old.ack, request_seen=old.request_seen)
