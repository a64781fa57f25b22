# ============================================================================
# test_margin_agg.py : margin aggregator unit tests
# ============================================================================

import random

import cocotb

from bench import next_cycle, settle, start
from fastpath_reference import (CORES_PER_CLUSTER, DROOP_REC, MARGIN_CFG, MARGIN_MAX,
                                MARGIN_STATUS, NUM_CLUSTERS, NUM_CORES, MarginModel, bits,
                                pack_list, unpack_list)

SEED_RANDOM_TRAFFIC = 0x5EED_0201
SEED_ALL_CLUSTERS = 0x5EED_0202
SEED_RESTART_OFFSETS = 0x5EED_0203
RANDOM_CYCLES = 20000
TIMESTAMP_BASE = 0x03FF_F000


def default_cfg():
    return {
        "warn_threshold": [20] * NUM_CLUSTERS,
        "emerg_threshold": [10] * NUM_CLUSTERS,
        "debounce": 3,
    }


class MarginBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = MarginModel()
        self.cfg = default_cfg()
        self.codes = [MARGIN_MAX] * NUM_CORES
        self.rec_ready = 1
        self.cycle = 0
        self.history = []
        self.ready_history = []

    def drive(self):
        self.dut.cfg_i.value = MARGIN_CFG.pack(self.cfg)
        self.dut.code_i.value = pack_list(self.codes, 6)
        self.dut.timestamp_i.value = (TIMESTAMP_BASE + self.cycle) & 0xFFFF_FFFF
        self.dut.rec_ready_i.value = self.rec_ready

    def read(self):
        status = MARGIN_STATUS.unpack(int(self.dut.status_o.value))
        rec = DROOP_REC.unpack(int(self.dut.rec_o.value))
        return {
            "emergency": unpack_list(int(self.dut.emergency_o.value), 1, NUM_CLUSTERS),
            "warning": unpack_list(int(self.dut.warning_o.value), 1, NUM_CLUSTERS),
            "rec_valid": int(self.dut.rec_valid_o.value),
            "rec_lost": int(self.dut.rec_lost_o.value),
            "rec": (rec["cluster"], rec["timestamp"], rec["min_code"]),
            "status": status,
        }

    async def cycle_step(self, check=True):
        """Drive this cycle, compare with the model, then advance both."""
        self.drive()
        await settle()
        seen = self.read()
        expected = self.model.outputs(self.cfg, self.rec_ready)
        self.history.append(seen)
        self.ready_history.append(self.rec_ready)
        if check:
            self.compare(seen, expected)
        self.model.step(self.codes, self.cfg, TIMESTAMP_BASE + self.cycle, self.rec_ready)
        self.cycle += 1
        await next_cycle(self.dut)

    def compare(self, seen, expected):
        where = f"cycle {self.cycle}"
        for name in ("emergency", "warning", "rec_valid", "rec_lost"):
            assert seen[name] == expected[name], f"{where}: {name} {seen[name]} != {expected[name]}"
        if expected["rec_valid"]:
            assert seen["rec"] == expected["rec"], f"{where}: record {seen['rec']}"
        status = seen["status"]
        for name in ("warning", "emergency", "event_end", "last_event"):
            assert status[name] == expected[name], \
                f"{where}: status {name} {status[name]} != {expected[name]}"


async def started(dut):
    bench = MarginBench(dut)
    await start(dut, bench.drive)
    return bench


def check_accounting(bench):
    """Every ended event left as one accepted record or one lost count, seen at the ports."""
    ended = sum(sum(entry["status"]["event_end"]) for entry in bench.history)
    accepted = sum(entry["rec_valid"] and ready for entry, ready
                   in zip(bench.history, bench.ready_history))
    lost = sum(entry["rec_lost"] for entry in bench.history)
    assert not bench.history[-1]["rec_valid"], "a record is still waiting"
    assert accepted + lost == ended, f"{accepted} records and {lost} lost for {ended} ended events"
    assert ended == bench.model.ended


# ============================================================================
# Random traffic against the model
# ============================================================================
@cocotb.test()
async def test_random_traffic(dut):
    """Codes near the thresholds, changing settings and random backpressure."""
    rng = random.Random(SEED_RANDOM_TRAFFIC)
    bench = await started(dut)
    quiet = [True] * NUM_CLUSTERS
    for _ in range(RANDOM_CYCLES):
        if rng.random() < 0.002:
            bench.cfg["debounce"] = rng.choice([0, 1, 2, 3, 5, 9])
        if rng.random() < 0.001:
            cluster = rng.randrange(NUM_CLUSTERS)
            bench.cfg["warn_threshold"][cluster] = rng.randrange(8, 40)
            bench.cfg["emerg_threshold"][cluster] = rng.randrange(0, 30)
        for cluster in range(NUM_CLUSTERS):
            if rng.random() < 0.02:
                quiet[cluster] = not quiet[cluster]
        for core in range(NUM_CORES):
            if quiet[core // CORES_PER_CLUSTER]:
                bench.codes[core] = rng.randrange(30, 64)
            else:
                bench.codes[core] = rng.randrange(0, 45)
        bench.rec_ready = int(rng.random() < 0.6)
        await bench.cycle_step()
    bench.rec_ready = 1
    bench.codes = [MARGIN_MAX] * NUM_CORES
    for _ in range(40):
        await bench.cycle_step()
    assert len(bench.model.records) > 200, "too few droop records to judge the record path"
    assert bench.model.lost > 20, "too few lost records to judge the lost count"
    check_accounting(bench)
    dut._log.info(f"records {len(bench.model.records)}, lost {bench.model.lost}")


# ============================================================================
# Emergency latency on every channel
# ============================================================================
@cocotb.test()
async def test_emergency_every_channel(dut):
    """A one-cycle emergency code gives emergency_o in the next cycle only."""
    bench = await started(dut)
    bench.cfg["debounce"] = 200
    for core in range(NUM_CORES):
        cluster = core // CORES_PER_CLUSTER
        bench.codes = [MARGIN_MAX] * NUM_CORES
        bench.codes[core] = bench.cfg["emerg_threshold"][cluster]
        driven = bench.cycle
        await bench.cycle_step()
        bench.codes = [MARGIN_MAX] * NUM_CORES
        for _ in range(3):
            await bench.cycle_step()
        pulse = [seen["emergency"][cluster] for seen in bench.history[driven:driven + 4]]
        assert pulse == [0, 1, 0, 0], f"core {core}: emergency seen as {pulse}"
        for _ in range(4):
            await bench.cycle_step()


# ============================================================================
# Threshold change against a steady code
# ============================================================================
@cocotb.test()
async def test_threshold_change_timing(dut):
    """A threshold raised in cycle j flags a steady code from cycle j + 1, not j."""
    bench = await started(dut)
    bench.cfg["debounce"] = 200
    cluster = 5
    code = 15
    bench.codes = [MARGIN_MAX] * NUM_CORES
    bench.codes[cluster * CORES_PER_CLUSTER + 2] = code
    for _ in range(3):
        await bench.cycle_step()
    bench.cfg["emerg_threshold"][cluster] = code
    changed = bench.cycle
    for _ in range(2):
        await bench.cycle_step()
    bench.cfg["emerg_threshold"][cluster] = code - 1
    for _ in range(2):
        await bench.cycle_step()
    seen = [entry["emergency"][cluster] for entry in bench.history[changed:changed + 4]]
    assert seen == [0, 1, 1, 0], f"emergency around the threshold change: {seen}"


# ============================================================================
# Debounce edges
# ============================================================================
@cocotb.test()
async def test_debounce_edges(dut):
    """Runs of N - 1, N and N + 1 warning cycles, then the same runs of clean cycles."""
    bench = await started(dut)
    length = 5
    bench.cfg["debounce"] = length
    warn_code = bench.cfg["warn_threshold"][2]
    for run, rises in ((length - 1, False), (length, True), (length + 1, True)):
        first = bench.cycle
        bench.codes[9] = warn_code
        for _ in range(run):
            await bench.cycle_step()
        bench.codes[9] = MARGIN_MAX
        for _ in range(2 * length + 4):
            await bench.cycle_step()
        seen = [entry["warning"][2] for entry in bench.history[first:]]
        if rises:
            # Raw warning is in cycles first + 1 .. first + run
            rise = first + 1 + length
            assert seen[rise - first - 1] == 0 and seen[rise - first] == 1, \
                f"run {run}: warning rose at the wrong cycle {seen}"
            fall = first + 1 + run + length
            assert seen[fall - first - 1] == 1 and seen[fall - first] == 0, \
                f"run {run}: warning fell at the wrong cycle {seen}"
        else:
            assert not any(seen), f"run {run}: warning rose after {run} cycles"


# ============================================================================
# Several clusters ending together
# ============================================================================
@cocotb.test()
async def test_all_clusters_end_together(dut):
    """Eight events ending on one edge leave in cluster order, one per cycle."""
    rng = random.Random(SEED_ALL_CLUSTERS)
    bench = await started(dut)
    bench.cfg["debounce"] = 1
    lows = [rng.randrange(0, 20) for _ in range(NUM_CLUSTERS)]
    for _ in range(3):
        await bench.cycle_step()
    start_cycle = bench.cycle + 1
    for cluster in range(NUM_CLUSTERS):
        bench.codes[cluster * CORES_PER_CLUSTER + 1] = lows[cluster]
    await bench.cycle_step()
    bench.codes = [MARGIN_MAX] * NUM_CORES
    for _ in range(20):
        await bench.cycle_step()
    offered = [entry["rec"] for entry in bench.history if entry["rec_valid"]]
    expected = [(cluster, ((TIMESTAMP_BASE + start_cycle) >> 3) & ((1 << 23) - 1), lows[cluster])
                for cluster in range(NUM_CLUSTERS)]
    assert offered == expected, f"records {offered} != {expected}"
    ends = [index for index, entry in enumerate(bench.history) if any(entry["status"]["event_end"])]
    first_offer = next(index for index, entry in enumerate(bench.history) if entry["rec_valid"])
    assert len(ends) == 1 and bits(bench.history[ends[0]]["status"]["event_end"]) == 0xFF
    assert first_offer == ends[0] + 2, f"first record in cycle {first_offer}, end cycle {ends[0]}"


# ============================================================================
# Record held under backpressure
# ============================================================================
@cocotb.test()
async def test_record_backpressure(dut):
    """A record waits with a stable payload; a newer event of a pending cluster drops the older."""
    bench = await started(dut)
    bench.cfg["debounce"] = 1
    bench.rec_ready = 0
    for cluster in (3, 5):
        bench.codes[cluster * CORES_PER_CLUSTER] = 15
    await bench.cycle_step()
    bench.codes = [MARGIN_MAX] * NUM_CORES
    for _ in range(6):
        await bench.cycle_step()
    # Cluster 5 is pending behind cluster 3, and a new event of it starts now
    bench.codes[5 * CORES_PER_CLUSTER + 2] = 12
    await bench.cycle_step()
    bench.codes = [MARGIN_MAX] * NUM_CORES
    for _ in range(6):
        await bench.cycle_step()
    held = [entry["rec"] for entry in bench.history if entry["rec_valid"]]
    assert held and all(rec == held[0] for rec in held), "record changed while not accepted"
    assert held[0][0] == 3 and held[0][2] == 15
    bench.rec_ready = 1
    for _ in range(6):
        await bench.cycle_step()
    clusters = [rec[0] for rec in bench.model.records]
    mins = [rec[2] for rec in bench.model.records]
    assert clusters == [3, 5] and mins == [15, 12], f"records {bench.model.records}"
    assert bench.model.lost == 1
    assert sum(entry["rec_lost"] for entry in bench.history) == 1
    check_accounting(bench)


# ============================================================================
# Restarts while records wait
# ============================================================================
async def end_all_clusters(bench):
    """Run one short event in every cluster and stop in its end cycle, found
    from the reference before the cycle is driven."""
    for cluster in range(NUM_CLUSTERS):
        bench.codes[cluster * CORES_PER_CLUSTER + 3] = 5 + cluster
    await bench.cycle_step()
    bench.codes = [MARGIN_MAX] * NUM_CORES
    while not any(bench.model.outputs(bench.cfg)["event_end"]):
        await bench.cycle_step()
    assert bits(bench.model.outputs(bench.cfg)["event_end"]) == 0xFF, "clusters ended apart"
    return bench.cycle


async def restart_all_clusters(bench, end, offset):
    """Start a new event in every cluster in cycle end + offset."""
    while bench.cycle < end + offset - 1:
        await bench.cycle_step()
    for cluster in range(NUM_CLUSTERS):
        bench.codes[cluster * CORES_PER_CLUSTER] = 12 + cluster
    await bench.cycle_step()
    bench.codes = [MARGIN_MAX] * NUM_CORES


@cocotb.test()
async def test_restart_loses_waiting_records(dut):
    """Eight events end together and restart four cycles later: records of clusters
    0 to 3 leave, and the four still waiting are counted in the restart cycle."""
    bench = await started(dut)
    bench.cfg["debounce"] = 1
    for _ in range(3):
        await bench.cycle_step()
    end = await end_all_clusters(bench)
    await restart_all_clusters(bench, end, 4)
    for _ in range(30):
        await bench.cycle_step()

    lost = [entry["rec_lost"] for entry in bench.history]
    assert lost[end + 4] == 4 and sum(lost) == 4, f"lost counts {lost[end:end + 8]}"
    assert bits(bench.history[end]["status"]["event_end"]) == 0xFF
    clusters = [entry["rec"][0] for entry in bench.history[end:end + 8] if entry["rec_valid"]]
    assert clusters == [0, 1, 2, 3], f"records of clusters {clusters}"
    check_accounting(bench)


@cocotb.test()
async def test_restart_offsets(dut):
    """Restarts one to twelve cycles after a common end, with and without backpressure."""
    rng = random.Random(SEED_RESTART_OFFSETS)
    bench = await started(dut)
    bench.cfg["debounce"] = 1
    for _ in range(3):
        await bench.cycle_step()
    for stalled in (False, True):
        for offset in range(1, 13):
            bench.rec_ready = int(not stalled or rng.random() < 0.4)
            end = await end_all_clusters(bench)
            await restart_all_clusters(bench, end, offset)
            while bench.cycle < end + offset + 12:
                if stalled:
                    bench.rec_ready = int(rng.random() < 0.4)
                await bench.cycle_step()
            bench.rec_ready = 1
            for _ in range(12):
                await bench.cycle_step()
    assert bench.model.lost > 40, f"only {bench.model.lost} records lost"
    check_accounting(bench)
