# ============================================================================
# test_thermal.py : thermal unit tests
# ============================================================================

import random

import cocotb

from bench import next_cycle, settle, start
from fastpath_reference import (FRACTION_BITS, NUM_SENSORS, THERMAL_CFG, THERMAL_MAX,
                                THERMAL_STATUS, ThermalModel, bits, pack_list, unpack_list)

SEED_RANDOM_SENSORS = 0x5EED_1001
SEED_FILTER_SWEEP = 0x5EED_1002
RANDOM_CYCLES = 40000


def default_cfg():
    return {
        "filter_shift": 2,
        "hot_set": 600,
        "hot_clear": 560,
        "crit_set": 800,
        "crit_clear": 760,
        "invalid_limit": 3,
        "ext_in_enable": 1,
        "ext_out_select": 0xF,
    }


class ThermalBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = ThermalModel()
        self.cfg = default_cfg()
        self.code = [500] * NUM_SENSORS
        self.valid = [1] * NUM_SENSORS
        self.clear = [0] * NUM_SENSORS
        self.ext_in = 0
        self.emergency = 0
        self.limit_exceeded = 0
        self.dvfs_fault = 0
        self.cycle = 0
        self.history = []

    def drive(self):
        dut = self.dut
        dut.cfg_i.value = THERMAL_CFG.pack(self.cfg)
        dut.code_i.value = pack_list(self.code, 10)
        dut.valid_i.value = bits(self.valid)
        dut.sensor_clear_i.value = bits(self.clear)
        dut.ext_in_i.value = self.ext_in
        dut.emergency_i.value = self.emergency
        dut.limit_exceeded_i.value = self.limit_exceeded
        dut.dvfs_fault_i.value = self.dvfs_fault

    def read(self):
        dut = self.dut
        status = THERMAL_STATUS.unpack(int(dut.status_o.value))
        return {
            "temperature": unpack_list(int(dut.temperature_o.value), 10, NUM_SENSORS),
            "hot": unpack_list(int(dut.hot_o.value), 1, NUM_SENSORS),
            "critical": unpack_list(int(dut.critical_o.value), 1, NUM_SENSORS),
            "invalid": status["invalid"],
            "ext_active": int(dut.ext_active_o.value),
            "ext_out": int(dut.ext_out_o.value),
            "hot_rise": status["hot_rise"],
            "crit_rise": status["crit_rise"],
            "invalid_rise": status["invalid_rise"],
            "status": status,
        }

    async def cycle_step(self, observe=None):
        self.drive()
        await settle()
        if observe:
            observe()
        seen = self.read()
        expected = self.model.outputs()
        where = f"cycle {self.cycle}"
        for name, value in expected.items():
            assert seen[name] == value, f"{where}: {name} {seen[name]} != {value}"
        status = seen["status"]
        for name in ("temperature", "hot", "critical", "ext_active"):
            assert status[name] == seen[name], f"{where}: status {name}"
        self.history.append(seen)
        self.model.step(self.cfg, self.code, self.valid, self.ext_in, self.clear, self.emergency,
                        self.limit_exceeded, self.dvfs_fault)
        self.cycle += 1
        await next_cycle(self.dut)


async def started(dut):
    bench = ThermalBench(dut)
    await start(dut, bench.drive)
    return bench


# ============================================================================
# Random sensors against the model
# ============================================================================
@cocotb.test()
async def test_random_sensors(dut):
    """Drifting codes, invalid samples, clears, setting changes and pin traffic."""
    rng = random.Random(SEED_RANDOM_SENSORS)
    bench = await started(dut)
    level = [rng.randrange(400, 900) for _ in range(NUM_SENSORS)]
    for _ in range(RANDOM_CYCLES):
        if rng.random() < 0.001:
            bench.cfg["filter_shift"] = rng.randrange(8)
            bench.cfg["invalid_limit"] = rng.choice([0, 1, 2, 5, 9])
            bench.cfg["ext_out_select"] = rng.randrange(16)
            bench.cfg["ext_in_enable"] = rng.randrange(2)
            bench.cfg["hot_set"] = rng.randrange(500, 700)
            bench.cfg["hot_clear"] = bench.cfg["hot_set"] - rng.randrange(-5, 60)
        for sensor in range(NUM_SENSORS):
            level[sensor] = min(max(level[sensor] + rng.randrange(-6, 7), 1), THERMAL_MAX - 1)
            roll = rng.random()
            if roll < 0.02:
                bench.code[sensor] = rng.choice([0, THERMAL_MAX])
            else:
                bench.code[sensor] = level[sensor]
            bench.valid[sensor] = int(rng.random() > 0.03)
            bench.clear[sensor] = int(rng.random() < 0.004)
        bench.ext_in = int(rng.random() < 0.5) if rng.random() < 0.1 else bench.ext_in
        bench.emergency = int(rng.random() < 0.05)
        bench.limit_exceeded = int(rng.random() < 0.05)
        bench.dvfs_fault = int(rng.random() < 0.05)
        await bench.cycle_step()
    rises = sum(entry["invalid_rise"] for entry in bench.history)
    assert rises > 20, f"only {rises} invalid latches set"


# ============================================================================
# Filter sweep
# ============================================================================
@cocotb.test()
async def test_filter_steps(dut):
    """Steps up and down at every filter shift, checked after each sample."""
    rng = random.Random(SEED_FILTER_SWEEP)
    bench = await started(dut)
    for shift in range(8):
        bench.cfg["filter_shift"] = shift
        for _ in range(6):
            bench.code = [rng.randrange(1, THERMAL_MAX) for _ in range(NUM_SENSORS)]
            for _ in range(8 * 40):
                await bench.cycle_step()
    # At the slowest shift a full-scale step settles in about 1,020 samples
    bench.code = [rng.randrange(1, THERMAL_MAX) for _ in range(NUM_SENSORS)]
    for _ in range(8 * 2400):
        await bench.cycle_step()
    final = bench.history[-1]["temperature"]
    assert final == bench.code, f"{final} vs {bench.code}"


# ============================================================================
# Steady input at the set thresholds
# ============================================================================
# Sensor, threshold and the code the approach starts from
THRESHOLD_APPROACH = (
    (0, "hot_set", 800),
    (1, "hot_set", 849),
    (2, "hot_set", 880),
    (3, "hot_set", 851),
    (4, "crit_set", 860),
    (5, "crit_set", 899),
    (6, "crit_set", 1000),
    (7, "crit_set", 901),
)
SETTLE_SAMPLES = 1500


def filter_values(dut):
    """The sensor updated in this cycle and its new filter value y, read inside the engine.

    The engine keeps y with a bias of half a code, so the bias is taken off here.
    """
    if not int(dut.sample_live.value) or not int(dut.sample_ok.value):
        return set()
    return {(int(dut.sample_index.value), int(dut.filter_new.value) - (1 << (FRACTION_BITS - 1)))}


@cocotb.test()
async def test_steady_at_set_thresholds(dut):
    """A steady code at a set threshold reaches it exactly and sets the state at every shift."""
    bench = await started(dut)
    bench.cfg.update(hot_set=850, hot_clear=820, crit_set=900, crit_clear=870)
    flag = {"hot_set": "hot", "crit_set": "critical"}

    for shift in range(8):
        where = f"FILTER_SHIFT {shift}"

        # Clear both states, then jump to the starting codes
        bench.cfg["filter_shift"] = 0
        for codes in ([700] * NUM_SENSORS, [code for _, _, code in THRESHOLD_APPROACH]):
            bench.code = list(codes)
            for _ in range(2 * NUM_SENSORS):
                await bench.cycle_step()
        before = bench.history[-1]
        for sensor, name, code in THRESHOLD_APPROACH:
            assert before["temperature"][sensor] == code, f"{where}: sensor {sensor} not primed"
            assert before[flag[name]][sensor] == int(code > bench.cfg[name]), \
                f"{where}: sensor {sensor} {flag[name]} before the approach"

        # Approach, until the reference has settled on every code
        bench.cfg["filter_shift"] = shift
        bench.code = [bench.cfg[name] for _, name, _ in THRESHOLD_APPROACH]
        targets = [code << FRACTION_BITS for code in bench.code]
        for _ in range(NUM_SENSORS * SETTLE_SAMPLES):
            await bench.cycle_step()
            if [s.y for s in bench.model.sensors] == targets:
                break
        assert [s.y for s in bench.model.sensors] == targets, f"{where}: reference did not settle"
        settled = set()
        for _ in range(2 * NUM_SENSORS):
            await bench.cycle_step(lambda: settled.update(filter_values(dut)))
        expected = {(sensor, code << FRACTION_BITS) for sensor, code in enumerate(bench.code)}
        assert settled == expected, f"{where}: filter values {sorted(settled)}"
        after = bench.history[-1]
        assert after["temperature"] == bench.code, f"{where}: settled at {after['temperature']}"
        for sensor, name, _ in THRESHOLD_APPROACH:
            assert after[flag[name]][sensor] == 1, f"{where}: sensor {sensor} {flag[name]} low"

        # One code up: the samples until the new code shows depend on the
        # exact settled value, so the design must have settled exactly as well
        bench.code = [code + 1 for code in bench.code]
        for _ in range(NUM_SENSORS * ((1 << shift) + 2)):
            await bench.cycle_step()
        assert bench.history[-1]["temperature"] == bench.code, f"{where}: probe step not seen"


# ============================================================================
# Invalid at the critical threshold
# ============================================================================
@cocotb.test()
async def test_invalid_at_critical(dut):
    """A sensor that goes invalid while critical stays critical until firmware clears it."""
    bench = await started(dut)
    bench.cfg["filter_shift"] = 0
    bench.code[4] = bench.cfg["crit_set"]
    for _ in range(24):
        await bench.cycle_step()
    assert bench.history[-1]["critical"][4] == 1
    bench.code[4] = THERMAL_MAX
    for _ in range(8 * 10):
        await bench.cycle_step()
    assert all(entry["critical"][4] for entry in bench.history[-80:]), "critical released"
    assert bench.history[-1]["invalid"][4] == 1
    bench.clear[4] = 1
    await bench.cycle_step()
    bench.clear[4] = 0
    for _ in range(30):
        await bench.cycle_step()
    assert bench.history[-1]["critical"][4] == 1, "critical state lost with the invalid latch"


# ============================================================================
# Clear timing
# ============================================================================
@cocotb.test()
async def test_clear_timing(dut):
    """A clear in any of the eight phases takes effect at the next update of its sensor."""
    bench = await started(dut)
    bench.cfg["invalid_limit"] = 1
    bench.valid[6] = 0
    for _ in range(16):
        await bench.cycle_step()
    for phase in range(8):
        while bench.cycle % 8 != phase:
            await bench.cycle_step()
        assert bench.history[-1]["invalid"][6] == 1
        cleared = bench.cycle
        bench.clear[6] = 1
        await bench.cycle_step()
        bench.clear[6] = 0
        for _ in range(10):
            await bench.cycle_step()
        low = [index for index, entry in enumerate(bench.history) if index > cleared
               and not entry["invalid"][6]]
        # Sensor 6 is updated in cycles with k mod 8 = 7
        update = cleared + (7 - cleared) % 8
        assert low and low[0] == update + 1, \
            f"phase {phase}: latch low at {low[:1]}, update {update}"
        for _ in range(16):
            await bench.cycle_step()
