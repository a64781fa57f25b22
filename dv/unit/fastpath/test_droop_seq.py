# ============================================================================
# test_droop_seq.py : droop sequencer unit tests
# ============================================================================

import random

import cocotb

from bench import next_cycle, settle, start
from fastpath_reference import (CORES_PER_CLUSTER, DROOP_CFG, DROOP_STATUS, LEVEL_MAX,
                                NUM_CLUSTERS, NUM_CORES, DroopModel, bits, unpack_list)

SEED_RANDOM_REQUESTS = 0x5EED_0301
RANDOM_CYCLES = 30000


def default_cfg():
    return {"warn_level": 3, "crit_level": 5, "ext_level": 6, "hold": 2, "dwell": 1, "slot_len": 2}


class DroopBench:
    """Drives the slot rotation as the top level does and checks every output."""

    def __init__(self, dut):
        self.dut = dut
        self.model = DroopModel()
        self.cfg = default_cfg()
        self.emergency = [0] * NUM_CLUSTERS
        self.warning = [0] * NUM_CLUSTERS
        self.critical = [0] * NUM_CLUSTERS
        self.fault = [0] * NUM_CLUSTERS
        self.ext_active = 0
        self.slot_index = 0
        self.slot_start = 1
        self.slot_count = 0
        self.cycle = 0
        self.previous = [0] * NUM_CORES
        self.history = []

    def drive(self):
        dut = self.dut
        dut.cfg_i.value = DROOP_CFG.pack(self.cfg)
        dut.slot_index_i.value = self.slot_index
        dut.slot_start_i.value = self.slot_start
        dut.emergency_i.value = bits(self.emergency)
        dut.warning_i.value = bits(self.warning)
        dut.critical_i.value = bits(self.critical)
        dut.fault_i.value = bits(self.fault)
        dut.ext_active_i.value = self.ext_active

    def advance_slot(self):
        length = max(self.cfg["slot_len"], 1)
        if self.slot_count + 1 >= length:
            self.slot_count = 0
            self.slot_index = (self.slot_index + 1) % NUM_CLUSTERS
            self.slot_start = 1
        else:
            self.slot_count += 1
            self.slot_start = 0

    async def cycle_step(self):
        self.drive()
        await settle()
        throttle = unpack_list(int(self.dut.throttle_o.value), 3, NUM_CORES)
        stretch = unpack_list(int(self.dut.stretch_o.value), 1, NUM_CLUSTERS)
        status = DROOP_STATUS.unpack(int(self.dut.status_o.value))
        expected = self.model.outputs()
        where = f"cycle {self.cycle}"
        assert throttle == expected["throttle"], f"{where}: throttle {throttle}"
        assert stretch == expected["stretch"], f"{where}: stretch {stretch}"
        assert status["level"] == throttle[::CORES_PER_CLUSTER], f"{where}: status level"
        assert status["stretch"] == stretch, f"{where}: status stretch"
        self.check_release(throttle)
        self.history.append((throttle, stretch))
        self.model.step(self.cfg, self.cycle, self.slot_index, self.slot_start, self.emergency,
                        self.warning, self.critical, self.ext_active, self.fault)
        self.last_visit = (self.slot_start, self.slot_index)
        self.previous = throttle
        self.cycle += 1
        self.advance_slot()
        await next_cycle(self.dut)

    def check_release(self, throttle):
        """Port invariant, independent of the model: one step, after the slot start, one cluster."""
        falling = set()
        for core in range(NUM_CORES):
            if throttle[core] < self.previous[core]:
                cluster = core // CORES_PER_CLUSTER
                assert self.previous[core] - throttle[core] == 1, f"core {core} fell by two steps"
                assert self.last_visit == (1, cluster), f"core {core} fell outside its slot"
                falling.add(cluster)
        assert len(falling) <= 1, f"clusters {falling} fell on one edge"


async def started(dut):
    bench = DroopBench(dut)
    bench.last_visit = (0, 0)
    await start(dut, bench.drive)
    return bench


# ============================================================================
# Random requests against the model
# ============================================================================
@cocotb.test()
async def test_random_requests(dut):
    rng = random.Random(SEED_RANDOM_REQUESTS)
    bench = await started(dut)
    for _ in range(RANDOM_CYCLES):
        if rng.random() < 0.003:
            bench.cfg["hold"] = rng.choice([0, 1, 2, 3])
            bench.cfg["dwell"] = rng.choice([0, 1, 2, 3])
            bench.cfg["slot_len"] = rng.choice([0, 1, 2, 3])
            for name in ("warn_level", "crit_level", "ext_level"):
                bench.cfg[name] = rng.randrange(8)
        for cluster in range(NUM_CLUSTERS):
            bench.emergency[cluster] = int(rng.random() < 0.003)
            for name, rate in (("warning", 0.01), ("critical", 0.004), ("fault", 0.001)):
                vector = getattr(bench, name)
                if rng.random() < rate:
                    vector[cluster] ^= 1
        if rng.random() < 0.004:
            bench.ext_active ^= 1
        await bench.cycle_step()
    steps = len(bench.model.steps)
    assert steps > 500, f"only {steps} release steps"
    dut._log.info(f"release steps {steps}")


# ============================================================================
# One-cycle emergency
# ============================================================================
@cocotb.test()
async def test_one_cycle_emergency(dut):
    """Level 7 and clock stretch on the next edge, held with no dip until the hold ends."""
    bench = await started(dut)
    bench.cfg.update(hold=3, dwell=2, slot_len=1)
    for cluster in range(NUM_CLUSTERS):
        first = bench.cycle
        bench.emergency[cluster] = 1
        await bench.cycle_step()
        bench.emergency[cluster] = 0
        while bench.model.level[cluster] or bench.cycle - first < 4:
            await bench.cycle_step()
        codes = [entry[0][cluster * CORES_PER_CLUSTER] for entry in bench.history[first:]]
        stretch = [entry[1][cluster] for entry in bench.history[first:]]
        assert codes[0] == 0 and codes[1] == LEVEL_MAX, f"cluster {cluster}: codes {codes[:4]}"
        drop = codes.index(LEVEL_MAX - 1)
        assert all(code == LEVEL_MAX for code in codes[1:drop]), f"cluster {cluster}: dip {codes}"
        assert stretch[1:drop] == [1] * (drop - 1) and stretch[drop] == 0
        # Hold of 3 visits and a visit every 8 cycles: the first step is at visit 4
        visit_cycles = [c for c in range(first + 1, first + drop)
                        if c % NUM_CLUSTERS == cluster]
        assert len(visit_cycles) == 4, f"cluster {cluster}: stepped at visit {len(visit_cycles)}"


# ============================================================================
# Release of a source held by every cluster
# ============================================================================
@cocotb.test()
async def test_external_release_staggered(dut):
    """External throttle at level 6 released: every cluster steps alone, in its slot."""
    bench = await started(dut)
    bench.cfg.update(hold=0, dwell=1, slot_len=1, ext_level=6)
    bench.ext_active = 1
    for _ in range(20):
        await bench.cycle_step()
    bench.ext_active = 0
    start_cycle = bench.cycle
    while any(bench.model.level):
        await bench.cycle_step()
    for _ in range(3):
        await bench.cycle_step()
    steps = [step for step in bench.model.steps if step[0] >= start_cycle]
    assert len(steps) == 6 * NUM_CLUSTERS
    assert len({step[0] for step in steps}) == len(steps), "two clusters stepped in one cycle"


# ============================================================================
# Request toggling faster than the dwell
# ============================================================================
@cocotb.test()
async def test_request_faster_than_dwell(dut):
    """A request that returns every few cycles keeps restarting the hold."""
    bench = await started(dut)
    bench.cfg.update(hold=1, dwell=4, slot_len=2, warn_level=4)
    for cycle in range(2000):
        bench.warning = [int(cycle % 12 < 2)] * NUM_CLUSTERS
        await bench.cycle_step()
    assert not bench.model.steps, "a level fell while its request kept returning"
    assert all(level == 4 for level in bench.model.level)
