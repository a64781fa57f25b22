# ============================================================================
# test_limit_ctrl.py : limit controller unit tests
# ============================================================================

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from limit_reference import (CLUSTERS, GAPS, LimitConfig, LimitInputs, LimitModel, item_cycles,
                             lns_flags)
from unit.power.lns_float import (ALOG_REQ_FIELDS, ALOG_RSP_FIELDS, LNS_REQ_FIELDS,
                                  LNS_RSP_FIELDS, OP_DIV, ZERO_WORD, ConverterResponder,
                                  LnsResponder, antilog, from_float, lns_op, pack, pack_array,
                                  signed, split, to_float, unpack, unpack_array)
from unit.power.power_reference import request_cycles

EPOCH     = 320

SEED_RANDOM_RUNS = 0x5EED_0801
SEED_CAPS        = 0x5EED_0802
SEED_AVERAGE     = 0x5EED_0803
SEED_STALLS      = 0x5EED_0804
SEED_LOST        = 0x5EED_0805
SEED_LATE        = 0x5EED_0806
SEED_IDLE        = 0x5EED_0807
SEED_FLAGS       = 0x5EED_0808
SEED_SETTINGS    = 0x5EED_0809
SEED_UNREAD_SLOT = 0x5EED_080A
SEED_NOISE       = 0x5EED_080B
SEED_RSP_JUNK    = 0x5EED_080C

# Item numbers of the pool per weight, the first ratio and the first step result
POOL_ITEM  = 50
RATIO_ITEM = 60
STEP_ITEM  = 68

# Epoch cycles in which the power stage presents a request
POWER_BUSY = {cycle for cycle, _, _ in request_cycles()}

LIMIT_CFG_FIELDS = [("enable", 1), ("log_f_min", 15), ("log_f_max", 15), ("log_f_hot", 15),
                    ("log_f_ext", 15), ("log_f_safe", 15)]

STATUS_FIELDS = [("average", 46), ("headroom", 34), ("exceeded", 2), ("log_f", 120),
                 ("clamped", 8), ("current_limited", 8), ("finish_cycle", 9), ("overrun", 1),
                 ("exceeded_rise", 1)]

LNS_RSP_WIDTH = sum(width for _, width in LNS_RSP_FIELDS)


def bits(flags):
    return sum(int(flag) << index for index, flag in enumerate(flags))


# ============================================================================
# Responders
# ============================================================================
class TimedLnsResponder(LnsResponder):
    """LNS unit that can answer a chosen item of a run late or never.

    late maps (epoch, item number) to the absolute arrival cycle, or to None for a lost
    response. With noise set, a cycle without a limit response carries a random response of the
    power stage where the power stage gets its results, and a random word with valid low
    elsewhere.
    """

    def __init__(self, dut, ready):
        super().__init__(dut, src=1, ready=ready)
        self.late = {}
        self.items = {}
        self.refused = []
        self.noise = None
        self.junk = []

    def filler(self, cycle):
        """Response word and valid of a cycle without a limit response."""
        if self.noise is None:
            return 0, False
        word = self.noise.getrandbits(LNS_RSP_WIDTH)
        valid = (cycle - self.latency) % EPOCH in POWER_BUSY
        if valid:
            word &= ~(1 << (LNS_RSP_WIDTH - 1))
        self.junk.append((cycle, valid, unpack(LNS_RSP_FIELDS, word)))
        return word, valid

    def step(self, cycle):
        dut = self.dut
        ready = self.ready(cycle)
        dut.lns_req_ready_i.value = int(ready)
        if int(dut.lns_req_valid_o.value) and not ready:
            self.refused.append(cycle)
        if int(dut.lns_req_valid_o.value) and ready:
            request = unpack(LNS_REQ_FIELDS, int(dut.lns_req_o.value))
            epoch = cycle // EPOCH
            self.items[epoch] = item = self.items.get(epoch, 0) + 1
            arrival = self.late.get((epoch, item), cycle + self.latency)
            request["cycle"] = cycle
            request["arrival"] = arrival
            self.accepted.append(request)
            if arrival is not None:
                res, res_ext = lns_op(request["op"], request["a"], request["b"], request["ext"],
                                      request["a_ext"], signed(request["coef"], 8),
                                      request["shift"])
                overflow, underflow = lns_flags(request["op"], request["a"], request["b"],
                                                request["ext"], request["a_ext"],
                                                signed(request["coef"], 8), request["shift"])
                request["flags"] = (overflow, underflow)
                assert arrival not in self.pending, f"two LNS responses in cycle {arrival}"
                self.pending[arrival] = pack(LNS_RSP_FIELDS, {"src": self.src,
                                                              "tag": request["tag"],
                                                              "res": res, "res_ext": res_ext,
                                                              "overflow": overflow,
                                                              "underflow": underflow})
        response = self.pending.pop(cycle, None)
        valid = response is not None
        if not valid:
            response, valid = self.filler(cycle)
        dut.lns_rsp_valid_i.value = int(valid)
        dut.lns_rsp_i.value = response


class LossyConverterResponder(ConverterResponder):
    """Antilog converter that loses the responses listed in lost as (epoch, cluster)."""

    def __init__(self, *args):
        super().__init__(*args)
        self.lost = set()
        self.arrivals = []

    def step(self, cycle):
        if int(self.valid.value):
            request = int(self.request.value)
            cluster = unpack(ALOG_REQ_FIELDS, request)["tag"]
            if (cycle // EPOCH, cluster) not in self.lost:
                self.pending[cycle + self.latency] = (cluster, self.function(request))
        cluster, response = self.pending.pop(cycle, (None, None))
        if response is not None:
            self.arrivals.append((cycle, cluster))
        self.rsp_valid.value = int(response is not None)
        self.response.value = response or 0


class SettingsFile:
    """Limit settings file of the register block, read with one cycle of latency.

    The active copy changes only at a boundary, when a committed copy is pending, or at once
    through load() between runs. A cycle without a read drives a junk slot, so a word used
    without its read shows up in the results.
    """

    def __init__(self, dut, cfg):
        self.dut = dut
        self.active = self.slots(cfg)
        self.pending = None
        self.answer = None
        self.reads = []
        self.junk = random.Random(SEED_UNREAD_SLOT)

    @staticmethod
    def slots(cfg):
        words = list(cfg.limit) + list(cfg.log_alpha) + list(cfg.log_keep) + [cfg.current_max]
        words.append((cfg.gain_coef & 0xFF) | (cfg.gain_shift << 8))
        return words + list(cfg.weight)

    def load(self, cfg):
        self.active = self.slots(cfg)

    def commit(self, cfg):
        self.pending = self.slots(cfg)

    def drive(self, offset):
        """Drives the slot read in the previous cycle, before the design settles."""
        if offset == 0 and self.pending is not None:
            self.active, self.pending = self.pending, None
        if self.answer is None:
            self.dut.set_data_i.value = self.junk.getrandbits(23)
        else:
            self.dut.set_data_i.value = self.answer

    def sample(self, cycle):
        """Takes the read of this cycle once the design has settled."""
        self.answer = None
        if int(self.dut.set_read_o.value):
            address = int(self.dut.set_addr_o.value)
            assert address < len(self.active), f"cycle {cycle}: settings word {address}"
            self.reads.append((cycle, address))
            # Slot bits above the setting are never written by the register block
            self.answer = self.active[address]


# ============================================================================
# Bench
# ============================================================================
class LimitBench:

    def __init__(self, dut, cfg, power_busy=True):
        self.dut = dut
        self.cfg = cfg
        self.cycle = 0
        self.inputs = {}
        self.power_valid_epochs = set(range(1 << 12))
        self.power_busy = power_busy
        self.lns = TimedLnsResponder(dut, ready=self.ready)
        self.settings = SettingsFile(dut, cfg)
        self.alog = LossyConverterResponder(dut.alog_req_valid_o, dut.alog_req_o,
                                            dut.alog_rsp_valid_i, dut.alog_rsp_i,
                                            self.alog_function)
        self.target_valid_cycles = []
        self.overrun_cycles = []
        self.rise_cycles = []
        self.ratios_at_post = []
        self.flags = None
        self.flag_changes = []

    def ready(self, cycle):
        return not (self.power_busy and cycle % EPOCH in POWER_BUSY)

    @staticmethod
    def alog_function(value):
        request = unpack(ALOG_REQ_FIELDS, value)
        return pack(ALOG_RSP_FIELDS, {"src": request["src"], "tag": request["tag"],
                                      "res": antilog(request["value"])})

    def drive_cfg(self):
        """Loads the settings file and drives the clamps."""
        cfg = self.cfg
        self.settings.load(cfg)
        self.dut.cfg_i.value = pack(LIMIT_CFG_FIELDS, {
            "enable": cfg.enable,
            "log_f_min": cfg.log_f_min & 0x7FFF,
            "log_f_max": cfg.log_f_max & 0x7FFF,
            "log_f_hot": cfg.log_f_hot & 0x7FFF,
            "log_f_ext": cfg.log_f_ext & 0x7FFF,
            "log_f_safe": cfg.log_f_safe & 0x7FFF,
        })

    def drive_inputs(self, inputs):
        dut = self.dut
        dut.die_power_i.value = inputs.die_power
        dut.cluster_power_i.value = pack_array(inputs.cluster_power, 17)
        dut.cluster_log_v_i.value = pack_array(inputs.cluster_log_v, 17)
        dut.hot_i.value = bits(inputs.hot)
        dut.critical_i.value = bits(inputs.critical)
        dut.fault_i.value = bits(inputs.fault)
        dut.ext_active_i.value = inputs.ext_active
        dut.manual_i.value = inputs.manual

    async def reset(self):
        dut = self.dut
        Clock(dut.clk, 4, unit="ns").start(start_high=False)
        dut.rst_n.value = 0
        self.drive_cfg()
        dut.epoch_cycle_i.value = 0
        dut.epoch_last_i.value = 0
        dut.power_valid_i.value = 0
        dut.lns_req_ready_i.value = 1
        dut.lns_rsp_valid_i.value = 0
        dut.lns_rsp_i.value = 0
        dut.alog_req_ready_i.value = 1
        dut.alog_rsp_valid_i.value = 0
        dut.alog_rsp_i.value = 0
        dut.set_data_i.value = 0
        self.drive_inputs(LimitInputs(ZERO_WORD, [ZERO_WORD] * CLUSTERS, [ZERO_WORD] * CLUSTERS))
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def restart(self):
        """Reset in mid-run; the LNS unit and the antilog converter are reset as well."""
        self.dut.rst_n.value = 0
        self.dut.lns_rsp_valid_i.value = 0
        self.dut.alog_rsp_valid_i.value = 0
        self.lns.pending.clear()
        self.lns.accepted.clear()
        self.alog.pending.clear()
        self.settings.answer = None
        self.cycle = 0
        self.target_valid_cycles.clear()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            epoch, offset = divmod(self.cycle, EPOCH)
            dut.epoch_cycle_i.value = offset
            dut.epoch_last_i.value = int(offset == EPOCH - 1)
            dut.power_valid_i.value = int(offset == EPOCH - 1 and epoch in self.power_valid_epochs)
            if offset == 0 and epoch in self.inputs:
                self.drive_inputs(self.inputs[epoch])
            self.settings.drive(offset)
            self.lns.step(self.cycle)
            self.alog.step(self.cycle)
            status = unpack(STATUS_FIELDS, int(dut.status_o.value))
            if int(dut.target_valid_o.value):
                self.target_valid_cycles.append(self.cycle)
                self.ratios_at_post.append(unpack_array(int(dut.target_ratio_o.value),
                                                        CLUSTERS, 8))
            if status["overrun"]:
                self.overrun_cycles.append(self.cycle)
            if status["exceeded_rise"]:
                self.rise_cycles.append(self.cycle)
            flags = (status["clamped"], status["current_limited"])
            if self.flags is not None and flags != self.flags:
                self.flag_changes.append((self.cycle, flags))
            self.flags = flags
            await ReadOnly()
            self.settings.sample(self.cycle)
            await FallingEdge(dut.clk)
            self.cycle += 1

    def status(self):
        status = unpack(STATUS_FIELDS, int(self.dut.status_o.value))
        status["average"] = unpack_array(status["average"], 2, 23)
        status["headroom"] = unpack_array(status["headroom"], 2, 17)
        status["log_f"] = [value - (1 << 15) if value >> 14 else value
                           for value in unpack_array(status["log_f"], CLUSTERS, 15)]
        return status

    def accepted_in(self, epoch):
        fields = ("op", "ext", "a", "a_ext", "b", "coef", "shift")
        return [{name: request[name] for name in fields} for request in self.lns.accepted
                if epoch * EPOCH <= request["cycle"] < (epoch + 1) * EPOCH]

    def arrived(self, epoch):
        """Items of the run in epoch whose results came before the next boundary."""
        end = (epoch + 1) * EPOCH
        requests = [request for request in self.lns.accepted
                    if epoch * EPOCH <= request["cycle"] < end]
        return {item for item, request in enumerate(requests, start=1)
                if request["arrival"] is not None and request["arrival"] < end}

    def posted(self, epoch):
        """Clusters whose antilog results came in epoch."""
        return {cluster for cycle, cluster in self.alog.arrivals
                if epoch * EPOCH <= cycle < (epoch + 1) * EPOCH}

    def ratios(self):
        return unpack_array(int(self.dut.target_ratio_o.value), CLUSTERS, 8)


def check_state(bench, model, label):
    status = bench.status()
    assert status["average"] == [(value << 6) | ext for value, ext in model.average], label
    assert status["headroom"] == model.headroom, label
    assert status["exceeded"] == bits(model.exceeded), label
    assert status["log_f"] == model.log_f, f"{label}: log_f {status['log_f']} != {model.log_f}"
    assert status["clamped"] == bits(model.published_clamped), label
    assert status["current_limited"] == bits(model.published_current_limited), label
    ratios = unpack_array(int(bench.dut.target_ratio_o.value), CLUSTERS, 8)
    assert ratios == model.ratio, f"{label}: ratios {ratios} != {model.ratio}"


def divisions_by_zero(bench, epoch):
    """Items of a run that divide a non-zero word by the zero word, which sets the LNS
    overflow flag."""
    return [number for number, request in enumerate(bench.accepted_in(epoch), start=1)
            if request["op"] == OP_DIV and not split(request["a"])[0] and split(request["b"])[0]]


def base_config(rng):
    alpha_short = 1 / 8
    alpha_long = 1 / 32
    keep = [from_float(1 - alpha_short), from_float(1 - alpha_long)]
    alpha = [from_float(1 - to_float(value)) for value in keep]
    return LimitConfig(
        enable=1,
        limit=[from_float(rng.uniform(60, 90)), from_float(rng.uniform(50, 80))],
        log_alpha=alpha,
        log_keep=keep,
        current_max=from_float(rng.uniform(20, 60)),
        weight=[from_float(1 / CLUSTERS)] * CLUSTERS,
        gain_coef=rng.randrange(16, 64),
        gain_shift=6,
        log_f_min=2 * 1024,
        log_f_max=rng.randrange(5 * 1024, 7 * 1024),
        log_f_hot=4 * 1024 + 512,
        log_f_ext=5 * 1024,
        log_f_safe=3 * 1024,
    )


def random_inputs(rng):
    cluster = [rng.uniform(4, 16) for _ in range(CLUSTERS)]
    return LimitInputs(
        die_power=from_float(sum(cluster)),
        cluster_power=[from_float(value) for value in cluster],
        cluster_log_v=[from_float(rng.uniform(0.6, 1.1)) for _ in range(CLUSTERS)],
    )


async def run_epochs(bench, model, epochs, first_run_epoch=1, label=""):
    """Runs in consecutive epochs, each checked against the model."""
    for index in range(epochs):
        epoch = first_run_epoch + index
        await bench.run(EPOCH)
        requests = model.run(bench.cfg, bench.inputs[epoch])
        seen = bench.accepted_in(epoch)
        assert len(seen) == len(requests), f"{label} epoch {epoch}: {len(seen)} requests"
        for number, (expected, actual) in enumerate(zip(requests, seen)):
            assert expected == actual, f"{label} epoch {epoch} item {number + 1}: {expected} {actual}"
        check_state(bench, model, f"{label} epoch {epoch}")


async def run_aborted(bench, model, epoch, label=""):
    """A run aborted at the end of epoch and the skipped epoch after it, against the model."""
    await bench.run(EPOCH)
    requests = model.run(bench.cfg, bench.inputs[epoch], arrived=bench.arrived(epoch),
                         posted=bench.posted(epoch))
    seen = bench.accepted_in(epoch)
    assert seen == requests[:len(seen)], f"{label} epoch {epoch}: request stream"

    # The stream is compared as a prefix, so it must reach every item answered late or never
    held = [item for run, item in bench.lns.late if run == epoch]
    assert seen and all(item <= len(seen) for item in held), (
        f"{label} epoch {epoch}: {len(seen)} requests, items {held} answered late or never")
    check_state(bench, model, f"{label} epoch {epoch} at the boundary")

    # Results of the aborted run that come after the boundary change nothing
    await bench.run(EPOCH)
    assert not bench.accepted_in(epoch + 1), f"{label}: the start after the overrun ran"
    check_state(bench, model, f"{label} epoch {epoch + 1}, late results")
    assert (epoch + 1) * EPOCH in bench.overrun_cycles, f"{label}: no overrun pulse"
    assert not [cycle for cycle in bench.target_valid_cycles
                if epoch * EPOCH <= cycle < (epoch + 2) * EPOCH], f"{label}: aborted run posted"


async def random_bench(dut, seed, epochs, noise=None):
    """Bench out of reset with random inputs for `epochs` epochs, and a fresh model."""
    rng = random.Random(seed)
    bench = LimitBench(dut, base_config(rng))
    bench.lns.noise = noise
    for epoch in range(epochs):
        bench.inputs[epoch] = random_inputs(rng)
    await bench.reset()
    await bench.run(EPOCH)
    return bench, LimitModel()


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_random_runs(dut):
    """Request stream, state and posting time of consecutive runs against the model."""
    bench, model = await random_bench(dut, SEED_RANDOM_RUNS, 8)
    await run_epochs(bench, model, 6, label="random")

    accepted, last_alog = item_cycles(bench.ready, 0)
    expected_posts = [epoch * EPOCH + last_alog + 1 for epoch in range(1, 7)]
    assert bench.target_valid_cycles == expected_posts
    assert bench.status()["finish_cycle"] == last_alog
    assert not bench.overrun_cycles
    dut._log.info("limit run posts in epoch cycle %d, last LNS item accepted in cycle %d",
                  last_alog + 1, accepted[-1])


@cocotb.test()
async def test_random_stalls(dut):
    """Runs with the LNS port refused at random keep every operand, so the bank reuse holds."""
    rng = random.Random(SEED_STALLS)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg, power_busy=False)
    model = LimitModel()
    for epoch in range(8):
        bench.inputs[epoch] = random_inputs(rng)
        bench.inputs[epoch].hot = [rng.randrange(2) for _ in range(CLUSTERS)]
    refused = set()
    for cycle in range(8 * EPOCH):
        if rng.random() < 0.06:
            refused.update(range(cycle, cycle + rng.randrange(1, 12)))
    bench.lns.ready = lambda cycle: cycle not in refused
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 6, label="stalls")
    assert not bench.overrun_cycles
    assert len(bench.target_valid_cycles) == 6


@cocotb.test()
async def test_pool_overdrawn_cluster(dut):
    """Cluster 0 at its minimum draws 15 W against a 5 W share; the pool goes negative."""
    cfg = LimitConfig(
        enable=1,
        limit=[from_float(100.0), from_float(100.0)],
        log_alpha=[from_float(1 / 8), from_float(1 / 32)],
        log_keep=[from_float(7 / 8), from_float(31 / 32)],
        current_max=from_float(1000.0),
        weight=[from_float(0.05)] + [from_float(0.95 / 7)] * 7,
        gain_coef=32,
        gain_shift=6,
        log_f_min=4 * 1024,
        log_f_max=7 * 1024,
        log_f_hot=7 * 1024,
        log_f_ext=7 * 1024,
        log_f_safe=7 * 1024,
    )
    others = (100.0 - 15.0) / 7
    inputs = LimitInputs(
        die_power=from_float(100.0),
        cluster_power=[from_float(15.0)] + [from_float(others)] * 7,
        cluster_log_v=[from_float(1.0)] * CLUSTERS,
    )
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    bench.inputs = {epoch: inputs for epoch in range(3)}
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 1, label="pool")

    # The model matches the case worked in float64, with a few ulp of slack
    trace = model.trace
    assert model.clamped == [1] + [0] * 7
    assert math.isclose(to_float(trace["share"][0]), 5.0, rel_tol=0.01)
    assert math.isclose(to_float(trace["pool"]), -10.0, rel_tol=0.02)
    for c in range(1, CLUSTERS):
        assert math.isclose(to_float(trace["grant"][c]), others, rel_tol=0.02)
    # Cluster 0 overdraws its share, so the others share what remains of the die budget
    total = sum(to_float(value) for value in trace["grant"][1:]) + 15.0
    assert math.isclose(total, 100.0, rel_tol=0.02)
    status = bench.status()
    assert status["log_f"][0] == 4 * 1024, "cluster 0 leaves its minimum"
    assert all(abs(value - 4 * 1024) <= 8 for value in status["log_f"][1:])


@cocotb.test()
async def test_pool_absorbed_at_upper_clamp(dut):
    """Over the limit, clusters at their upper clamp take the negative pool of cluster 0."""
    cfg = LimitConfig(
        enable=1,
        limit=[from_float(105.0), from_float(100.0)],
        log_alpha=[from_float(1 / 2), from_float(1 / 32)],
        log_keep=[from_float(1 / 2), from_float(31 / 32)],
        current_max=from_float(10.0),
        weight=[from_float(0.05)] + [from_float(0.95 / 7)] * 7,
        gain_coef=19,
        gain_shift=7,
        log_f_min=2 * 1024,
        log_f_max=6 * 1024,
        log_f_hot=4 * 1024,
        log_f_ext=6 * 1024,
        log_f_safe=6 * 1024,
    )
    # Cluster 0 is held by its current cap, and clusters 1 to 7 are hot, so the boot state
    # sits at their upper clamp
    inputs = LimitInputs(
        die_power=from_float(15.1 + 7 * 13.3),
        cluster_power=[from_float(15.1)] + [from_float(13.3)] * 7,
        cluster_log_v=[from_float(1.0)] + [from_float(2.0)] * 7,
        hot=[0] + [1] * 7,
    )
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    bench.inputs = {epoch: inputs for epoch in range(3)}
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 1, label="upper")

    trace = model.trace
    assert model.clamped == [1] + [0] * 7
    assert math.isclose(to_float(trace["pool"]), 5.0 - 15.1, rel_tol=0.02)
    total = sum(to_float(value) for value in trace["grant"][1:]) + 15.1
    assert math.isclose(total, 100.0, rel_tol=0.02)
    status = bench.status()
    assert all(value < 4 * 1024 for value in status["log_f"][1:]), "hot clusters do not come down"


def split_config(limit, weight):
    """Fixed-point averages at a constant die power, gain 1/2, minimum at the boot state."""
    return LimitConfig(
        enable=1,
        limit=[from_float(limit), from_float(limit)],
        log_alpha=[from_float(1 / 8), from_float(1 / 32)],
        log_keep=[from_float(7 / 8), from_float(31 / 32)],
        current_max=from_float(1000.0),
        weight=weight,
        gain_coef=32,
        gain_shift=6,
        log_f_min=4 * 1024,
        log_f_max=7 * 1024,
        log_f_hot=7 * 1024,
        log_f_ext=7 * 1024,
        log_f_safe=7 * 1024,
    )


async def lift_then_split(dut, limits, weight, inputs):
    """Runs at the first limit raise the light clusters, and the last limit leaves them short.

    Returns the bench status and the model after the last run.
    """
    bench = LimitBench(dut, split_config(limits[0], weight))
    model = LimitModel()
    bench.inputs = {epoch: inputs for epoch in range(len(limits) + 2)}
    await bench.reset()
    await bench.run(EPOCH)
    for epoch, limit in enumerate(limits, start=1):
        bench.cfg.limit = [from_float(limit), from_float(limit)]
        bench.drive_cfg()
        await run_epochs(bench, model, 1, first_run_epoch=epoch, label=f"limit {limit} W")
    return bench.status(), model


@cocotb.test()
async def test_negative_budget_to_minimum(dut):
    """Six clusters pinned at their minimum over their share leave two light ones a negative budget."""
    heavy, light = 12.0, 2.0
    inputs = LimitInputs(
        die_power=from_float(6 * heavy + 2 * light),
        cluster_power=[from_float(heavy)] * 6 + [from_float(light)] * 2,
        cluster_log_v=[from_float(1.0)] * CLUSTERS,
    )
    status, model = await lift_then_split(dut, [90.0, 90.0, 64.0],
                                          [from_float(1 / CLUSTERS)] * CLUSTERS, inputs)

    # The model shows the review case, a -24 W pool and -4 W for each light cluster
    trace = model.trace
    assert math.isclose(to_float(trace["budget"]), 64.0, rel_tol=0.002)
    assert math.isclose(to_float(trace["pool"]), -24.0, rel_tol=0.02)
    for c in (6, 7):
        assert math.isclose(to_float(trace["grant"][c]), -4.0, rel_tol=0.05)
    assert status["log_f"][:6] == [4 * 1024] * 6
    assert status["log_f"][6:] == [4 * 1024] * 2, "light clusters with a negative budget kept up"


@cocotb.test()
async def test_zero_budget_to_minimum(dut):
    """A split that leaves cluster 7 a budget of exactly zero sends it to its minimum."""
    # Half weights on clusters 0 and 7 and no power elsewhere make the budget of cluster 7
    # exactly B - P_0, and B equals the limit because the average sits at the die power.
    weight = [from_float(0.5)] + [ZERO_WORD] * 6 + [from_float(0.5)]
    inputs = LimitInputs(
        die_power=from_float(20.0),
        cluster_power=[from_float(16.0)] + [ZERO_WORD] * 6 + [from_float(4.0)],
        cluster_log_v=[from_float(1.0)] * CLUSTERS,
    )
    status, model = await lift_then_split(dut, [24.0, 24.0, 16.0], weight, inputs)

    assert model.trace["budget"] == from_float(16.0)
    assert model.trace["grant"][7] == ZERO_WORD, "the split does not leave an exact zero"
    assert status["log_f"][0] == 4 * 1024
    assert status["log_f"][7] == 4 * 1024, "cluster 7 with a zero budget kept up"


# Rail voltage of cluster 3 that makes its cap I_3 = CURRENT_MAX x V_3 zero, negative or tiny
CAP_VOLTAGES = {"zero": ZERO_WORD, "negative": from_float(-16.0), "tiny": from_float(2.0 ** -16)}


@cocotb.test()
@cocotb.parametrize(cap=list(CAP_VOLTAGES))
async def test_cap_to_minimum(dut, cap):
    """A zero, a negative and a tiny positive current cap send the cluster to its minimum.

    The tiny cap leaves a budget below 2^-16 of the cluster power, so its ratio underflows.
    """
    cfg = split_config(100.0, [from_float(1 / CLUSTERS)] * CLUSTERS)
    cfg.current_max = from_float(1.0)
    cfg.log_f_min = 2 * 1024
    inputs = LimitInputs(
        die_power=from_float(40.0),
        cluster_power=[from_float(5.0)] * CLUSTERS,
        cluster_log_v=[from_float(16.0)] * 3 + [CAP_VOLTAGES[cap]] + [from_float(16.0)] * 4,
    )
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    bench.inputs = {epoch: inputs for epoch in range(3)}
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 1, label=f"{cap} cap")

    # The budget of cluster 3 is its cap, as the design hands it to the ratio item
    ratio = [request for request in bench.lns.accepted
             if EPOCH <= request["cycle"] < 2 * EPOCH][RATIO_ITEM - 1 + 3]
    zero, sign, log = split(ratio["a"])
    if cap == "zero":
        assert zero, f"budget {ratio['a']:#x}"
    elif cap == "negative":
        assert sign and not zero and log == 4 * 1024, f"budget {ratio['a']:#x}"
    else:
        assert not zero and not sign and log == -(1 << 14), f"budget {ratio['a']:#x}"
        assert ratio["flags"] == (0, 1), f"ratio flags {ratio['flags']}"
    assert model.current_limited == [0] * 3 + [1] + [0] * 4
    log_f = bench.status()["log_f"]
    assert log_f[3] == cfg.log_f_min, f"{cap} cap: cluster 3 at {log_f[3]}"
    assert all(value > 4 * 1024 for c, value in enumerate(log_f) if c != 3), log_f


@cocotb.test()
async def test_caps_zero_power_and_manual(dut):
    """Hot, external and safe caps, a zero cluster power, a zero budget and manual mode."""
    rng = random.Random(SEED_CAPS)
    cfg = base_config(rng)
    cfg.gain_coef = 64
    cfg.gain_shift = 4
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    for epoch in range(8):
        inputs = random_inputs(rng)
        inputs.cluster_power[3] = ZERO_WORD
        inputs.hot = [1, 0, 0, 0, 0, 0, 0, 0]
        inputs.critical = [0, 1, 0, 0, 0, 0, 0, 0]
        inputs.fault = [0, 0, 1, 0, 0, 0, 0, 0]
        inputs.ext_active = int(epoch >= 3)
        inputs.manual = int(epoch == 5)
        bench.inputs[epoch] = inputs
    cfg.weight[4] = ZERO_WORD
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 6, label="caps")
    status = bench.status()
    assert status["log_f"][0] <= cfg.log_f_hot
    assert status["log_f"][1] <= cfg.log_f_safe
    assert status["log_f"][2] <= cfg.log_f_safe
    assert all(value <= cfg.log_f_ext for value in status["log_f"])
    assert status["log_f"][4] == cfg.log_f_min, "zero weight drops to the minimum"


@cocotb.test()
async def test_every_cluster_clamped(dut):
    """Light load at LOG_F_MAX and then manual mode clamp every cluster. Item 50 divides the
    zero word by the empty unclamped weight, so r is zero and B' equals B."""
    cfg = split_config(100.0, [from_float(1 / CLUSTERS)] * CLUSTERS)
    cfg.log_f_max = 6 * 1024
    inputs = LimitInputs(
        die_power=from_float(40.0),
        cluster_power=[from_float(5.0)] * CLUSTERS,
        cluster_log_v=[from_float(1.0)] * CLUSTERS,
    )
    manual = LimitInputs(inputs.die_power, inputs.cluster_power, inputs.cluster_log_v, manual=1)
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    bench.inputs = {epoch: inputs for epoch in range(11)}
    bench.inputs[8] = bench.inputs[9] = manual
    await bench.reset()
    await bench.run(EPOCH)

    # A 100 W limit over a 40 W load raises every log_f_c to LOG_F_MAX within five runs, and
    # CURRENT_MAX of 1,000 A limits no cluster
    await run_epochs(bench, model, 5, label="light load")
    assert bench.status()["log_f"] == [cfg.log_f_max] * CLUSTERS
    assert bench.status()["current_limited"] == 0

    for epoch in range(6, 10):
        label = "manual" if bench.inputs[epoch].manual else "light load"
        await run_epochs(bench, model, 1, first_run_epoch=epoch, label=label)
        trace = model.trace
        assert model.clamped == [1] * CLUSTERS, f"{label} epoch {epoch}"
        assert trace["unclamped_weight"] == ZERO_WORD
        assert trace["pool_per_weight"] == ZERO_WORD
        assert trace["shifted_budget"] == trace["budget"]
        pool = bench.accepted_in(epoch)[POOL_ITEM - 1]
        assert (pool["op"], pool["a"], pool["b"]) == (OP_DIV, ZERO_WORD, ZERO_WORD), \
            f"{label} epoch {epoch}: item 50 {pool}"
        assert bench.status()["clamped"] == 0xFF

    for epoch in range(1, 10):
        items = divisions_by_zero(bench, epoch)
        assert not items, f"epoch {epoch}: items {items} divide by zero"
    assert bench.status()["log_f"] == [cfg.log_f_max] * CLUSTERS


@cocotb.test()
async def test_zero_cluster_power(dut):
    """Idle clusters with LEAK_A zero publish the zero word. Their ratio items divide the zero
    word, and the law holds log_f_c without a step, in automatic and in manual mode."""
    rng = random.Random(SEED_IDLE)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    idle = (2, 5)
    for epoch in range(9):
        inputs = random_inputs(rng)
        for c in idle:
            inputs.cluster_power[c] = ZERO_WORD
        inputs.die_power = from_float(sum(to_float(value) for value in inputs.cluster_power))
        inputs.manual = int(epoch >= 6)
        bench.inputs[epoch] = inputs
    await bench.reset()
    await bench.run(EPOCH)

    for epoch in range(1, 8):
        await run_epochs(bench, model, 1, first_run_epoch=epoch, label="idle")
        requests = bench.accepted_in(epoch)
        for c in idle:
            # The grant is not zero, so dividing it would overflow
            assert not split(model.trace["grant"][c])[0], f"epoch {epoch}: cluster {c} grant"
            ratio = requests[RATIO_ITEM - 1 + c]
            assert (ratio["op"], ratio["a"], ratio["b"]) == (OP_DIV, ZERO_WORD, ZERO_WORD), \
                f"epoch {epoch}: item {RATIO_ITEM + c} {ratio}"
            assert model.trace["ratio"][c] == ZERO_WORD
        items = divisions_by_zero(bench, epoch)
        assert not items, f"epoch {epoch}: items {items} divide by zero"
        log_f = bench.status()["log_f"]
        assert [log_f[c] for c in idle] == [4 * 1024] * len(idle), f"epoch {epoch}: {log_f}"
    assert model.clamped == [1] * CLUSTERS
    assert any(value != 4 * 1024 for value in bench.status()["log_f"])


# Cluster powers around a 10 W share, from 10% over to 16% under, summing to the 80 W limit
GAIN_POWERS = [11.0, 9.0, 10.1, 9.9, 12.0, 8.4, 10.0, 9.6]

# (GAIN_COEF, GAIN_SHIFT) at both ends of the range and a few small gains
GAINS = [(127, 0), (127, 15), (-128, 0), (-128, 15), (1, 0), (-1, 0), (1, 15), (3, 7), (-5, 9)]


def expected_step(log_f, error, coef, shift, lower, upper):
    """New log_f and the (overflow, underflow) flags of a step, in plain integer arithmetic."""
    product = coef * error
    if shift:
        product = (product + (1 << (shift - 1))) // (1 << shift)
    if product < -(1 << 14):
        return min(lower, upper), (0, 1)
    if product > (1 << 14) - 1:
        return upper, (1, 0)
    return min(max(log_f + product, lower), upper), (0, 0)


@cocotb.test()
async def test_gain_extremes(dut):
    """Steps at the largest, smallest and small gains move log_f as plain arithmetic gives,
    an underflowed downward step to LOG_F_MIN and an overflowed upward one to LOG_F_MAX."""
    cfg = split_config(80.0, [from_float(1 / CLUSTERS)] * CLUSTERS)
    cfg.log_f_min = 2 * 1024
    cfg.log_f_max = 7 * 1024
    inputs = LimitInputs(
        die_power=from_float(sum(GAIN_POWERS)),
        cluster_power=[from_float(value) for value in GAIN_POWERS],
        cluster_log_v=[from_float(1.0)] * CLUSTERS,
    )
    bench = LimitBench(dut, cfg)
    bench.inputs = {epoch: inputs for epoch in range(3)}
    await bench.reset()
    outcomes = set()
    for coef, shift in GAINS:
        label = f"gain {coef} / 2^{shift}"
        cfg.gain_coef, cfg.gain_shift = coef, shift
        bench.drive_cfg()
        await bench.restart()
        model = LimitModel()
        await bench.run(EPOCH)
        await run_epochs(bench, model, 1, label=label)

        # Every cluster starts at the boot state, unclamped, so each one takes its own step
        assert model.clamped == [0] * CLUSTERS, label
        grants = bench.accepted_in(1)[RATIO_ITEM - 1:RATIO_ITEM - 1 + CLUSTERS]
        steps = [request for request in bench.lns.accepted
                 if EPOCH <= request["cycle"] < 2 * EPOCH][STEP_ITEM - 1:]
        log_f = bench.status()["log_f"]
        for c in range(CLUSTERS):
            _, _, grant_log = split(grants[c]["a"])
            _, _, power_log = split(grants[c]["b"])
            error = grant_log - power_log
            expected, flags = expected_step(4 * 1024, error, coef, shift, cfg.log_f_min,
                                            cfg.log_f_max)
            assert steps[c]["flags"] == flags, f"{label} cluster {c}: error {error}"
            assert log_f[c] == expected, (
                f"{label} cluster {c}: error {error}, log_f {log_f[c]} != {expected}")
            outcomes.add((coef > 0, error > 0, flags))

    # Both flags were reached from both signs of the gain and the error
    for flags in ((0, 1), (1, 0)):
        for positive in (True, False):
            assert any(outcome[0] == positive and outcome[2] == flags for outcome in outcomes), (
                f"flags {flags} never reached with a {'positive' if positive else 'negative'} gain")
    assert (True, False, (0, 1)) in outcomes and (True, True, (1, 0)) in outcomes


# Weight and power of the cluster whose ratio leaves the log range, and of its neighbour whose
# ratio lies just inside, against a die budget of 1 W
RANGE_CASES = {
    "underflow": {1: (2.0 ** -16, 16.0), 3: (2.0 ** -16, 0.5)},
    "overflow": {2: (4.0, 2.0 ** -16), 4: (1.0, 2.0 ** -15)},
}

# (GAIN_COEF, GAIN_SHIFT) of the range tests. At the minimum gain the step of an overflowed
# ratio underflows as well, and the ratio rule comes first.
RANGE_GAINS = {"positive": (3, 7), "negative": (-3, 7), "zero": (0, 0), "minimum": (-128, 0)}


@cocotb.test()
@cocotb.parametrize(direction=list(RANGE_CASES), gain=list(RANGE_GAINS))
async def test_ratio_beyond_range(dut, direction, gain):
    """A ratio below 2^-16 takes the cluster to its minimum and one of 2^16 or more to its
    maximum, at any gain, while a ratio just inside the range takes its step."""
    coef, shift = RANGE_GAINS[gain]
    cfg = split_config(1.0, [from_float(1 / CLUSTERS)] * CLUSTERS)
    cfg.log_f_min = 2 * 1024
    cfg.gain_coef, cfg.gain_shift = coef, shift
    power = [8.0] * CLUSTERS
    for c, (weight, value) in RANGE_CASES[direction].items():
        cfg.weight[c] = from_float(weight)
        power[c] = value
    inputs = LimitInputs(
        die_power=from_float(sum(power)),
        cluster_power=[from_float(value) for value in power],
        cluster_log_v=[from_float(1.0)] * CLUSTERS,
    )
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    bench.inputs = {epoch: inputs for epoch in range(3)}
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 1, label=f"ratio {direction}, gain {coef} / 2^{shift}")

    # No cluster is clamped, so the pool is empty and every budget is WEIGHT[c] x 1 W
    assert model.clamped == [0] * CLUSTERS
    assert model.trace["budget"] == from_float(1.0)
    requests = [request for request in bench.lns.accepted
                if EPOCH <= request["cycle"] < 2 * EPOCH]
    log_f = bench.status()["log_f"]
    beyond, inside = RANGE_CASES[direction]
    flags = (0, 1) if direction == "underflow" else (1, 0)
    clamp = cfg.log_f_min if direction == "underflow" else cfg.log_f_max
    assert requests[RATIO_ITEM - 1 + beyond]["flags"] == flags
    assert log_f[beyond] == clamp, f"cluster {beyond} at {log_f[beyond]}, not {clamp}"

    ratio = requests[RATIO_ITEM - 1 + inside]
    assert ratio["flags"] == (0, 0)
    error = split(ratio["a"])[2] - split(ratio["b"])[2]
    expected, flags = expected_step(4 * 1024, error, coef, shift, cfg.log_f_min,
                                    cfg.log_f_max)
    assert requests[STEP_ITEM - 1 + inside]["flags"] == flags
    assert log_f[inside] == expected, f"cluster {inside} at {log_f[inside]}, not {expected}"

    # At the minimum gain the neighbour's step leaves the range the other way
    if gain == "minimum":
        assert expected != clamp
        if direction == "overflow":
            assert requests[STEP_ITEM - 1 + beyond]["flags"] == (0, 1)
    else:
        assert cfg.log_f_min < expected < cfg.log_f_max


@cocotb.test()
async def test_response_noise(dut):
    """Junk on the response bus while valid is low and power-stage responses with random tags
    and flags change nothing, also between the ratio and the step of a cluster."""
    bench, model = await random_bench(dut, SEED_NOISE, 10, noise=random.Random(SEED_RSP_JUNK))
    await run_epochs(bench, model, 8, label="noise")

    # Every run met power-stage responses, and flagged junk between its ratios and steps
    accepted, last_alog = item_cycles(bench.ready, 0)
    window = range(accepted[RATIO_ITEM - 1] + bench.lns.latency,
                   accepted[-1] + bench.lns.latency)
    flagged = []
    for epoch in range(1, 9):
        filler = [(cycle - epoch * EPOCH, valid, response)
                  for cycle, valid, response in bench.lns.junk
                  if epoch * EPOCH <= cycle < (epoch + 1) * EPOCH]
        assert sum(valid for _, valid, _ in filler) > 100, f"epoch {epoch}: power responses"
        flagged += [(epoch, offset) for offset, valid, response in filler
                    if not valid and offset in window
                    and (response["overflow"] or response["underflow"])]
    dut._log.info("flagged junk between ratios and steps: %s", flagged)
    assert len(flagged) >= 8, f"flagged junk in {flagged}"
    assert bench.target_valid_cycles == [epoch * EPOCH + last_alog + 1 for epoch in range(1, 9)]


@cocotb.test()
async def test_flags_after_abort(dut):
    """An aborted run that changes the working flags leaves firmware the flags of the run
    before it, and the next completed run changes them all in its posting cycle."""
    rng = random.Random(SEED_FLAGS)
    cfg = base_config(rng)
    cfg.current_max = from_float(20.0)
    bench = LimitBench(dut, cfg)
    model = LimitModel()

    # A low voltage puts a cluster over its current cap, clusters 0 and 1 in run 1 and the even
    # clusters from run 2
    first = random_inputs(rng)
    first.cluster_log_v = [from_float(0.1)] * 2 + [from_float(1.0)] * (CLUSTERS - 2)
    limited = LimitInputs(first.die_power, first.cluster_power,
                          [from_float(0.1), from_float(1.0)] * (CLUSTERS // 2))
    bench.inputs = {0: first, 1: first, 2: limited, 3: limited, 4: limited, 5: limited}

    # Run 2 loses every step result, and so every antilog, to a port refused from its first step
    accepted, last_alog = item_cycles(bench.ready, 0)
    starve = set(range(2 * EPOCH + accepted[STEP_ITEM - 1], 3 * EPOCH))
    bench.lns.ready = lambda cycle: cycle not in starve and bench.ready(cycle)
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 1, label="first")
    published = (bits(model.clamped), bits(model.current_limited))
    assert published[1] == 0x03 and bench.flags == published

    # The aborted run takes its cap and share results, so its working flags differ
    await run_aborted(bench, model, 2, label="aborted")
    working = (bits(model.clamped), bits(model.current_limited))
    assert working[1] == 0x55 and working[0] & 0x55 == 0x55, f"working flags {working}"
    assert bench.flags == published

    await run_epochs(bench, model, 1, first_run_epoch=4, label="after the abort")
    final = (bits(model.clamped), bits(model.current_limited))
    assert final[1] == 0x55 and bench.flags == final
    posts = [epoch * EPOCH + last_alog + 1 for epoch in (1, 4)]
    assert bench.target_valid_cycles == posts
    assert bench.overrun_cycles == [3 * EPOCH]
    assert bench.flag_changes == [(posts[0], published), (posts[1], final)], bench.flag_changes


@cocotb.test()
async def test_overrun(dut):
    """A run starved of the LNS unit is aborted at the boundary, and the next start is skipped."""
    rng = random.Random(SEED_RANDOM_RUNS + 1)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    for epoch in range(6):
        bench.inputs[epoch] = random_inputs(rng)
    # Item 20 returns in cycle 319 and counts, items 21 to 26 return after the boundary, and
    # item 27, presented in cycle 318, is still waiting at the boundary and is withdrawn
    starve = set(range(EPOCH + 170, EPOCH + 311)) | {2 * EPOCH - 2, 2 * EPOCH - 1}
    bench.lns.ready = lambda cycle: cycle not in starve and bench.ready(cycle)
    await bench.reset()
    await bench.run(EPOCH)
    await run_aborted(bench, model, 1, label="starved")
    await run_epochs(bench, model, 1, first_run_epoch=3, label="after the overrun")

    assert 2 * EPOCH - 1 in bench.lns.refused
    assert len(bench.accepted_in(1)) == 26
    assert bench.arrived(1) == set(range(1, 21))
    assert bench.overrun_cycles == [2 * EPOCH]
    _, last_alog = item_cycles(bench.ready, 0)
    assert bench.target_valid_cycles == [3 * EPOCH + last_alog + 1]


@cocotb.test()
async def test_lost_responses(dut):
    """A lost step or antilog response ends its run at the boundary instead of for good."""
    rng = random.Random(SEED_LOST)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    for epoch in range(9):
        bench.inputs[epoch] = random_inputs(rng)
    bench.lns.late[(2, STEP_ITEM + 3)] = None
    bench.alog.lost.add((5, 5))
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 1, label="lost")

    # Cluster 3 never gets its step and keeps its state and ratio
    log_f, ratios = bench.status()["log_f"], bench.ratios()
    await run_aborted(bench, model, 2, label="lost step")
    assert bench.status()["log_f"][3] == log_f[3]
    assert bench.ratios()[3] == ratios[3]
    assert bench.status()["log_f"] != log_f

    await run_epochs(bench, model, 1, first_run_epoch=4, label="lost")
    ratios = bench.ratios()
    await run_aborted(bench, model, 5, label="lost antilog")
    assert bench.ratios()[5] == ratios[5]

    await run_epochs(bench, model, 1, first_run_epoch=7, label="lost")
    assert bench.overrun_cycles == [3 * EPOCH, 6 * EPOCH]
    _, last_alog = item_cycles(bench.ready, 0)
    assert bench.target_valid_cycles == [epoch * EPOCH + last_alog + 1 for epoch in (1, 4, 7)]


@cocotb.test()
async def test_late_responses(dut):
    """Step results held to the last cycle of the epoch count, and those past it are dropped."""
    rng = random.Random(SEED_LATE)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    for epoch in range(11):
        bench.inputs[epoch] = random_inputs(rng)

    # Run 2 takes the step of cluster 6 in cycle 319 and loses that of cluster 7 to the boundary
    bench.lns.late[(2, STEP_ITEM + 6)] = 3 * EPOCH - 1
    bench.lns.late[(2, STEP_ITEM + 7)] = 3 * EPOCH + 3

    # Run 5 takes its last antilog result in cycle 319, one cycle short of posting, and run 8
    # takes it in cycle 318 and posts in cycle 319
    latency = bench.alog.latency
    bench.lns.late[(5, STEP_ITEM + 7)] = 6 * EPOCH - 2 - latency
    bench.lns.late[(8, STEP_ITEM + 7)] = 9 * EPOCH - 3 - latency
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 1, label="late")

    log_f, ratios = bench.status()["log_f"], bench.ratios()
    await run_aborted(bench, model, 2, label="late step")
    assert bench.status()["log_f"][7] == log_f[7]
    assert bench.ratios()[6:] == ratios[6:]
    assert STEP_ITEM + 6 in bench.arrived(2)

    await run_epochs(bench, model, 1, first_run_epoch=4, label="late")
    await run_aborted(bench, model, 5, label="late antilog")
    _, last_alog = item_cycles(bench.ready, 0)
    assert bench.posted(5) == set(range(CLUSTERS))
    assert bench.status()["finish_cycle"] == last_alog

    await run_epochs(bench, model, 2, first_run_epoch=7, label="late")
    assert bench.status()["finish_cycle"] == EPOCH - 2
    await run_epochs(bench, model, 1, first_run_epoch=9, label="late")

    posts = [epoch * EPOCH + last_alog + 1 for epoch in (1, 4, 7)]
    posts += [9 * EPOCH - 1, 9 * EPOCH + last_alog + 1]
    assert bench.target_valid_cycles == posts
    assert bench.overrun_cycles == [3 * EPOCH, 6 * EPOCH]


@cocotb.test()
async def test_manual_clamped_by_new_maximum(dut):
    """Manual mode clamps log_f to a maximum lowered meanwhile, and the law resumes from there."""
    cfg = split_config(100.0, [from_float(1 / CLUSTERS)] * CLUSTERS)
    cfg.log_f_min = 2 * 1024
    inputs = LimitInputs(
        die_power=from_float(40.0),
        cluster_power=[from_float(5.0)] * CLUSTERS,
        cluster_log_v=[from_float(1.0)] * CLUSTERS,
    )
    manual = LimitInputs(inputs.die_power, inputs.cluster_power, inputs.cluster_log_v, manual=1)
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    bench.inputs = {epoch: inputs for epoch in range(8)}
    bench.inputs[4] = bench.inputs[5] = manual
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 3, label="raise")
    assert all(value > 5 * 1024 + 512 for value in bench.status()["log_f"])

    # A lower maximum takes effect with manual mode
    cfg.log_f_max = 5 * 1024
    bench.drive_cfg()
    await run_epochs(bench, model, 2, first_run_epoch=4, label="manual")
    assert bench.status()["log_f"] == [5 * 1024] * CLUSTERS
    assert bench.ratios_at_post[-2:] == [[32] * CLUSTERS] * 2
    assert bench.status()["clamped"] == 0xFF

    # Back in automatic mode the law steps up from the clamp
    cfg.log_f_max = 7 * 1024
    bench.drive_cfg()
    await run_epochs(bench, model, 1, first_run_epoch=6, label="automatic")
    assert all(5 * 1024 < value < 5 * 1024 + 1024 for value in bench.status()["log_f"])
    assert len(bench.target_valid_cycles) == 6


@cocotb.test()
async def test_average_converges(dut):
    """Constant die power at alpha 1/32: the long average settles within 0.3 percent."""
    rng = random.Random(SEED_AVERAGE)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg, power_busy=False)
    power = 37.3
    inputs = random_inputs(rng)
    inputs.die_power = from_float(power)
    epochs = 200
    bench.inputs = {epoch: inputs for epoch in range(epochs + 2)}
    await bench.reset()

    # Start from a far value so the update, not the load, reaches the target
    bench.inputs[1] = LimitInputs(from_float(power * 1.2), inputs.cluster_power,
                                  inputs.cluster_log_v)
    await bench.run((epochs + 1) * EPOCH)
    value, ext = divmod(bench.status()["average"][1], 64)
    zero, sign, log = split(value)
    assert not zero and not sign
    average = 2.0 ** ((log * 64 + ext) / 65536)
    error = abs(average / power - 1)
    dut._log.info("long average %.4f W against %.4f W, error %.3f percent", average, power,
                  100 * error)
    assert error < 0.003


@cocotb.test()
async def test_reset_in_mid_run(dut):
    """A reset during a run restores the boot state, and the next runs reload the averages."""
    rng = random.Random(SEED_RANDOM_RUNS + 2)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    for epoch in range(5):
        bench.inputs[epoch] = random_inputs(rng)
    await bench.reset()
    await bench.run(2 * EPOCH + 150)
    await bench.restart()
    status = bench.status()
    assert status["log_f"] == [4 * 1024] * CLUSTERS
    assert status["average"] == [ZERO_WORD << 6] * 2
    assert status["clamped"] == 0 and status["current_limited"] == 0
    assert unpack_array(int(dut.target_ratio_o.value), CLUSTERS, 8) == [16] * CLUSTERS
    assert not int(dut.lns_req_valid_o.value) and not int(dut.alog_req_valid_o.value)

    model = LimitModel()
    await bench.run(EPOCH)
    await run_epochs(bench, model, 3, label="after reset")
    assert len(bench.target_valid_cycles) == 3


def run_settings_reads(bench, epoch):
    """Settings words read by the run in epoch, with the epoch cycle of each read."""
    return [(cycle - epoch * EPOCH, address) for cycle, address in bench.settings.reads
            if epoch * EPOCH <= cycle < (epoch + 1) * EPOCH]


@cocotb.test()
async def test_first_run_after_reset(dut):
    """The first run after power-up, and the first one after a reset that cut a run short,
    read only words written in the same run and every settings word inside its own epoch."""
    rng = random.Random(SEED_RANDOM_RUNS + 3)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    for epoch in range(4):
        bench.inputs[epoch] = random_inputs(rng)
    await bench.reset()
    await bench.run(EPOCH)
    await run_epochs(bench, LimitModel(), 1, label="after power-up")

    reads = run_settings_reads(bench, 1)
    _, last_alog = item_cycles(bench.ready, 0)
    assert {address for _, address in reads} == set(range(16)), "a setting is never read"
    assert all(0 <= cycle <= last_alog for cycle, _ in reads), "a read outside the run"

    # Reset in the budget items, with the bank full of the words of the cut run
    await bench.run(200)
    await bench.restart()
    bench.settings.reads.clear()
    bench.inputs = {epoch: random_inputs(rng) for epoch in range(3)}
    await bench.run(EPOCH)
    await run_epochs(bench, LimitModel(), 1, label="after a reset in mid-run")
    assert run_settings_reads(bench, 0) == [], "a read before the first run"
    assert bench.target_valid_cycles == [EPOCH + last_alog + 1]


@cocotb.test()
async def test_back_to_back_runs(dut):
    """Runs in consecutive epochs whose clamps, caps and pool change every time, so a word left
    by the run before would show in the request stream."""
    rng = random.Random(SEED_RANDOM_RUNS + 4)
    cfg = base_config(rng)
    cfg.weight = [from_float(rng.uniform(0.05, 0.25)) for _ in range(CLUSTERS)]
    bench = LimitBench(dut, cfg)
    for epoch in range(9):
        inputs = random_inputs(rng)
        inputs.hot = [rng.randrange(2) for _ in range(CLUSTERS)]
        inputs.manual = int(epoch % 4 == 3)
        if epoch % 2:
            inputs.cluster_log_v = [from_float(rng.uniform(0.1, 0.3)) for _ in range(CLUSTERS)]
        bench.inputs[epoch] = inputs
    await bench.reset()
    await bench.run(EPOCH)
    model = LimitModel()
    flags = []
    for epoch in range(1, 8):
        await run_epochs(bench, model, 1, first_run_epoch=epoch, label="back to back")
        flags.append((tuple(model.clamped), tuple(model.current_limited)))
    assert len(set(flags)) >= 4, f"the runs do not vary: {flags}"
    _, last_alog = item_cycles(bench.ready, 0)
    assert bench.target_valid_cycles == [epoch * EPOCH + last_alog + 1 for epoch in range(1, 8)]


@cocotb.test()
async def test_settings_commit_between_runs(dut):
    """Settings committed while a run is in progress take effect with the next run, and every
    read of a run returns the settings active in its epoch."""
    rng = random.Random(SEED_SETTINGS)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    for epoch in range(6):
        bench.inputs[epoch] = random_inputs(rng)
    await bench.reset()
    await bench.run(EPOCH)
    model = LimitModel()
    await run_epochs(bench, model, 1, label="old settings")

    # A new group is committed in cycle 120 of epoch 2 and becomes active at its end
    new = base_config(rng)
    new.weight = [from_float(rng.uniform(0.05, 0.25)) for _ in range(CLUSTERS)]
    new.gain_coef = -new.gain_coef
    new.gain_shift = 5
    new.log_keep = [from_float(3 / 4), from_float(15 / 16)]
    new.log_alpha = [from_float(1 - to_float(value)) for value in new.log_keep]
    for name in ("log_f_min", "log_f_max", "log_f_hot", "log_f_ext", "log_f_safe"):
        setattr(new, name, getattr(cfg, name))
    assert all(old != fresh for old, fresh in zip(SettingsFile.slots(cfg), SettingsFile.slots(new)))
    await bench.run(120)
    bench.settings.commit(new)
    await bench.run(EPOCH - 120)
    requests = model.run(cfg, bench.inputs[2])
    assert bench.accepted_in(2) == requests, "the run in progress saw the new settings"
    check_state(bench, model, "run during the commit")

    bench.cfg = new
    await run_epochs(bench, model, 2, first_run_epoch=3, label="new settings")
    for epoch in (2, 3, 4):
        assert len({address for _, address in run_settings_reads(bench, epoch)}) == 16


@cocotb.test()
async def test_overrun_in_budget_items(dut):
    """A run starved of the LNS unit from its budget items on is aborted with the caps half
    read and the bank half rewritten, and the run after the skipped epoch starts clean."""
    rng = random.Random(SEED_RANDOM_RUNS + 5)
    cfg = base_config(rng)
    bench = LimitBench(dut, cfg)
    model = LimitModel()
    for epoch in range(6):
        bench.inputs[epoch] = random_inputs(rng)
    accepted, _ = item_cycles(bench.ready, 0)
    budget_item = 52
    hold = accepted[budget_item + 2]
    starve = set(range(EPOCH + hold, 2 * EPOCH))
    bench.lns.ready = lambda cycle: cycle not in starve and bench.ready(cycle)
    await bench.reset()
    await bench.run(EPOCH)
    await run_aborted(bench, model, 1, label="starved budgets")
    assert len(bench.accepted_in(1)) == budget_item + 2
    assert bench.overrun_cycles == [2 * EPOCH]
    await run_epochs(bench, model, 2, first_run_epoch=3, label="after the overrun")
    _, last_alog = item_cycles(bench.ready, 0)
    assert bench.target_valid_cycles == [epoch * EPOCH + last_alog + 1 for epoch in (3, 4)]
