# ============================================================================
# test_power_seq.py : power sequencer unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from unit.power.lns_float import (LOG_MAX, LOG_REQ_FIELDS, OP_DIV, OP_MUL, OP_SCALE,
                                  LOG_RSP_FIELDS, ZERO_WORD, ConverterResponder, LnsResponder,
                                  from_float, log_convert, pack, pack_array, signed, split,
                                  unpack, unpack_array, word)
from unit.power.power_reference import (CLUSTERS, CORE_READ, CORES, DIE_REQUEST, LANES,
                                        RAIL_READ, REQUESTS, ROUNDS, RUN_FIRST, SET_LEAK_A,
                                        SET_LOG_C, SET_SLOT_W, SPEC_CYCLES, SUM_FIRST, TAG_VOLT,
                                        TEMPERATURE_READ, activity_requests, highest_core,
                                        model_run, settings_reads, spec_cycles_match,
                                        volt_requests)

EPOCH           = 320
LNS_LATENCY_MAX = 8
FINISH          = DIE_REQUEST + LNS_LATENCY_MAX

# Epoch cycles of a run epoch through which the voltage logs still hold the previous run, and
# from which they hold the new one. The queue shifts in between.
VOLT_OLD_LAST  = SPEC_CYCLES["P"][0] - 1
VOLT_NEW_FIRST = SPEC_CYCLES["P"][-1]

SEED_RANDOM_RUNS = 0x5EED_0701
SEED_OVERRUN     = 0x5EED_0702
SEED_ZERO        = 0x5EED_0703
SEED_LATENCY     = 0x5EED_0704
SEED_EXPONENT    = 0x5EED_0705
SEED_SETTINGS    = 0x5EED_0706
SEED_BACK_TO_BACK = 0x5EED_0707
SEED_SATURATED   = 0x5EED_0708
SEED_FIRST_RUN   = 0x5EED_0709
SEED_FILLER      = 0x5EED_070A
SEED_BELOW_RAIL  = 0x5EED_070B
SEED_CODE_LIMIT  = 0x5EED_070C
SEED_HIGHEST     = 0x5EED_070D
SEED_CODE_NOISE  = 0x5EED_070E
SEED_UNPOWERED   = 0x5EED_070F

# Fetch cycles (two before the request) in which a store may be read: those of the requests
# whose operand in that position is a result of the run. Operand A of the Source and Factor
# rounds and of the odd core currents comes from a code, a setting or the activity store, and
# operand B of the SCALEs is the zero word or comes from a setting or the activity store.
def fetch_offsets(names, lanes=None):
    cycles = set()
    for name in names:
        for index, cycle in enumerate(SPEC_CYCLES[name]):
            if lanes is None or index % LANES in lanes:
                cycles.add(cycle - 2)
    return cycles


STORE_A_READS = (fetch_offsets("uGxyhzIPde") | fetch_offsets(["die"])
                 | fetch_offsets(["i"], lanes=(0, 2)))
STORE_B_READS = (fetch_offsets("GxyzIPde") | fetch_offsets(["die"])
                 | fetch_offsets(["i"], lanes=(1, 3)))

ACTIVITY_MAX = (1 << 24) - 1
SETTING_WORDS = {SET_LOG_C: "log_c", SET_LEAK_A: "leak_a"}

# Cluster whose cores all sit at code 0
UNPOWERED = 5

POWER_CFG_FIELDS = [("act_exponent", 6), ("volt_offset", 8), ("volt_exponent", 6),
                    ("leak_b_coef", 8), ("leak_b_shift", 4), ("leak_c_coef", 8),
                    ("leak_c_shift", 4)]
STATUS_FIELDS = [("cluster_power", 136), ("die_power", 17), ("finish_cycle", 9), ("overrun", 1)]


# ============================================================================
# Bench
# ============================================================================
class PowerBench:

    def __init__(self, dut, rng, latency=LNS_LATENCY_MAX, log_latency=3):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.sums = {}
        self.vcodes = {}
        self.core_codes = {}
        self.temperatures = {}
        # Other codes and temperatures on the ports in every cycle but their read cycles
        self.code_noise = None
        self.cfg = self.random_cfg()
        self.commits = {}
        self.lns = LnsResponder(dut, src=0, latency=latency)
        self.log = ConverterResponder(dut.log_req_valid_o, dut.log_req_o, dut.log_rsp_valid_i,
                                      dut.log_rsp_i, self.log_function, latency=log_latency)
        self.result_valid_cycles = []
        self.overrun_cycles = []
        self.published = {}
        self.log_requests = []
        # Settings file model: a read in cycle t is answered in cycle t + 1 only, and every
        # other cycle carries filler, so data taken in the wrong cycle shows
        self.filler = random.Random(SEED_FILLER)
        self.set_reply = None
        self.set_reads = []
        self.stray_reads = []

    def random_cfg(self):
        rng = self.rng
        return {
            "act_exponent": -20,
            "volt_offset": rng.randrange(0, 16),
            "volt_exponent": -7,
            "log_c": from_float(rng.uniform(1.0, 6.0)),
            "leak_a": from_float(rng.uniform(0.1, 1.0)),
            "leak_b_coef": rng.randrange(1, 100),
            "leak_b_shift": rng.randrange(2, 7),
            "leak_c_coef": rng.randrange(1, 100),
            "leak_c_shift": rng.randrange(2, 7),
        }

    def commit(self, epoch, **settings):
        """Settings committed on the boundary that starts the given epoch."""
        self.commits.setdefault(epoch, {}).update(settings)

    def cfg_at(self, epoch):
        """Settings active during the given epoch."""
        cfg = dict(self.cfg)
        for first in sorted(self.commits):
            if first <= epoch:
                cfg.update(self.commits[first])
        return cfg

    def drive_cfg(self, epoch=0):
        cfg = self.cfg_at(epoch)
        cfg["act_exponent"] &= 0x3F
        cfg["volt_exponent"] &= 0x3F
        cfg["leak_b_coef"] &= 0xFF
        cfg["leak_c_coef"] &= 0xFF
        # The sequencer takes LOG_C and LEAK_A from the settings file only
        cfg["log_c"] ^= 0x1FFFF
        cfg["leak_a"] ^= 0x1FFFF
        self.dut.cfg_i.value = pack(POWER_CFG_FIELDS, cfg)

    @staticmethod
    def log_function(value):
        request = unpack(LOG_REQ_FIELDS, value)
        result = log_convert(request["value"], signed(request["exponent"], 6))
        return pack(LOG_RSP_FIELDS, {"tag": request["tag"], "res": result})

    def window(self, epoch, sums):
        self.sums[epoch] = sums

    def codes(self, window, vcodes, temperatures, core_codes):
        """Codes and temperatures read by the run of the given window. They are on the ports
        in the run epoch, window + 1."""
        self.vcodes[window] = vcodes
        self.temperatures[window] = temperatures
        self.core_codes[window] = core_codes

    def code_inputs(self, epoch, offset):
        """Rail codes, core codes and temperatures on the ports in the given cycle."""
        window = epoch - 1
        vcodes = list(self.vcodes.get(window, [0] * CLUSTERS))
        core_codes = list(self.core_codes.get(window, [0] * CORES))
        temperatures = list(self.temperatures.get(window, [0] * CLUSTERS))
        if self.code_noise is None:
            return vcodes, core_codes, temperatures
        noise = self.code_noise
        for c in range(CLUSTERS):
            if offset != RAIL_READ + c:
                vcodes[c] = noise.randrange(0, 256)
            if offset != TEMPERATURE_READ + c:
                temperatures[c] = noise.randrange(0, 1024)
        for k in range(CORES):
            if offset != CORE_READ + k:
                core_codes[k] = noise.randrange(0, 256)
        return vcodes, core_codes, temperatures

    async def reset(self):
        dut = self.dut
        Clock(dut.clk, 4, unit="ns").start(start_high=False)
        dut.rst_n.value = 0
        self.drive_cfg()
        dut.epoch_cycle_i.value = 0
        dut.epoch_last_i.value = 0
        dut.act_valid_i.value = 0
        dut.act_core_i.value = 0
        dut.act_sum_i.value = 0
        dut.vcode_i.value = 0
        dut.core_vcode_i.value = 0
        dut.temperature_i.value = 0
        dut.log_rsp_valid_i.value = 0
        dut.log_rsp_i.value = 0
        dut.lns_req_ready_i.value = 1
        dut.lns_rsp_valid_i.value = 0
        dut.lns_rsp_i.value = 0
        dut.set_data_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def restart(self):
        """Reset in mid-traffic; the converter and LNS pipelines are reset with the unit."""
        self.dut.rst_n.value = 0
        self.dut.act_valid_i.value = 0
        self.dut.log_rsp_valid_i.value = 0
        self.dut.lns_rsp_valid_i.value = 0
        self.lns.pending.clear()
        self.lns.accepted.clear()
        self.log.pending.clear()
        self.log_requests.clear()
        self.set_reply = None
        self.set_reads.clear()
        self.cycle = 0
        self.published.clear()
        self.result_valid_cycles.clear()
        self.overrun_cycles.clear()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def activity_input(self):
        epoch, offset = divmod(self.cycle, EPOCH)
        core = None
        if SUM_FIRST <= offset <= EPOCH - 1:
            core, window = offset - SUM_FIRST, epoch
        elif offset <= SUM_FIRST + CORES - 1 - EPOCH and epoch > 0:
            core, window = offset + EPOCH - SUM_FIRST, epoch - 1
        if core is None or window not in self.sums:
            return None
        return core, self.sums[window][core]

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            epoch, offset = divmod(self.cycle, EPOCH)
            dut.epoch_cycle_i.value = offset
            dut.epoch_last_i.value = int(offset == EPOCH - 1)
            self.drive_cfg(epoch)
            activity = self.activity_input()
            dut.act_valid_i.value = int(activity is not None)
            if activity is not None:
                dut.act_core_i.value = activity[0]
                dut.act_sum_i.value = activity[1]
            vcodes, core_codes, temperatures = self.code_inputs(epoch, offset)
            dut.vcode_i.value = pack_array(vcodes, 8)
            dut.core_vcode_i.value = pack_array(core_codes, 8)
            dut.temperature_i.value = pack_array(temperatures, 10)
            if int(dut.log_req_valid_o.value):
                request = unpack(LOG_REQ_FIELDS, int(dut.log_req_o.value))
                self.log_requests.append((self.cycle, request["tag"], request["value"],
                                          signed(request["exponent"], 6)))
            self.log.step(self.cycle)
            self.lns.step(self.cycle)
            if self.set_reply is None:
                dut.set_data_i.value = self.filler.getrandbits(SET_SLOT_W)
            else:
                dut.set_data_i.value = self.set_reply

            # result_valid_o follows epoch_last_i within the cycle
            await ReadOnly()
            self.set_reply = None
            if int(dut.set_read_o.value):
                address = int(dut.set_addr_o.value)
                self.set_reads.append((self.cycle, address))
                if address in SETTING_WORDS:
                    # Slot bits above the LNS word are left as filler
                    high = self.filler.getrandbits(SET_SLOT_W - 17) << 17
                    self.set_reply = self.cfg_at(epoch)[SETTING_WORDS[address]] | high
            for store, allowed in (("a", STORE_A_READS), ("b", STORE_B_READS)):
                ram = getattr(dut.u_store, f"u_store_{store}")
                if int(ram.read_en_i.value) and offset not in allowed:
                    self.stray_reads.append((self.cycle, store))
            if int(dut.result_valid_o.value):
                self.result_valid_cycles.append(self.cycle)
            status = unpack(STATUS_FIELDS, int(dut.status_o.value))
            if status["overrun"]:
                self.overrun_cycles.append(self.cycle)
            if offset == 0:
                self.published[epoch] = self.outputs()
            await FallingEdge(dut.clk)
            self.cycle += 1

    def outputs(self):
        dut = self.dut
        status = unpack(STATUS_FIELDS, int(dut.status_o.value))
        return {
            "cluster": unpack_array(int(dut.cluster_power_o.value), CLUSTERS, 17),
            "die": int(dut.die_power_o.value),
            "log_v": unpack_array(int(dut.cluster_log_v_o.value), CLUSTERS, 17),
            "status_cluster": unpack_array(status["cluster_power"], CLUSTERS, 17),
            "status_die": status["die_power"],
            "finish_cycle": status["finish_cycle"],
        }

    def expected_run(self, window):
        """Run of the given window, which executes in epoch window + 1.

        The activity exponent is that of the window epoch, every other setting that of the run
        epoch.
        """
        cfg = self.cfg_at(window + 1)
        act_exponent = self.cfg_at(window)["act_exponent"]
        act_logs = [log_convert(value, act_exponent) for value in self.sums[window]]
        vcodes = self.vcodes.get(window, [0] * CLUSTERS)
        core_codes = self.core_codes.get(window, [0] * CORES)
        temperatures = self.temperatures.get(window, [0] * CLUSTERS)
        requests, results = model_run(cfg, act_logs, vcodes, core_codes, temperatures)
        base = (window + 1) * EPOCH
        requests = [(base + request[0],) + request[1:] for request in requests]
        return requests, results

    def expected_volt_requests(self, window):
        """Voltage log requests of the run of a window, which executes in epoch window + 1."""
        base = (window + 1) * EPOCH
        requests = volt_requests(self.cfg_at(window + 1), self.vcodes.get(window, [0] * CLUSTERS),
                                 self.core_codes.get(window, [0] * CORES))
        return [(base + request[0],) + request[1:] for request in requests]

    def volt_requests_in(self, epoch):
        first = epoch * EPOCH
        return [request for request in self.log_requests
                if first <= request[0] < first + EPOCH and request[1] >= TAG_VOLT]

    def expected_activity_requests(self, window):
        base = window * EPOCH
        requests = activity_requests(self.sums[window], self.cfg_at(window)["act_exponent"])
        return [(base + request[0],) + request[1:] for request in requests]

    def activity_requests_of(self, window):
        """Activity log requests seen for the sums of a window, which carry tags below 32."""
        first = window * EPOCH + SUM_FIRST
        last = first + CORES
        return [request for request in self.log_requests
                if first < request[0] <= last and request[1] < CORES]

    def expected_settings_reads(self, epoch):
        base = epoch * EPOCH
        return [(base + cycle, word) for cycle, word in settings_reads()]

    def settings_reads_between(self, first, last):
        return [read for read in self.set_reads if first <= read[0] <= last]

    def accepted_between(self, first, last):
        return [(r["cycle"], r["op"], r["a"], r["b"], signed(r["coef"], 8), r["shift"])
                for r in self.lns.accepted if first <= r["cycle"] <= last]


def random_sums(rng, scale=1 << 22):
    return [rng.randrange(0, scale) for _ in range(CORES)]


def random_codes(rng, dropout=None):
    """Rail codes, temperatures and core codes. Each core sits below its rail by the dropout and
    a trim of -8 to 7 codes."""
    if dropout is None:
        dropout = rng.randrange(0, 16)
    rails = [rng.randrange(40, 120) for _ in range(CLUSTERS)]
    cores = [max(0, rails[k // LANES] - dropout - rng.randrange(-8, 8)) for k in range(CORES)]
    return rails, [rng.randrange(200, 800) for _ in range(CLUSTERS)], cores


def check_publication(bench, window, results):
    """Results of a window run appear in cycle 0 of epoch window + 2."""
    seen = bench.published[window + 2]
    assert seen["cluster"] == results["cluster"], f"window {window}: cluster powers differ"
    assert seen["die"] == results["die"], f"window {window}: die power differs"
    assert seen["log_v"] == results["log_v"], f"window {window}: voltage logs differ"
    assert seen["status_cluster"] == results["cluster"]
    assert seen["status_die"] == results["die"]
    assert not bench.stray_reads, f"store reads outside their fetch cycles: {bench.stray_reads[:8]}"


# ============================================================================
# Tests
# ============================================================================
def check_runs(bench, windows):
    """Every request, settings read and publication of the runs of the given windows."""
    for window in windows:
        requests, results = bench.expected_run(window)
        base = (window + 1) * EPOCH
        seen = bench.accepted_between(base, base + EPOCH - 1)
        assert len(seen) == len(requests), f"window {window}: {len(seen)} requests"
        for expected, actual in zip(requests, seen):
            assert expected == actual, f"window {window}: expected {expected}, seen {actual}"
        assert bench.settings_reads_between(base, base + EPOCH - 1) == \
            bench.expected_settings_reads(window + 1), f"window {window}: settings reads"
        assert bench.volt_requests_in(window + 1) == bench.expected_volt_requests(window), \
            f"window {window}: voltage log requests"
        check_publication(bench, window, results)


# Runs first, while no store word has been written since power-up
@cocotb.test()
async def test_first_run_after_reset(dut):
    """The first run after power-up reads only words it wrote, and the run after a second
    reset does not take a word of the run before it."""
    rng = random.Random(SEED_FIRST_RUN)
    bench = PowerBench(dut, rng)
    for epoch in range(3):
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(3 * EPOCH + 4)
    check_runs(bench, range(2))
    assert bench.published[2]["finish_cycle"] == FINISH
    assert not bench.overrun_cycles

    # New data after a reset at the end of a run epoch, before its publication
    await bench.run(EPOCH - 5)
    bench.cfg = bench.random_cfg()
    for epoch in range(3):
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, *random_codes(rng))
    await bench.restart()
    await bench.run(2 * EPOCH + 4)
    check_runs(bench, [0])
    assert bench.result_valid_cycles == [2 * EPOCH - 1]


@cocotb.test()
async def test_operation_order_and_results(dut):
    """Three windows of random activity against the operation list, cycle by cycle."""
    rng = random.Random(SEED_RANDOM_RUNS)
    bench = PowerBench(dut, rng)
    for epoch in range(4):
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(4 * EPOCH + 4)

    # Nothing is published before the first run
    assert bench.published[1]["die"] == ZERO_WORD
    assert bench.published[1]["cluster"] == [ZERO_WORD] * CLUSTERS

    for window in range(2):
        requests, results = bench.expected_run(window)
        base = (window + 1) * EPOCH
        seen = bench.accepted_between(base, base + EPOCH - 1)
        assert len(seen) == len(requests) == REQUESTS, (
            f"window {window}: {len(seen)} requests, model {len(requests)}")
        for expected, actual in zip(requests, seen):
            assert expected == actual, f"window {window}: expected {expected}, seen {actual}"
        check_publication(bench, window, results)
        assert bench.published[window + 2]["finish_cycle"] == FINISH
        assert base + EPOCH - 1 in bench.result_valid_cycles
        assert bench.settings_reads_between(base, base + EPOCH - 1) == \
            bench.expected_settings_reads(window + 1), f"window {window}: settings reads"

    assert bench.result_valid_cycles == [EPOCH * 2 - 1, EPOCH * 3 - 1, EPOCH * 4 - 1]
    assert not bench.overrun_cycles


def check_activity_requests(bench, window):
    expected = bench.expected_activity_requests(window)
    seen = bench.activity_requests_of(window)
    assert len(seen) == CORES, f"window {window}: {len(seen)} activity log requests"
    for want, got in zip(expected, seen):
        assert want == got, f"window {window}: expected {want}, seen {got}"


@cocotb.test()
async def test_act_exponent_commit_on_boundary(dut):
    """ACT_EXPONENT raised by 1 on the boundary that ends epoch 1 first applies to window 2.

    The late sums of window 1 arrive after the commit and keep the old exponent. With LEAK_A
    zero and a steady load, every published power doubles on the boundary that ends epoch 3 and
    on no other boundary.
    """
    rng = random.Random(SEED_EXPONENT)
    bench = PowerBench(dut, rng)
    bench.cfg["act_exponent"] = -20
    bench.cfg["leak_a"] = ZERO_WORD
    bench.commit(2, act_exponent=-19)
    sums = [rng.randrange(1 << 20, 1 << 22)] * CORES
    codes = random_codes(rng)
    for epoch in range(5):
        bench.window(epoch, sums)
        bench.codes(epoch, *codes)
    await bench.reset()
    await bench.run(5 * EPOCH + 4)

    for window in range(4):
        check_activity_requests(bench, window)
    for window in range(3):
        _, results = bench.expected_run(window)
        check_publication(bench, window, results)

    # Doubling the activity adds exactly 1.0 to the log of every product and every sum
    steady, doubled = bench.published[3], bench.published[4]
    assert bench.published[2]["cluster"] == steady["cluster"]
    assert bench.published[2]["die"] == steady["die"]
    for old, new in zip(steady["cluster"] + [steady["die"]], doubled["cluster"] + [doubled["die"]]):
        old_zero, old_sign, old_log = split(old)
        assert not old_zero and split(new) == (old_zero, old_sign, old_log + 1024), \
            f"power {old:#x} became {new:#x}"


@cocotb.test()
async def test_act_exponent_consecutive_commits(dut):
    """Commits of ACT_EXPONENT on three consecutive boundaries convert each window with the
    value of the epoch in which it closes."""
    rng = random.Random(SEED_EXPONENT + 1)
    bench = PowerBench(dut, rng)
    bench.cfg["act_exponent"] = -21
    for epoch, exponent in ((2, -20), (3, -22), (4, -19)):
        bench.commit(epoch, act_exponent=exponent)
    for epoch in range(6):
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(6 * EPOCH + 4)

    for window in range(5):
        check_activity_requests(bench, window)
    for window in range(4):
        requests, results = bench.expected_run(window)
        base = (window + 1) * EPOCH
        assert bench.accepted_between(base, base + EPOCH - 1) == requests, f"window {window}"
        check_publication(bench, window, results)


@cocotb.test()
async def test_every_lns_latency(dut):
    """The same operation list and results for every LNS latency from 1 to 8 cycles."""
    rng = random.Random(SEED_LATENCY)
    for latency in range(1, LNS_LATENCY_MAX + 1):
        bench = PowerBench(dut, rng, latency=latency)
        for epoch in range(3):
            bench.window(epoch, random_sums(rng))
            bench.codes(epoch, *random_codes(rng))
        if latency == 1:
            await bench.reset()
        else:
            bench.drive_cfg()
            await bench.restart()
        await bench.run(3 * EPOCH + 4)
        requests, results = bench.expected_run(0)
        assert bench.accepted_between(EPOCH, 2 * EPOCH - 1) == requests, f"latency {latency}"
        check_publication(bench, 0, results)
        assert bench.published[2]["finish_cycle"] == DIE_REQUEST + latency


@cocotb.test()
async def test_results_hold_between_boundaries(dut):
    """Cluster and die powers change only on a boundary edge, and the voltage logs only while the
    cluster power requests are formed."""
    rng = random.Random(SEED_RANDOM_RUNS + 1)
    bench = PowerBench(dut, rng)
    for epoch in range(3):
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(2 * EPOCH)
    _, old = bench.expected_run(0)
    _, new = bench.expected_run(1)
    snapshots = []
    for _ in range(EPOCH):
        snapshots.append((bench.cycle % EPOCH, bench.outputs()))
        await bench.run(1)
    first = snapshots[0][1]
    assert first["log_v"] == old["log_v"]
    for offset, outputs in snapshots:
        assert outputs["cluster"] == first["cluster"], f"cluster power changed in cycle {offset}"
        assert outputs["die"] == first["die"], f"die power changed in cycle {offset}"
        if offset <= VOLT_OLD_LAST:
            assert outputs["log_v"] == old["log_v"], f"voltage log changed in cycle {offset}"
        if offset >= VOLT_NEW_FIRST:
            assert outputs["log_v"] == new["log_v"], f"voltage log not final in cycle {offset}"
    assert old["log_v"] != new["log_v"]


@cocotb.test()
async def test_zero_power(dut):
    """Zero activity and zero leakage give zero words throughout."""
    rng = random.Random(SEED_ZERO)
    bench = PowerBench(dut, rng)
    bench.cfg["leak_a"] = ZERO_WORD
    for epoch in range(3):
        bench.window(epoch, [0] * CORES)
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(3 * EPOCH + 4)
    seen = bench.published[2]
    assert seen["cluster"] == [ZERO_WORD] * CLUSTERS
    assert seen["die"] == ZERO_WORD
    _, results = bench.expected_run(0)
    check_publication(bench, 0, results)


@cocotb.test()
async def test_overrun(dut):
    """A die result held past the boundary: overrun pulse, late publish, skipped run."""
    rng = random.Random(SEED_OVERRUN)
    bench = PowerBench(dut, rng)
    for epoch in range(5):
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, *random_codes(rng))

    # Hold the die result of the window 1 run until cycle 10 of the next epoch
    held = {}
    original = bench.lns.step

    def step(cycle):
        late = 2 * EPOCH + DIE_REQUEST + 8
        if late in bench.lns.pending:
            held[3 * EPOCH + 10] = bench.lns.pending.pop(late)
        original(cycle)
        if cycle in held:
            bench.dut.lns_rsp_valid_i.value = 1
            bench.dut.lns_rsp_i.value = held.pop(cycle)

    bench.lns.step = step
    await bench.reset()
    await bench.run(5 * EPOCH + 4)

    assert bench.overrun_cycles == [3 * EPOCH], f"overrun pulses {bench.overrun_cycles}"
    assert bench.result_valid_cycles == [2 * EPOCH - 1, 4 * EPOCH - 1, 5 * EPOCH - 1]

    # The late run publishes at the boundary after it completes. Its voltage logs are in place
    # before its die result.
    _, results = bench.expected_run(1)
    for name in ("cluster", "die", "status_cluster", "status_die", "finish_cycle"):
        assert bench.published[3][name] == bench.published[2][name]
    assert bench.published[3]["log_v"] == results["log_v"]
    assert bench.published[4]["cluster"] == results["cluster"]
    assert bench.published[4]["die"] == results["die"]
    assert bench.published[4]["finish_cycle"] == 10

    # No run in the epoch after the overrun boundary
    assert not bench.accepted_between(3 * EPOCH, 4 * EPOCH - 1)
    requests, results = bench.expected_run(3)
    seen = bench.accepted_between(4 * EPOCH, 5 * EPOCH - 1)
    assert [r[1:] for r in seen] == [r[1:] for r in requests]


@cocotb.test()
async def test_reset_in_mid_run(dut):
    """A reset during a run clears the outputs, and the next runs start as after power-up."""
    rng = random.Random(SEED_RANDOM_RUNS + 2)
    bench = PowerBench(dut, rng)
    for epoch in range(4):
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(2 * EPOCH + 120)
    await bench.restart()
    outputs = bench.outputs()
    assert outputs["cluster"] == [ZERO_WORD] * CLUSTERS
    assert outputs["die"] == ZERO_WORD
    assert outputs["finish_cycle"] == 0

    # Window 0 arrives again from cycle 291 and primes a run at the first boundary
    await bench.run(3 * EPOCH + 4)
    for window in range(2):
        requests, results = bench.expected_run(window)
        base = (window + 1) * EPOCH
        assert bench.accepted_between(base, base + EPOCH - 1) == requests
        check_publication(bench, window, results)
    assert bench.result_valid_cycles == [2 * EPOCH - 1, 3 * EPOCH - 1]


@cocotb.test()
async def test_back_to_back_runs(dut):
    """Runs in five consecutive epochs on changing data, each with its own results."""
    rng = random.Random(SEED_BACK_TO_BACK)
    bench = PowerBench(dut, rng)
    for epoch in range(6):
        bench.window(epoch, random_sums(rng, scale=1 << rng.randrange(8, 25)))
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(6 * EPOCH + 4)
    check_runs(bench, range(5))
    assert bench.result_valid_cycles == [EPOCH * n - 1 for n in range(2, 7)]
    assert not bench.overrun_cycles
    for window in range(4):
        assert bench.published[window + 2] != bench.published[window + 3], \
            f"windows {window} and {window + 1} published the same powers"


@cocotb.test()
async def test_settings_commit_between_runs(dut):
    """Commits of LOG_C and LEAK_A, together and alone, apply from the run of the epoch that
    the commit starts, and every run reads the settings of its own epoch."""
    rng = random.Random(SEED_SETTINGS)
    bench = PowerBench(dut, rng)
    bench.commit(2, log_c=from_float(rng.uniform(1.0, 6.0)),
                 leak_a=from_float(rng.uniform(0.1, 1.0)))
    bench.commit(3, leak_a=from_float(rng.uniform(0.1, 1.0)))
    bench.commit(4, log_c=from_float(rng.uniform(1.0, 6.0)))
    bench.commit(5, leak_a=ZERO_WORD)
    sums = random_sums(rng)
    codes = random_codes(rng)
    for epoch in range(6):
        bench.window(epoch, sums)
        bench.codes(epoch, *codes)
    await bench.reset()
    await bench.run(6 * EPOCH + 4)
    check_runs(bench, range(5))

    # Same activity and codes, so each commit alone moves the published powers
    for window in range(1, 5):
        assert bench.published[window + 1]["die"] != bench.published[window + 2]["die"], \
            f"commit before the run of window {window} left the die power unchanged"
    for window in range(5):
        run = bench.accepted_between((window + 1) * EPOCH, (window + 2) * EPOCH - 1)
        cfg = bench.cfg_at(window + 1)
        products = [request for request in run if request[1] == OP_MUL]
        assert sum(request[2] == cfg["log_c"] for request in products) >= CORES
        assert sum(request[3] == cfg["leak_a"] for request in products) >= CLUSTERS


@cocotb.test()
async def test_saturated_activities(dut):
    """Saturated activity sums, alone and beside zero sums, and a log activity that saturates
    the converter."""
    rng = random.Random(SEED_SATURATED)
    bench = PowerBench(dut, rng)
    bench.window(0, [ACTIVITY_MAX] * CORES)
    bench.window(1, [ACTIVITY_MAX if core % 2 else 0 for core in range(CORES)])
    bench.window(2, [ACTIVITY_MAX] * CORES)
    bench.window(3, [ACTIVITY_MAX] * (CORES // 2) + random_sums(rng)[CORES // 2:])
    bench.commit(2, act_exponent=0)
    bench.commit(3, act_exponent=-20)
    for epoch in range(4):
        bench.codes(epoch, *random_codes(rng))
    await bench.reset()
    await bench.run(5 * EPOCH + 4)
    check_runs(bench, range(4))

    # Window 2 is converted at exponent 0, where every sum is past the largest log
    saturated = word(False, 0, LOG_MAX)
    assert log_convert(ACTIVITY_MAX, 0) == saturated
    run = bench.accepted_between(3 * EPOCH, 4 * EPOCH - 1)
    core_cycles = {3 * EPOCH + cycle for cycle in SPEC_CYCLES["i"]}
    products = [request for request in run if request[0] in core_cycles]
    assert len(products) == CORES
    for k, request in enumerate(products):
        assert request[1] == OP_MUL and request[2 + (k + 1) % 2] == saturated, f"core {k}"


def check_highest_core(bench, window):
    """The leakage SCALE and division of every cluster use its highest core code."""
    requests, _ = bench.expected_run(window)
    base = (window + 1) * EPOCH
    run = bench.accepted_between(base, base + EPOCH - 1)
    core_codes = bench.core_codes[window]
    cfg = bench.cfg_at(window + 1)
    scales = [request for request in run if request[1] == OP_SCALE]
    divisions = [request for request in run if request[1] == OP_DIV]
    assert len(divisions) == CLUSTERS
    for c in range(CLUSTERS):
        codes = core_codes[LANES * c:LANES * c + LANES]
        high = max(codes)
        assert any(split(request[2])[2] == high and request[4] == signed(cfg["leak_c_coef"], 8)
                   for request in scales), f"cluster {c}: no SCALE of code {high}"
        top = LANES * c + highest_core(codes)
        assert split(divisions[c][3]) == split(log_convert(core_codes[top] + cfg["volt_offset"],
                                                           cfg["volt_exponent"]))


@cocotb.test()
async def test_spec_cycle_table(dut):
    """The round order and gaps give the cycle table of the specification, with one request in
    every cycle from the first to the die request outside the round gaps."""
    del dut
    assert spec_cycles_match()
    cycles = [cycle for kind in SPEC_CYCLES.values() for cycle in kind]
    assert len(cycles) == len(set(cycles)) == REQUESTS
    gaps = sum(gap for _, gap, _, _ in ROUNDS)
    assert min(cycles) == RUN_FIRST
    assert max(cycles) - min(cycles) + 1 == REQUESTS + gaps


@cocotb.test()
async def test_cores_below_rail(dut):
    """Cores at different codes below their rail, from unequal trims and a dropout, with the
    highest core in a different lane of each cluster."""
    rng = random.Random(SEED_BELOW_RAIL)
    bench = PowerBench(dut, rng)
    dropout = 12
    trims = [-8, 7, -3, 0, 5, -1, 2, -6]
    for epoch in range(4):
        rails = [rng.randrange(60, 200) for _ in range(CLUSTERS)]
        cores = []
        for c in range(CLUSTERS):
            for lane in range(LANES):
                trim = trims[(c + lane + epoch) % len(trims)]
                cores.append(rails[c] - dropout + trim)
            # Raise one lane to the dropout limit, in a lane that moves with the cluster
            cores[LANES * c + (c + epoch) % LANES] = rails[c] - dropout + 7
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, rails, [rng.randrange(200, 800) for _ in range(CLUSTERS)], cores)
    await bench.reset()
    await bench.run(4 * EPOCH + 4)
    check_runs(bench, range(3))
    for window in range(3):
        check_highest_core(bench, window)
        cores = bench.core_codes[window]
        assert all(code < bench.vcodes[window][k // LANES] for k, code in enumerate(cores))
        assert len(set(cores)) > CLUSTERS


@cocotb.test()
async def test_highest_code_and_offset(dut):
    """Core and rail codes of 255 with VOLT_OFFSET 255 convert the value 510, which an 8-bit
    sum would wrap to 254."""
    rng = random.Random(SEED_CODE_LIMIT)
    bench = PowerBench(dut, rng)
    bench.cfg["volt_offset"] = 255
    bench.cfg["volt_exponent"] = -8
    for epoch in range(3):
        cores = [255 if k % 3 == 0 else rng.randrange(200, 256) for k in range(CORES)]
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, [255] * CLUSTERS, [rng.randrange(200, 800) for _ in range(CLUSTERS)],
                    cores)
    await bench.reset()
    await bench.run(3 * EPOCH + 4)
    check_runs(bench, range(2))
    for window in range(2):
        check_highest_core(bench, window)
        values = [request[2] for request in bench.volt_requests_in(window + 1)]
        assert values[:CLUSTERS] == [510] * CLUSTERS
        assert max(values) == 510
    _, results = bench.expected_run(0)
    assert results["log_v"] == [log_convert(510, -8)] * CLUSTERS
    assert not split(results["log_v"][0])[0] and split(results["log_v"][0])[2] < LOG_MAX


@cocotb.test()
async def test_highest_code_per_cluster(dut):
    """A different highest core code in every cluster, while every code and temperature port
    holds a random value in every cycle but the one in which the run reads it."""
    rng = random.Random(SEED_HIGHEST)
    bench = PowerBench(dut, rng)
    bench.code_noise = random.Random(SEED_CODE_NOISE)
    for epoch in range(4):
        rails = [rng.randrange(150, 256) for _ in range(CLUSTERS)]
        highs = rng.sample(range(60, 140), CLUSTERS)
        cores = []
        for c in range(CLUSTERS):
            lanes = [rng.randrange(20, highs[c]) for _ in range(LANES)]
            lanes[rng.randrange(LANES)] = highs[c]
            cores += lanes
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, rails, [rng.randrange(200, 800) for _ in range(CLUSTERS)], cores)
    await bench.reset()
    await bench.run(4 * EPOCH + 4)
    check_runs(bench, range(3))
    for window in range(3):
        check_highest_core(bench, window)
        highs = [max(bench.core_codes[window][LANES * c:LANES * c + LANES])
                 for c in range(CLUSTERS)]
        assert len(set(highs)) == CLUSTERS


@cocotb.test()
async def test_converter_latency_bounds(dut):
    """The same requests and results with the log converter answering after 1 and after 4
    cycles, the bound that the sequencer may rely on."""
    rng = random.Random(SEED_LATENCY + 1)
    for log_latency in (1, 4):
        bench = PowerBench(dut, rng, log_latency=log_latency)
        for epoch in range(3):
            bench.window(epoch, random_sums(rng))
            bench.codes(epoch, *random_codes(rng))
        if log_latency == 1:
            await bench.reset()
        else:
            bench.drive_cfg()
            await bench.restart()
        await bench.run(3 * EPOCH + 4)
        check_runs(bench, range(2))
        for window in range(2):
            check_highest_core(bench, window)


@cocotb.test()
async def test_unpowered_cluster(dut):
    """Every core of one cluster at code 0 with VOLT_OFFSET 0: the leakage division divides the
    zero word by the zero word, and the cluster power is zero instead of saturated."""
    rng = random.Random(SEED_UNPOWERED)
    bench = PowerBench(dut, rng)
    bench.cfg["volt_offset"] = 0
    for epoch in range(3):
        rails, temperatures, cores = random_codes(rng, dropout=0)
        cores = [max(code, 1) for code in cores]
        cores[LANES * UNPOWERED:LANES * UNPOWERED + LANES] = [0] * LANES
        bench.window(epoch, random_sums(rng))
        bench.codes(epoch, rails, temperatures, cores)
    await bench.reset()
    await bench.run(3 * EPOCH + 4)
    check_runs(bench, range(2))
    for window in range(2):
        _, results = bench.expected_run(window)
        assert results["cluster"][UNPOWERED] == ZERO_WORD
        assert all(power != ZERO_WORD for c, power in enumerate(results["cluster"])
                   if c != UNPOWERED)
        base = (window + 1) * EPOCH
        run = bench.accepted_between(base, base + EPOCH - 1)
        divisions = [request for request in run if request[1] == OP_DIV]
        assert divisions[UNPOWERED][2:4] == (ZERO_WORD, ZERO_WORD)
        assert all(split(request[2])[0] == 0 for c, request in enumerate(divisions)
                   if c != UNPOWERED)
        assert bench.published[window + 2]["cluster"][UNPOWERED] == ZERO_WORD
