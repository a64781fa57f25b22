# ============================================================================
# test_dvfs_small.py : DVFS sequencer at two clusters of two cores
# ============================================================================

import random

import cocotb

from test_dvfs import (BOOT_RATIO, Bench, Responder, at_point, core_stimulus, event_count,
                       random_stimulus, sequence)

CLUSTERS = 2
CORES = 4

SEED_SMALL_TRAFFIC = 0x5EED_0A01


def small_bench(dut):
    return Bench(dut, clusters=CLUSTERS, cores=CORES)


@cocotb.test()
async def test_small_raise_lower(dut):
    """Two cores per cluster follow the rail up and down with trims at both limits and a
    dropout."""
    bench = small_bench(dut)
    await bench.start()
    await bench.run(300)
    bench.cfg.core_trim[0:CORES] = [-8, 7, 3, -2]
    bench.cfg.dropout = 9
    await bench.run(400)
    bench.check_rails = True
    for ratio in (64, BOOT_RATIO):
        mark = len(bench.model.events)
        bench.set_targets([ratio] * CLUSTERS)
        await bench.run(1200)
        for c in range(CLUSTERS):
            assert at_point(bench, c, ratio), (ratio, c, bench.read())
        kinds = [[name for _, cluster, name in bench.model.events[mark:]
                  if cluster == c and not name.startswith("core_done")] for c in range(CLUSTERS)]
        if ratio == 64:
            expected = ["volt_raise", "done", "core_step", "core_end", "freq", "lock"]
        else:
            expected = ["freq", "lock", "core_step", "core_end", "volt_lower", "done"]
        assert kinds == [expected, expected], kinds

    # Ratio 16 needs 48, so cluster 0 holds its cores at 40 and 55 under a rail at 64
    seen = bench.read()
    assert seen["status_core_vcode"] == [40, 55, 51, 46] and seen["vcode"] == [64, 60]
    assert bench.order_checks > 5000


@cocotb.test()
async def test_small_timeouts(dut):
    """A late core completes on the retry in one cluster, and a silent core faults the
    other."""
    bench = small_bench(dut)
    bench.cfg.core_timeout = 100
    await bench.start()
    await bench.run(300)

    # A tick is 64 cycles here, so the first attempt is high for 256 to 320 cycles and the
    # retry rises within a visit of its timeout
    bench.core[1] = Responder(mode="late", late_delay=450)
    bench.core[3] = Responder(mode="never")
    bench.set_targets([40, 40])
    await bench.run(3000)

    assert sequence(bench, 0)[-8:] == ["volt_raise", "done", "core_step", "core_timeout",
                                       "core_retry", "core_end", "freq", "lock"]
    assert event_count(bench, "core_timeout", 1) == 2
    seen = bench.read()
    assert seen["fault"] == [0, 1]
    assert seen["status_core_cause"] == [0, 1, 0, 1]
    assert seen["status_core_uncertain"] == [0, 0, 0, 1]
    assert seen["status_ratio"] == [40, bench.cfg.safe_ratio]


@cocotb.test()
async def test_small_random(dut):
    """Random traffic, settings and responders at two clusters of two cores."""
    bench = small_bench(dut)
    await bench.start()
    rng = random.Random(SEED_SMALL_TRAFFIC)

    def stimulus(b, cycle):
        random_stimulus(b, rng, misbehave=True)
        core_stimulus(b, rng)
    await bench.run(20000, stimulus)
    for kind in ("core_step", "core_end", "freq", "volt_lower"):
        assert event_count(bench, kind) > 0, kind
