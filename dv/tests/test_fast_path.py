# ============================================================================
# test_fast_path.py : margin, droop release and thermal at the top level
# ============================================================================

import random

from tb import NEVER, NUM_CLUSTERS, NUM_CORES, NUM_SENSORS, ChbTest, test

SEED_THERMAL_CODES    = 0x5EED_0301
SEED_RAMP_EMERGENCY   = 0x5EED_0302
SEED_EXT_TOGGLE       = 0x5EED_0303
SEED_FAST_PATH_RANDOM = 0x5EED_0304
SEED_SLOT_SHRINK      = 0x5EED_0305

EMERGENCY_LATENCY_TARGET = 2
EMERG_THRESHOLD          = 10
WARN_THRESHOLD           = 30
IRQ_FAST_PATH            = 0x1F

THERMAL_STATUS = [f"THERMAL_TEMP{n}" for n in range(NUM_SENSORS)] + [
    "THERMAL_STATE", "SENSOR_INVALID", "IRQ_STATUS"]
DROOP_STATUS = ["MARGIN_STATE", "DROOP_LEVEL_STATE", "DROOP_STRETCH", "IRQ_STATUS"] + [
    f"DROOP_COUNT{n}" for n in range(NUM_CLUSTERS)]


async def program(tb, debounce=3, warn_level=4, crit_level=6, ext_level=5, hold=1, dwell=1,
                  slot_len=1):
    for cluster in range(NUM_CLUSTERS):
        await tb.write(f"MARGIN_THRESHOLD{cluster}", (EMERG_THRESHOLD << 8) | WARN_THRESHOLD)
    await tb.write("MARGIN_DEBOUNCE", debounce)
    await tb.write("DROOP_LEVEL", (ext_level << 8) | (crit_level << 4) | warn_level)
    await tb.write("DROOP_TIMING", (dwell << 16) | hold)
    await tb.write("DROOP_SLOT", slot_len)
    await tb.write("IRQ_ENABLE", IRQ_FAST_PATH)


def start_checkers(tb):
    tb.fast_path.start()
    tb.release.start()


def finish(test, tb, errors):
    for line in errors[:30]:
        test.logger.error(line)
    tb.fast_path.check()
    tb.release.check()
    tb.irq.check()
    assert not errors, f"{len(errors)} fast-path errors"


async def wait_idle(tb, limit=2000):
    """Wait until every cluster is back at level 0 with clock stretch low."""
    for _ in range(limit):
        if not tb.ports.throttle_word and not tb.ports.stretch:
            return
        await tb.cycles(1)
    raise AssertionError("fast path did not return to idle")


def value_at(log, cycle, initial):
    """Value of a change log (cycle, value) in `cycle`."""
    value = initial
    for when, seen in log:
        if when > cycle:
            break
        value = seen
    return value


def emergency_latency(tb, core, drive, limit=8):
    """Cycles from the input register (drive + 1) to code 7 and stretch on the cluster."""
    cluster = core // 4
    for cycle in range(drive + 1, drive + 1 + limit):
        codes = value_at(tb.ports.throttle_log, cycle, [0] * NUM_CORES)
        stretch = value_at(tb.ports.stretch_log, cycle, 0)
        if all(code == 7 for code in codes[cluster * 4:cluster * 4 + 4]) and stretch >> cluster & 1:
            return cycle - (drive + 1)
    return None


# ============================================================================
# Emergencies
# ============================================================================
@test()
class EmergencyEveryChannel(ChbTest):
    """An emergency on each of the 32 channels reaches its outputs within 2 cycles."""

    async def body(self, tb):
        errors = []
        await program(tb)
        start_checkers(tb)
        worst = 0
        for core in range(NUM_CORES):
            for code in (EMERG_THRESHOLD + 1, EMERG_THRESHOLD, 0):
                drive = tb.cycle + 3
                tb.cores.schedule_margin(drive, core, code)
                tb.cores.schedule_margin(drive + 3, core, 63)
                await tb.cycles(8)
                latency = emergency_latency(tb, core, drive)
                if code > EMERG_THRESHOLD:
                    if latency is not None:
                        errors.append(f"core {core}: code {code} above threshold raised an emergency")
                elif latency is None or latency > EMERGENCY_LATENCY_TARGET:
                    errors.append(f"core {core}: code {code} latency {latency}")
                else:
                    worst = max(worst, latency)
                await wait_idle(tb)
        self.logger.info(f"emergency latency from the input register: worst {worst} cycles "
                         f"over 32 channels, target {EMERGENCY_LATENCY_TARGET}")
        finish(self, tb, errors)


@test()
class EmergencyPulses(ChbTest):
    """One- and two-cycle emergency pulses: the code never dips (DR-02)."""

    async def body(self, tb):
        errors = []
        await program(tb, hold=2, dwell=2, slot_len=2)
        start_checkers(tb)
        for width in (1, 2):
            for core in range(NUM_CORES):
                drive = tb.cycle + 3
                tb.cores.schedule_margin(drive, core, 4)
                tb.cores.schedule_margin(drive + width, core, 63)
                await tb.cycles(10)
                cluster = core // 4
                codes = [codes[core] for cycle, codes in tb.ports.throttle_log if cycle > drive]
                falls = [(a, b) for a, b in zip(codes, codes[1:]) if b < a]
                if not codes or codes[0] != 7:
                    errors.append(f"core {core} width {width}: code sequence {codes[:4]}")
                if any(a - b != 1 for a, b in falls):
                    errors.append(f"core {core} width {width}: code fell by more than one {falls}")
                if not tb.ports.stretch_of(cluster) and tb.ports.cluster_throttle(cluster)[0] == 7:
                    errors.append(f"core {core} width {width}: stretch dropped at level 7")
                await wait_idle(tb)
        finish(self, tb, errors)


@test()
class EmergencyDuringRampAndRegulator(ChbTest):
    """Emergencies land during release ramps and pending regulator requests."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_RAMP_EMERGENCY)
        await program(tb, hold=1, dwell=3, slot_len=2)
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.set_mode(cluster, NEVER)
        await tb.write("OP_POINT0", (70 << 8) | 255)
        await tb.write("DVFS_TIMEOUT", (4000 << 16) | 4000)
        await tb.write("DVFS_CTRL", 1)
        await tb.write("MANUAL_RATIO_LO", 0x14141414)
        await tb.write("MANUAL_RATIO_HI", 0x14141414)
        await tb.commit_and_wait()
        start_checkers(tb)
        await tb.cycles(30)
        pending = int(tb.dut.volt_req.value)
        if pending != 0xFF:
            errors.append(f"regulator requests 0x{pending:02x}, expected all pending")

        worst = 0
        for trial in range(64):
            core = rng.randrange(NUM_CORES)
            drive = tb.cycle + 2
            tb.cores.schedule_margin(drive, core, rng.randrange(EMERG_THRESHOLD + 1))
            tb.cores.schedule_margin(drive + rng.randrange(1, 4), core, 63)
            await tb.cycles(6)
            latency = emergency_latency(tb, core, drive)
            if latency is None or latency > EMERGENCY_LATENCY_TARGET:
                errors.append(f"trial {trial} core {core}: latency {latency}")
            else:
                worst = max(worst, latency)
            # Land the next one part-way down the ramp
            await tb.cycles(rng.randrange(10, 60))
        if int(tb.dut.volt_req.value) != 0xFF:
            errors.append("regulator requests dropped during the emergencies")
        self.logger.info(f"emergency latency during ramps with regulator requests pending: "
                         f"worst {worst} cycles, target {EMERGENCY_LATENCY_TARGET}")
        finish(self, tb, errors)


# ============================================================================
# Release
# ============================================================================
@test()
class ReleaseEachSource(ChbTest):
    """Warning, critical and external throttle released alone and together."""

    async def body(self, tb):
        errors = []
        await program(tb, debounce=2, warn_level=4, crit_level=6, ext_level=6, hold=1, dwell=2,
                      slot_len=3)
        await tb.write("THERMAL_CRIT", (600 << 16) | 650)
        await tb.write("THERMAL_CTRL", (4 << 16) | (1 << 4) | 0)
        tb.sensors.set_all(400)
        await tb.cycles(20)
        start_checkers(tb)

        # Warning on one cluster
        tb.cores.set_margin(9, 20)
        await tb.cycles(30)
        if tb.ports.cluster_throttle(2) != [4] * 4:
            errors.append(f"warning level: cluster 2 at {tb.ports.cluster_throttle(2)}")
        tb.cores.set_margin(9, 63)
        await wait_idle(tb)

        # Critical on one sensor
        tb.sensors.set_code(5, 700)
        await tb.cycles(40)
        if tb.ports.cluster_throttle(5) != [6] * 4:
            errors.append(f"critical level: cluster 5 at {tb.ports.cluster_throttle(5)}")
        tb.sensors.set_code(5, 400)
        await wait_idle(tb)

        # External throttle on every cluster, released together (DR-03)
        tb.sensors.set_ext_throttle(1)
        await tb.cycles(20)
        if tb.ports.throttle != [6] * NUM_CORES:
            errors.append(f"external level: {tb.ports.throttle}")
        steps_before = tb.release.steps
        tb.sensors.set_ext_throttle(0)
        await wait_idle(tb)
        if tb.release.steps - steps_before != 6 * NUM_CLUSTERS:
            errors.append(f"{tb.release.steps - steps_before} release steps, expected 48")

        # All sources together on all clusters
        tb.sensors.set_all(700)
        tb.sensors.set_ext_throttle(1)
        tb.cores.set_all_margin(20)
        await tb.cycles(60)
        tb.cores.set_all_margin(63)
        await tb.cycles(5)
        tb.sensors.set_ext_throttle(0)
        await tb.cycles(5)
        tb.sensors.set_all(400)
        await wait_idle(tb)
        finish(self, tb, errors)


@test()
class ExtThrottleFasterThanDwell(ChbTest):
    """The external pin toggling faster than the dwell never makes a double step."""

    async def body(self, tb):
        rng = random.Random(SEED_EXT_TOGGLE)
        await program(tb, ext_level=7, hold=0, dwell=4, slot_len=2)
        await tb.write("THERMAL_CTRL", (4 << 16) | (1 << 4) | 3)
        start_checkers(tb)
        for _ in range(120):
            tb.sensors.set_ext_throttle(rng.randrange(2))
            await tb.cycles(rng.randrange(1, 12))
        tb.sensors.set_ext_throttle(0)
        await wait_idle(tb)
        finish(self, tb, [])


@test()
class HoldTiming(ChbTest):
    """Hold and dwell in visits, with SLOT_LEN changed while a ramp runs."""

    async def body(self, tb):
        errors = []
        await program(tb, hold=3, dwell=2, slot_len=4)
        start_checkers(tb)
        for slot_len in (4, 1, 7, 0, 2):
            await tb.write("DROOP_SLOT", slot_len)
            tb.cores.schedule_margin(tb.cycle + 2, 6, 2)
            tb.cores.schedule_margin(tb.cycle + 3, 6, 63)
            for _ in range(6):
                await tb.cycles(20)
                errors.extend(await tb.compare_status(DROOP_STATUS))
            await tb.write("DROOP_SLOT", 1 + slot_len % 3)
            await wait_idle(tb)
        finish(self, tb, errors)


@test()
class SlotLengthShrink(ChbTest):
    """SLOT_LEN written below the cycles already spent in a slot ends it at once."""

    async def body(self, tb):
        rng = random.Random(SEED_SLOT_SHRINK)
        await program(tb, ext_level=7, hold=0, dwell=1, slot_len=24)
        await tb.write("THERMAL_CTRL", (4 << 16) | (1 << 4) | 3)
        start_checkers(tb)
        for _ in range(12):
            await tb.write("DROOP_SLOT", rng.randrange(16, 32))
            tb.sensors.set_ext_throttle(1)
            await tb.cycles(8)
            tb.sensors.set_ext_throttle(0)
            for _ in range(6):
                await tb.cycles(rng.randrange(3, 40))
                await tb.write("DROOP_SLOT", rng.randrange(0, 6))
                await tb.cycles(rng.randrange(3, 20))
                await tb.write("DROOP_SLOT", rng.randrange(16, 32))
            await tb.write("DROOP_SLOT", 1)
            await wait_idle(tb)
        finish(self, tb, [])


# ============================================================================
# Warnings and droop events
# ============================================================================
@test()
class DebounceEdges(ChbTest):
    """Raw warning runs of N - 1, N and N + 1 cycles."""

    async def body(self, tb):
        errors = []
        debounce = 5
        await program(tb, debounce=debounce, warn_level=3)
        start_checkers(tb)
        for run in (debounce - 1, debounce, debounce + 1, 1, 2 * debounce):
            drive = tb.cycle + 2
            tb.cores.schedule_margin(drive, 13, 25)
            tb.cores.schedule_margin(drive + run, 13, 63)
            await tb.cycles(run + 8)
            raised = [cycle for cycle, codes in tb.ports.throttle_log if cycle > drive and codes[13] == 3]
            if run >= debounce:
                expected = drive + debounce + 2
                if not raised or raised[0] != expected:
                    errors.append(f"run {run}: warning level in {raised[:1]}, expected {expected}")
            elif raised:
                errors.append(f"run {run}: warning raised after {run} cycles, N = {debounce}")
            await wait_idle(tb)

        # DEBOUNCE changed inside a run applies from the next run
        for new in (2, 9, 1):
            drive = tb.cycle + 2
            tb.cores.schedule_margin(drive, 13, 25)
            tb.cores.schedule_margin(drive + 12, 13, 63)
            await tb.cycles(3)
            await tb.write("MARGIN_DEBOUNCE", new)
            await tb.cycles(20)
            await wait_idle(tb)
        finish(self, tb, errors)


@test()
class ThresholdAtCodeEdge(ChbTest):
    """A threshold written in the cycles around a code change."""

    async def body(self, tb):
        await program(tb, hold=0, dwell=1)
        start_checkers(tb)
        for offset in (-2, -1, 0, 1, 2):
            for low, high in ((8, 12), (12, 8)):
                await tb.write("MARGIN_THRESHOLD4", (low << 8) | WARN_THRESHOLD)
                access = tb.cycle + 12
                tb.cores.schedule_margin(access + offset, 17, 10)
                tb.cores.schedule_margin(access + offset + 3, 17, 63)
                await tb.apb.write_accepted_in(access, 0x130, (high << 8) | WARN_THRESHOLD)
                await tb.cycles(8)
                await wait_idle(tb)
        finish(self, tb, [])


@test()
class MinimumCodeHold(ChbTest):
    """The last-event record keeps the minimum code and the start time."""

    async def body(self, tb):
        errors = []
        await program(tb, debounce=2)
        start_checkers(tb)
        for cluster in (0, 3, 7):
            base = cluster * 4
            drive = tb.cycle + 2
            sequence = [(0, base, 28), (2, base + 1, 17), (3, base + 2, 9), (4, base + 1, 22),
                        (5, base + 2, 63), (6, base + 3, 12), (8, base + 1, 63), (9, base + 3, 63),
                        (10, base, 63)]
            for offset, core, code in sequence:
                tb.cores.schedule_margin(drive + offset, core, code)
            await tb.cycles(3)
            errors.extend(await tb.compare_status(DROOP_STATUS))
            await tb.cycles(30)
            errors.extend(await tb.compare_status([f"MARGIN_LAST_EVENT{cluster}"]))
            value = await tb.read(f"MARGIN_LAST_EVENT{cluster}")
            start = ((drive + 1 - tb.clock.release_cycle) >> 3) & ((1 << 23) - 1)
            expected = (start << 6) | 9
            if value != expected:
                errors.append(f"cluster {cluster}: last event 0x{value:08x}, expected 0x{expected:08x}")
            count = await tb.read(f"DROOP_COUNT{cluster}")
            if count != 1:
                errors.append(f"cluster {cluster}: DROOP_COUNT {count}, expected 1")
            await wait_idle(tb)
        finish(self, tb, errors)


# ============================================================================
# Thermal
# ============================================================================
async def compare_thermal_status(tb, errors):
    errors.extend(await tb.compare_status(THERMAL_STATUS))
    await tb.write("IRQ_STATUS", IRQ_FAST_PATH)


@test()
class ThermalFilter(ChbTest):
    """Filtered temperatures against the model for every filter shift."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_THERMAL_CODES)
        await program(tb)
        await tb.write("THERMAL_HOT", (520 << 16) | 560)
        await tb.write("THERMAL_CRIT", (640 << 16) | 680)
        start_checkers(tb)
        for shift in range(8):
            await tb.write("THERMAL_CTRL", (4 << 16) | shift)
            for _ in range(6):
                for sensor in range(NUM_SENSORS):
                    tb.sensors.set_code(sensor, rng.randrange(400, 720), 1)
                await tb.cycles(rng.randrange(8, 120))
                await compare_thermal_status(tb, errors)
        finish(self, tb, errors)


@test()
class ThermalHysteresis(ChbTest):
    """Codes walked across both thresholds of hot and critical, up and down."""

    async def body(self, tb):
        errors = []
        await program(tb, crit_level=5)
        await tb.write("THERMAL_HOT", (580 << 16) | 600)
        await tb.write("THERMAL_CRIT", (680 << 16) | 700)
        await tb.write("THERMAL_CTRL", (4 << 16) | 0)
        start_checkers(tb)
        walk = list(range(570, 712, 3)) + list(range(712, 560, -3))
        for code in walk:
            tb.sensors.set_code(2, code)
            tb.sensors.set_code(6, 1290 - code)
            await tb.cycles(16)
        await compare_thermal_status(tb, errors)
        for code in (579, 580, 581, 599, 600, 601, 679, 680, 681, 699, 700, 701, 681, 680, 679):
            tb.sensors.set_code(4, code)
            await tb.cycles(16)
            await compare_thermal_status(tb, errors)
        finish(self, tb, errors)


@test()
class ThermalSlowApproach(ChbTest):
    """A step from 780 to 810 must carry the filter past CRIT_SET 800, not stall short of it."""

    async def body(self, tb):
        errors = []
        await program(tb, crit_level=5, hold=0, dwell=1)
        await tb.write("THERMAL_CRIT", (790 << 16) | 800)
        for index in range(16):
            await tb.write(f"OP_POINT{index}", (64 << 8) | (8 + 4 * index))
        await tb.write("DVFS_CAP_RATIO", 0x101000 | 12)
        await tb.write("MANUAL_RATIO_LO", 0x28282828)
        await tb.write("DVFS_CTRL", 1)
        await tb.commit_and_wait()
        start_checkers(tb)
        tb.dvfs.start()
        for shift in (4, 6):
            await tb.write("THERMAL_CTRL", (4 << 16) | shift)
            tb.sensors.set_code(3, 780)
            await tb.cycles(8 * (12 << shift))
            await compare_thermal_status(tb, errors)
            step = tb.cycle
            tb.sensors.set_code(3, 810)
            await tb.cycles(8 * (8 << shift))
            rise = next((cycle for cycle, codes in tb.ports.throttle_log
                         if cycle > step and codes[12] == 5), None)
            temperature = await tb.read("THERMAL_TEMP3")
            self.logger.info(f"FILTER_SHIFT {shift}: critical {rise - step if rise else None} cycles "
                             f"after the step, filtered temperature {temperature}")
            if rise is None or temperature != 810:
                errors.append(f"FILTER_SHIFT {shift}: critical after {rise}, temperature {temperature}")
            await compare_thermal_status(tb, errors)
            ratios = await tb.read("DVFS_RATIO_LO")
            if ratios >> 24 != 12:
                errors.append(f"FILTER_SHIFT {shift}: cluster 3 ratio {ratios >> 24} while critical, "
                              f"expected the safe ratio 12")
            tb.sensors.set_code(3, 600)
            await tb.cycles(8 * (8 << shift))
            await wait_idle(tb)
        tb.dvfs.check()
        finish(self, tb, errors)


# Sensor, start code and steady code. Sensors 0 to 3 start 20 codes away from
# the threshold and sensors 4 to 7 one code away, below and above in turn.
HOT_SET    = 600
HOT_CLEAR  = 590
CRIT_SET   = 700
CRIT_CLEAR = 690
STEADY_APPROACH = [
    (0, HOT_SET - 20, HOT_SET),
    (1, HOT_SET + 20, HOT_SET),
    (2, CRIT_SET - 20, CRIT_SET),
    (3, CRIT_SET + 20, CRIT_SET),
    (4, HOT_SET - 1, HOT_SET),
    (5, HOT_SET + 1, HOT_SET),
    (6, CRIT_SET - 1, CRIT_SET),
    (7, CRIT_SET + 1, CRIT_SET),
]


@test()
class ThermalSteadyEveryShift(ChbTest):
    """DR-18: the filter reaches a steady code at both set thresholds for every shift."""

    async def body(self, tb):
        errors = []
        crit_level = 6
        for shift in range(8):
            # A reset loads each filter from its first valid sample
            for sensor, start, _ in STEADY_APPROACH:
                tb.sensors.set_code(sensor, start)
            await tb.cycles(4)
            await tb.reset()
            await program(tb, crit_level=crit_level, hold=0, dwell=1)
            await tb.write("THERMAL_HOT", (HOT_CLEAR << 16) | HOT_SET)
            await tb.write("THERMAL_CRIT", (CRIT_CLEAR << 16) | CRIT_SET)
            await tb.write("THERMAL_CTRL", (4 << 16) | shift)
            start_checkers(tb)
            await tb.cycles(16)

            # Step every sensor to its threshold and let the filter settle
            for sensor, _, steady in STEADY_APPROACH:
                tb.sensors.set_code(sensor, steady)
            samples = 11 * (1 << shift) + 16
            await tb.cycles(8 * samples)

            state = await tb.read("THERMAL_STATE")
            for sensor, start, steady in STEADY_APPROACH:
                side = "below" if start < steady else "above"
                temperature = await tb.read(f"THERMAL_TEMP{sensor}")
                if temperature != steady:
                    errors.append(f"FILTER_SHIFT {shift}, sensor {sensor} from {side}: "
                                  f"THERMAL_TEMP {temperature}, steady code {steady}")
                if not state >> sensor & 1:
                    errors.append(f"FILTER_SHIFT {shift}, sensor {sensor} from {side}: "
                                  f"hot not set at code {steady}")
                critical = bool(state >> (8 + sensor) & 1)
                if critical != (steady == CRIT_SET):
                    errors.append(f"FILTER_SHIFT {shift}, sensor {sensor} from {side}: "
                                  f"critical {int(critical)} at code {steady}")
                level = tb.ports.cluster_throttle(sensor)
                if steady == CRIT_SET and level != [crit_level] * 4:
                    errors.append(f"FILTER_SHIFT {shift}, sensor {sensor} from {side}: "
                                  f"throttle {level} while critical")
            errors.extend(await tb.compare_status(THERMAL_STATUS))
            self.logger.info(f"FILTER_SHIFT {shift}: THERMAL_STATE 0x{state:08x} after "
                             f"{samples} samples")
            tb.fast_path.check()
            tb.release.check()
        finish(self, tb, errors)


@test()
class InvalidAtCritical(ChbTest):
    """A code going invalid exactly at the critical threshold never releases critical."""

    async def body(self, tb):
        errors = []
        await program(tb, crit_level=6, hold=0, dwell=1)
        await tb.write("THERMAL_CRIT", (690 << 16) | 700)
        await tb.write("THERMAL_CTRL", (3 << 16) | 0)
        start_checkers(tb)
        tb.sensors.set_code(1, 700)
        await tb.cycles(24)
        if tb.ports.cluster_throttle(1) != [6] * 4:
            errors.append(f"critical not raised at the threshold: {tb.ports.cluster_throttle(1)}")

        for invalid in ((700, 0), (0, 1), (1023, 1)):
            tb.sensors.set_code(1, *invalid)
            await tb.cycles(64)
            if tb.ports.cluster_throttle(1) != [6] * 4:
                errors.append(f"critical released with invalid sample {invalid}")
            await compare_thermal_status(tb, errors)

            # Firmware clears the latch while the code is still invalid: it sets again
            await tb.write("SENSOR_INVALID", 1 << 1)
            await tb.cycles(8)
            await compare_thermal_status(tb, errors)
            await tb.cycles(40)

        # Valid and cool again, then cleared
        tb.sensors.set_code(1, 500)
        await tb.cycles(24)
        await tb.write("SENSOR_INVALID", 0xFF)
        await tb.cycles(8)
        await compare_thermal_status(tb, errors)
        await wait_idle(tb)
        value = await tb.read("SENSOR_INVALID")
        if value:
            errors.append(f"SENSOR_INVALID reads 0x{value:02x} after the clear")
        finish(self, tb, errors)


@test()
class ExtOutSources(ChbTest):
    """ext_throttle_out from critical and emergency, each selected alone and together."""

    async def body(self, tb):
        errors = []
        await program(tb, hold=0, dwell=1)
        await tb.write("THERMAL_CRIT", (690 << 16) | 700)
        start_checkers(tb)
        for select in (0x0, 0x1, 0x2, 0x3, 0xC, 0xF):
            await tb.write("THERMAL_CTRL", (select << 8) | (4 << 16) | 1)
            tb.cores.schedule_margin(tb.cycle + 3, 17, 2)
            tb.cores.schedule_margin(tb.cycle + 6, 17, 63)
            await tb.cycles(20)
            tb.sensors.set_code(3, 720)
            await tb.cycles(40)
            tb.sensors.set_code(3, 500)
            await tb.cycles(40)
            seen = any(value for _, value in tb.ports.ext_out_log)
            if select & 0x3 and not seen:
                errors.append(f"select 0x{select:x}: ext_throttle_out never rose")
            tb.ports.ext_out_log.clear()
            await wait_idle(tb)
        finish(self, tb, errors)


# ============================================================================
# Random traffic
# ============================================================================
@test()
class FastPathRandom(ChbTest):
    """Random codes, sensors, external pin and settings, checked every cycle."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_FAST_PATH_RANDOM)
        await program(tb, hold=2, dwell=2, slot_len=2)
        await tb.write("THERMAL_HOT", (560 << 16) | 580)
        await tb.write("THERMAL_CRIT", (640 << 16) | 660)
        await tb.write("THERMAL_CTRL", (3 << 16) | (0x3 << 8) | (1 << 4) | 1)
        start_checkers(tb)
        for _ in range(300):
            choice = rng.random()
            if choice < 0.5:
                core = rng.randrange(NUM_CORES)
                tb.cores.set_margin(core, rng.choice([rng.randrange(64), 63, 63, EMERG_THRESHOLD,
                                                      WARN_THRESHOLD, WARN_THRESHOLD + 1]))
            elif choice < 0.7:
                sensor = rng.randrange(NUM_SENSORS)
                tb.sensors.set_code(sensor, rng.randrange(520, 700), int(rng.random() > 0.1))
            elif choice < 0.8:
                tb.sensors.set_ext_throttle(rng.randrange(2))
            elif choice < 0.9:
                register = rng.choice(["MARGIN_DEBOUNCE", "DROOP_LEVEL", "DROOP_TIMING", "DROOP_SLOT",
                                       "MARGIN_THRESHOLD"])
                if register == "MARGIN_THRESHOLD":
                    register += str(rng.randrange(NUM_CLUSTERS))
                value = {
                    "MARGIN_DEBOUNCE": rng.randrange(0, 8),
                    "DROOP_LEVEL": rng.getrandbits(11) & 0x777,
                    "DROOP_TIMING": (rng.randrange(0, 4) << 16) | rng.randrange(0, 4),
                    "DROOP_SLOT": rng.randrange(0, 4),
                }.get(register, (rng.randrange(4, 16) << 8) | rng.randrange(20, 40))
                await tb.write(register, value)
            elif choice < 0.95:
                await tb.write("SENSOR_INVALID", rng.getrandbits(8))
            else:
                errors.extend(await tb.compare_status(DROOP_STATUS + THERMAL_STATUS))
            await tb.cycles(rng.randrange(1, 40))
        tb.cores.set_all_margin(63)
        tb.sensors.set_all(500)
        tb.sensors.set_ext_throttle(0)
        await tb.write("SENSOR_INVALID", 0xFF)
        await wait_idle(tb, limit=6000)
        self.logger.info(f"{tb.release.steps} release steps, {len(tb.fast_path.model.events)} droop events")
        finish(self, tb, errors)
