# ============================================================================
# test_spec_fast.py : fast-path and register rules at the top level
# ============================================================================

import json
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, Timer

from model.fast_path import THERMAL_FRACTION
from model.regs import (ADDRESS_SPACE, IRQ_DROOP_END, IRQ_EMERGENCY, IRQ_LIMIT_EXCEEDED,
                        IRQ_SENSOR_INVALID)
from power_bench import cluster_activity, loop_settings, start_plant
from tb import NEVER, NUM_CLUSTERS, NUM_CORES, ChbTest, test

CASES = Path(__file__).resolve().parent / "cases"

SEED_LIMIT_PLANT = 0x5EED_0A01

EMERG_THRESHOLD  = 10
WARN_THRESHOLD   = 30
IDLE_CODE        = 63
EMERGENCY_LEVEL  = 7
SENSORS_PER_SCAN = 8
TIMESTAMP_MASK   = (1 << 23) - 1
FULL_RANGE_LOW   = 1
FULL_RANGE_HIGH  = 1022
PLANT_ACTIVITY   = 0.8
LOW_LIMIT_W      = 1.0

# Valid samples until a full-range step is reached, per FILTER_SHIFT
FULL_RANGE_SAMPLES = [1, 17, 39, 78, 149, 281, 521, 958]

# Reset is asserted this long after a rising edge and the outputs are sampled
# this long after it, both well before the next edge
RESET_EDGE_OFFSET_PS = 700
RESET_SETTLE_PS      = 200

MARGIN_STATE_ADDR   = 0x600
LAST_EVENT_ADDR     = 0x620
THERMAL_TEMP_ADDR   = 0x680
THERMAL_STATE_ADDR  = 0x6A0
SENSOR_INVALID_ADDR = 0x6A4

EXT_ACTIVE_BIT   = 24
HOT_RISE_BIT     = 25
CRIT_RISE_BIT    = 26
INVALID_RISE_BIT = 27

EXT_OUT_CRIT  = 0x1
EXT_OUT_EMERG = 0x2
EXT_OUT_LIMIT = 0x4
EXT_OUT_FAULT = 0x8


# ============================================================================
# Helpers
# ============================================================================
async def program(tb, clusters=range(NUM_CLUSTERS), emerg=EMERG_THRESHOLD, warn=WARN_THRESHOLD,
                  debounce=1, warn_level=0, crit_level=0, ext_level=0, hold=0, dwell=1,
                  slot_len=1):
    for cluster in clusters:
        await tb.write(f"MARGIN_THRESHOLD{cluster}", (emerg << 8) | warn)
    await tb.write("MARGIN_DEBOUNCE", debounce)
    await tb.write("DROOP_LEVEL", (ext_level << 8) | (crit_level << 4) | warn_level)
    await tb.write("DROOP_TIMING", (dwell << 16) | hold)
    await tb.write("DROOP_SLOT", slot_len)


def thermal_ctrl(filter_shift=3, ext_in_enable=0, ext_out_select=0, invalid_limit=4):
    return (invalid_limit << 16) | (ext_out_select << 8) | (ext_in_enable << 4) | filter_shift


def start_checkers(tb):
    tb.fast_path.start()
    tb.release.start()
    tb.irq.start()


def report(test, errors):
    for line in errors[:30]:
        test.logger.error(line)
    assert not errors, f"{len(errors)} mismatches against the specification"


def finish(test, tb, errors):
    tb.fast_path.check()
    tb.release.check()
    tb.irq.check()
    report(test, errors)


def local(tb, cycle):
    """Cycle counted from the first cycle out of reset."""
    return cycle - tb.clock.release_cycle


def next_phase(tb, cycle, phase, period=SENSORS_PER_SCAN):
    """First cycle at or after `cycle` whose local count is `phase` modulo `period`."""
    return cycle + (phase - local(tb, cycle)) % period


def cluster_levels(tb, cluster, since):
    """(cycle, level) of every throttle change of the cluster after `since`."""
    result = []
    for cycle, codes in tb.ports.throttle_log:
        if cycle > since:
            level = codes[cluster * 4]
            if not result or result[-1][1] != level:
                result.append((cycle, level))
    return result


def level_at(tb, cluster, cycle):
    level = 0
    for when, codes in tb.ports.throttle_log:
        if when > cycle:
            break
        level = codes[cluster * 4]
    return level


def falls(tb, cluster, since):
    """Cycles in which the level of the cluster is seen one lower than before."""
    changes = cluster_levels(tb, cluster, since)
    previous = level_at(tb, cluster, since)
    found = []
    for cycle, level in changes:
        if level < previous:
            found.append(cycle)
        previous = level
    return found


def first_rise(tb, cluster, since, level):
    for cycle, seen in cluster_levels(tb, cluster, since):
        if seen == level:
            return cycle
    return None


def stretch_changes(tb, cluster, since):
    result = []
    previous = None
    for cycle, word in tb.ports.stretch_log:
        bit = word >> cluster & 1
        if cycle > since and bit != previous:
            result.append((cycle, bit))
        previous = bit
    return result


async def wait_idle(tb, limit=4000):
    for _ in range(limit):
        if not tb.ports.throttle_word and not tb.ports.stretch:
            return
        await tb.cycles(1)
    raise AssertionError("fast path did not return to idle")


async def read_in(tb, address, setup):
    """Read with its setup phase in `setup`. Returns the register contents of that cycle."""
    data, error = await tb.apb.read_accepted_in(setup + 1, address)
    assert not error, f"PSLVERR reading 0x{address:03x}"
    return data


def model_word(tb, name, setup):
    return tb.fast_path.words(tb.fast_path.status_at(setup))[name]


async def expect_in(tb, errors, name, address, setup, expected, what):
    """Read `name` with its setup in `setup` and compare with the rule and the model."""
    value = await read_in(tb, address, setup)
    modeled = model_word(tb, name, setup)
    if value != expected:
        errors.append(f"{what}: {name} in cycle {setup} read 0x{value:08x}, "
                      f"expected 0x{expected:08x}")
    if modeled != expected:
        errors.append(f"{what}: model has {name} 0x{modeled:08x} in cycle {setup}, rule gives "
                      f"0x{expected:08x}")
    return value


def pulse_margin(tb, core, drive, codes):
    """Drive `codes` on `core` from cycle `drive`, one per cycle, then the idle code."""
    for offset, code in enumerate(codes):
        tb.cores.schedule_margin(drive + offset, core, code)
    tb.cores.schedule_margin(drive + len(codes), core, IDLE_CODE)


# ============================================================================
# Reset settings
# ============================================================================
@test()
class ResetThresholdsAtCodeZero(ChbTest):
    """Reset thresholds of 0 flag only code 0, and code 1022 meets both thermal thresholds."""

    async def body(self, tb):
        errors = []
        tb.sensors.set_code(2, FULL_RANGE_HIGH)
        tb.sensors.set_code(3, FULL_RANGE_HIGH - 1)
        await tb.reset()
        start_checkers(tb)

        # Code 1 is above every reset threshold
        drive = tb.cycle + 3
        pulse_margin(tb, 5, drive, [1] * 4)
        await tb.until(drive + 10)
        if cluster_levels(tb, 1, drive):
            errors.append(f"code 1 at reset thresholds moved cluster 1: "
                          f"{cluster_levels(tb, 1, drive)}")

        # Code 0 meets the emergency threshold 0
        drive = tb.cycle + 4
        pulse_margin(tb, 5, drive, [0])
        await expect_in(tb, errors, "MARGIN_STATE", MARGIN_STATE_ADDR, drive + 1, 1 << (8 + 1),
                        "code 0 at reset thresholds")
        await tb.until(drive + 6)
        rise = first_rise(tb, 1, drive, EMERGENCY_LEVEL)
        stretch = stretch_changes(tb, 1, drive)
        if rise != drive + 2:
            errors.append(f"code 0 in cycle {drive}: level 7 from {rise}, expected {drive + 2}")
        if not stretch or stretch[0] != (drive + 2, 1):
            errors.append(f"code 0 in cycle {drive}: clock stretch {stretch[:1]}, expected "
                          f"high from {drive + 2}")

        # Thermal reset thresholds of 1022 are met by code 1022 only
        state = await tb.read("THERMAL_STATE")
        expected = (1 << 2) | (1 << (8 + 2))
        if state & 0xFFFF != expected:
            errors.append(f"THERMAL_STATE 0x{state:08x} with codes 1022 and 1021, expected hot "
                          f"and critical of sensor 2 only (0x{expected:04x})")
        for sensor in (2, 3):
            temperature = await tb.read(f"THERMAL_TEMP{sensor}")
            if temperature != tb.sensors.code[sensor]:
                errors.append(f"THERMAL_TEMP{sensor} {temperature}, code {tb.sensors.code[sensor]}")
        if tb.ports.cluster_throttle(2) != [0] * 4 or tb.ports.ext_out:
            errors.append(f"critical at CRIT_LEVEL 0 gave throttle {tb.ports.cluster_throttle(2)}, "
                          f"ext_out {tb.ports.ext_out}")
        finish(self, tb, errors)


@test()
class CodeHeldThroughReset(ChbTest):
    """Code 0 held through reset is an emergency from the second cycle out, with its IRQ edge."""

    async def body(self, tb):
        errors = []
        cluster = 1
        start_checkers(tb)
        tb.cores.set_margin(4 * cluster + 2, 0)
        tb.assert_reset()
        await tb.cycles(5)
        release = tb.clock.release()

        # Read set up in cycle 1, the first cycle whose input register holds the code
        value = await read_in(tb, MARGIN_STATE_ADDR, release + 1)
        if value != 1 << (8 + cluster):
            errors.append(f"MARGIN_STATE 0x{value:08x} in cycle 1, expected the emergency of "
                          f"cluster {cluster} only")
        await tb.until(release + 8)
        rise = first_rise(tb, cluster, release - 1, EMERGENCY_LEVEL)
        stretch = stretch_changes(tb, cluster, release - 1)
        if rise != release + 2 or stretch[:1] != [(release + 2, 1)]:
            errors.append(f"level 7 from {rise} and stretch {stretch[:1]}, expected both from "
                          f"cycle 2 ({release + 2})")
        status = await tb.read("IRQ_STATUS")
        if status & 0x3 != 1 << IRQ_EMERGENCY:
            errors.append(f"IRQ_STATUS 0x{status:04x}, expected EMERGENCY from the rise in cycle 1 "
                          "and no DROOP_END")
        tb.cores.set_margin(4 * cluster + 2, IDLE_CODE)
        await tb.cycles(4)
        value = await tb.read(f"MARGIN_LAST_EVENT{cluster}")
        if value != 0:
            errors.append(f"MARGIN_LAST_EVENT{cluster} 0x{value:08x}, expected start 0 and "
                          "minimum 0")
        count = await tb.read(f"DROOP_COUNT{cluster}")
        if count != 1:
            errors.append(f"DROOP_COUNT{cluster} {count} after the event, expected 1")
        finish(self, tb, errors)


# ============================================================================
# Margin aggregator
# ============================================================================
@test()
class EmergencyWithoutWarning(ChbTest):
    """The two comparisons are independent, and a 6-bit threshold of 63 meets the idle code."""

    async def body(self, tb):
        errors = []
        await program(tb, warn_level=5, hold=0, dwell=1)
        await tb.write("MARGIN_THRESHOLD3", (40 << 8) | 10)
        start_checkers(tb)

        # Code between the thresholds: emergency only
        for code, expected in ((20, 1 << (8 + 3)), (8, (1 << 3) | (1 << (8 + 3)))):
            drive = tb.cycle + 4
            pulse_margin(tb, 13, drive, [code] * 8)
            await expect_in(tb, errors, "MARGIN_STATE", MARGIN_STATE_ADDR, drive + 6, expected,
                            f"code {code} with EMERG 40 and WARN 10")
            await tb.cycles(10)
            await wait_idle(tb)

        # EMERG 63 puts the idle code of cluster 6 in emergency
        access = tb.cycle + 4
        await tb.apb.write_accepted_in(access, 0x120 + 4 * 6, 63 << 8)
        tb.regs.apb_write(0x120 + 4 * 6, 63 << 8, 0xF, access)
        await tb.cycles(6)
        rise = first_rise(tb, 6, access, EMERGENCY_LEVEL)
        if rise != access + 3:
            errors.append(f"EMERG 63 written in cycle {access}: level 7 from {rise}, "
                          f"expected {access + 3}")

        # WARN 63 gives the idle code of cluster 0 a warning
        await tb.write("MARGIN_THRESHOLD0", 63)
        await tb.cycles(8)
        if tb.ports.cluster_throttle(0) != [5] * 4:
            errors.append(f"WARN 63: cluster 0 at {tb.ports.cluster_throttle(0)}, expected 5")
        await tb.write("MARGIN_THRESHOLD0", 0)
        await tb.write("MARGIN_THRESHOLD6", 0)
        await wait_idle(tb)
        finish(self, tb, errors)


@test()
class DebounceLongAndZero(ChbTest):
    """DEBOUNCE 255 and 0 (acting as 1): rise after N raw cycles, fall after N clean cycles."""

    async def body(self, tb):
        errors = []
        core, cluster = 9, 2
        await program(tb, warn_level=3, hold=0, dwell=1)
        start_checkers(tb)
        for debounce in (255, 0):
            await tb.write("MARGIN_DEBOUNCE", debounce)
            length = max(debounce, 1)

            # Runs one short and exactly N long
            for run in (length - 1, length):
                if not run:
                    continue
                drive = tb.cycle + 4
                pulse_margin(tb, core, drive, [25] * run)
                await tb.until(drive + run + length + 6)
                rise = first_rise(tb, cluster, drive, 3)
                expected = drive + length + 2 if run >= length else None
                if rise != expected:
                    errors.append(f"DEBOUNCE {debounce}, run {run}: warning level from {rise}, "
                                  f"expected {expected}")
                await wait_idle(tb)

            # The debounced warning falls in the cycle after the N-th clean cycle
            for offset, expected in ((0, 1 << cluster), (1, 1 << (16 + cluster))):
                run = length + 2
                drive = tb.cycle + 4
                pulse_margin(tb, core, drive, [25] * run)
                await expect_in(tb, errors, "MARGIN_STATE", MARGIN_STATE_ADDR,
                                drive + run + length + offset, expected,
                                f"DEBOUNCE {debounce}, {length + offset} clean cycles")
                await wait_idle(tb)
        finish(self, tb, errors)


@test()
class DroopEventStatus(ChbTest):
    """MARGIN_STATE and MARGIN_LAST_EVENT in every cycle around an event."""

    async def body(self, tb):
        errors = []
        core, cluster = 5, 1
        await program(tb, emerg=EMERG_THRESHOLD, warn=0, debounce=3)
        start_checkers(tb)
        previous = 0
        events = 0

        # Emergency event: start in drive + 1, minimum 2 from drive + 3, end in drive + 3
        for offset in range(5):
            for name, address in (("MARGIN_STATE", MARGIN_STATE_ADDR),
                                  ("MARGIN_LAST_EVENT1", LAST_EVENT_ADDR + 4 * cluster)):
                drive = tb.cycle + 6
                pulse_margin(tb, core, drive, [4, 2])
                start = (local(tb, drive + 1) >> 3) & TIMESTAMP_MASK
                setup = drive + offset
                if name == "MARGIN_STATE":
                    expected = {1: 1 << (8 + cluster), 2: 1 << (8 + cluster),
                                3: 1 << (16 + cluster)}.get(offset, 0)
                else:
                    expected = {0: previous, 1: previous, 2: (start << 6) | 4}.get(
                        offset, (start << 6) | 2)
                await expect_in(tb, errors, name, address, setup, expected,
                                f"emergency event, cycle drive + {offset}")
                previous = (start << 6) | 2
                events += 1
                await tb.cycles(8)

        # Warning event held by the debounced warning until drive + 9
        await tb.write(f"MARGIN_THRESHOLD{cluster}", (EMERG_THRESHOLD << 8) | WARN_THRESHOLD)
        for offset, expected in ((8, 1 << cluster), (9, 1 << (16 + cluster)), (10, 0)):
            drive = tb.cycle + 6
            pulse_margin(tb, core, drive, [20] * 5)
            await expect_in(tb, errors, "MARGIN_STATE", MARGIN_STATE_ADDR, drive + offset, expected,
                            f"warning event of 5 cycles at DEBOUNCE 3, cycle drive + {offset}")
            events += 1
            await tb.cycles(12)
        count = await tb.read(f"DROOP_COUNT{cluster}")
        if count != events:
            errors.append(f"DROOP_COUNT{cluster} {count}, expected {events}")
        finish(self, tb, errors)


@test()
class DebounceChangedInRun(ChbTest):
    """The DEBOUNCE of the cycle before a run sets that run, and a change waits for the next."""

    async def body(self, tb):
        errors = []
        core, cluster, slow, fast = 9, 2, 6, 2
        await program(tb, debounce=slow, warn_level=3, hold=0, dwell=1)
        start_checkers(tb)

        # Written in the cycle before the run, in its first cycle and inside it. The last two
        # runs also read the fall, which counts the new value from the end of the run.
        trials = [(-1, fast, None), (0, slow, None), (2, slow, (20 + fast, 1 << cluster)),
                  (2, slow, (21 + fast, 1 << (16 + cluster)))]
        for offset, length, fall in trials:
            await tb.write("MARGIN_DEBOUNCE", slow)
            drive = tb.cycle + 6
            pulse_margin(tb, core, drive, [25] * 20)
            await tb.apb.write_accepted_in(drive + offset, 0x100, fast)
            tb.regs.apb_write(0x100, fast, 0xF, drive + offset)
            await tb.until(drive + 16)
            rise = first_rise(tb, cluster, drive, 3)
            if rise != drive + length + 2:
                errors.append(f"DEBOUNCE {fast} written in cycle drive {offset:+d}: warning level "
                              f"from drive + {rise - drive if rise else None}, expected "
                              f"drive + {length + 2}")
            if fall is not None:
                await expect_in(tb, errors, "MARGIN_STATE", MARGIN_STATE_ADDR, drive + fall[0],
                                fall[1], f"fall after DEBOUNCE {fast} written inside the run")
            await tb.cycles(30)
            await wait_idle(tb)
        finish(self, tb, errors)


@test()
class EventContinuesInTail(ChbTest):
    """A raw warning inside the debounced tail continues the event and can lower its minimum."""

    async def body(self, tb):
        errors = []
        core, cluster = 14, 3
        await program(tb, debounce=3)
        start_checkers(tb)
        drive = tb.cycle + 6
        pulse_margin(tb, core, drive, [20] * 5 + [IDLE_CODE] * 2 + [15] * 2)
        start = (local(tb, drive + 1) >> 3) & TIMESTAMP_MASK
        await expect_in(tb, errors, "MARGIN_STATE", MARGIN_STATE_ADDR, drive + 13,
                        1 << (16 + cluster), "end of an event with two bursts")
        await tb.cycles(4)
        value = await tb.read(f"MARGIN_LAST_EVENT{cluster}")
        count = await tb.read(f"DROOP_COUNT{cluster}")
        if (value, count) != ((start << 6) | 15, 1):
            errors.append(f"MARGIN_LAST_EVENT{cluster} 0x{value:08x} and DROOP_COUNT{cluster} "
                          f"{count}, expected 0x{(start << 6) | 15:08x} and one event")
        finish(self, tb, errors)


@test()
class EmergencyEdgePerCluster(ChbTest):
    """The EMERGENCY interrupt takes the rise of each cluster, also with another in emergency."""

    async def body(self, tb):
        errors = []
        await program(tb, hold=0, dwell=1)
        await tb.write("IRQ_ENABLE", 1 << IRQ_EMERGENCY)
        start_checkers(tb)
        tb.cores.set_margin(0, 3)
        await tb.cycles(8)
        await tb.write("IRQ_STATUS", 1 << IRQ_EMERGENCY)
        await tb.cycles(8)
        value = await tb.read("IRQ_STATUS")
        if value >> IRQ_EMERGENCY & 1 or tb.ports.irq:
            errors.append(f"IRQ_STATUS 0x{value:04x}, irq {tb.ports.irq} with cluster 0 still "
                          "in emergency")

        drive = tb.cycle + 4
        pulse_margin(tb, 21, drive, [3])
        await tb.until(drive + 6)
        rises = [cycle for cycle, level in tb.ports.irq_log if level and cycle > drive]
        if rises[:1] != [drive + 3]:
            errors.append(f"emergency of cluster 5 from cycle {drive + 1}: irq from {rises[:1]}, "
                          f"expected {drive + 3}")
        tb.cores.set_margin(0, IDLE_CODE)
        await wait_idle(tb)
        finish(self, tb, errors)


# ============================================================================
# Droop sequencer
# ============================================================================
@test()
class ReleaseSlotsFromReset(ChbTest):
    """Slot 0 starts in the first cycle out of reset: at SLOT_LEN 8 cluster 5 steps at 40 mod 64."""

    async def body(self, tb):
        errors = []
        cluster = 5
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)
        await tb.write("DROOP_TIMING", (1 << 16) | 0)
        start_checkers(tb)
        drive = tb.cycle + 5
        pulse_margin(tb, 4 * cluster, drive, [3])
        restart = drive + 1
        first_visit = next_phase(tb, restart + 1, 8 * cluster, 64)
        expected = [first_visit + 1 + 64 * step for step in range(EMERGENCY_LEVEL)]
        await tb.until(expected[-1] + 4)
        seen = falls(tb, cluster, drive)
        if seen != expected:
            errors.append(f"steps of cluster {cluster} in {seen}, expected {expected}")
        finish(self, tb, errors)


@test()
class HoldWrittenBeforeFirstVisit(ChbTest):
    """HOLD written between the restart and visit 1 is the one used, and DWELL 0 acts as 1."""

    async def body(self, tb):
        errors = []
        cluster, round_cycles = 3, 64
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)
        await tb.write("DROOP_TIMING", (0 << 16) | 5)
        start_checkers(tb)

        # SLOT_LEN 8 since reset: cluster 3 is visited at 24 mod 64
        visit = next_phase(tb, tb.cycle + 6, 8 * cluster, round_cycles)
        pulse_margin(tb, 4 * cluster, visit, [3])
        restart = visit + 1
        access = restart + 10
        await tb.apb.write_accepted_in(access, 0x144, (0 << 16) | 1)
        tb.regs.apb_write(0x144, (0 << 16) | 1, 0xF, access)
        expected = [visit + 2 * round_cycles + 1 + round_cycles * step
                    for step in range(EMERGENCY_LEVEL)]
        await tb.until(expected[-1] + 4)
        seen = falls(tb, cluster, visit)
        if seen != expected:
            errors.append(f"steps in {seen}, expected {expected} from HOLD 1 read at visit 1 "
                          "and DWELL 0")
        finish(self, tb, errors)


@test()
class SlotShrinkExact(ChbTest):
    """SLOT_LEN 3 written after ten cycles of a 20-cycle slot ends that slot at once."""

    async def body(self, tb):
        errors = []
        cluster = 2
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)
        await tb.write("DROOP_TIMING", (1 << 16) | 0)
        start_checkers(tb)
        release = tb.clock.release_cycle

        # Slots of 8 until local cycle 63, slot 0 of 20 from 64 and slot 1 from 84
        await tb.apb.write_accepted_in(release + 63, 0x148, 20)
        tb.regs.apb_write(0x148, 20, 0xF, release + 63)
        pulse_margin(tb, 4 * cluster, release + 78, [3])

        # Length 3 present from 94, the eleventh cycle of slot 1: slot 2 starts in 95
        await tb.apb.write_accepted_in(release + 93, 0x148, 3)
        tb.regs.apb_write(0x148, 3, 0xF, release + 93)
        expected = [release + 96 + 24 * step for step in range(EMERGENCY_LEVEL)]
        await tb.until(expected[-1] + 4)
        seen = falls(tb, cluster, release + 78)
        if seen != expected:
            errors.append(f"steps of cluster {cluster} in local cycles "
                          f"{[local(tb, cycle) for cycle in seen]}, expected "
                          f"{[local(tb, cycle) for cycle in expected]}")
        finish(self, tb, errors)


@test()
class RestartOnVisit(ChbTest):
    """A visit in the restart cycle is not counted, so HOLD 0 steps at the next visit."""

    async def body(self, tb):
        errors = []
        cluster, round_cycles = 6, 64
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)
        await tb.write("DROOP_TIMING", (1 << 16) | 0)
        start_checkers(tb)
        visit = next_phase(tb, tb.cycle + 6, 8 * cluster, round_cycles)
        pulse_margin(tb, 4 * cluster + 1, visit - 1, [3])
        expected = [visit + round_cycles + 1 + round_cycles * step
                    for step in range(EMERGENCY_LEVEL)]
        await tb.until(expected[-1] + 4)
        seen = falls(tb, cluster, visit)
        if seen != expected:
            errors.append(f"restart in the visit of cycle {visit}: steps in {seen}, "
                          f"expected {expected}")
        finish(self, tb, errors)


@test()
class HoldDwellUpperBits(ChbTest):
    """HOLD 256, DWELL 257 and SLOT_LEN 129 use their upper bits."""

    async def body(self, tb):
        errors = []
        hold, dwell = 256, 257
        await program(tb, hold=hold, dwell=dwell, slot_len=1)
        start_checkers(tb)
        period = 8

        # Two steps after an emergency on cluster 2
        drive = tb.cycle + 4
        pulse_margin(tb, 8, drive, [3])
        restart = drive + 1
        await tb.until(restart + (hold + 1) * period + dwell * period + 8)
        seen = falls(tb, 2, drive)
        if len(seen) < 2:
            errors.append(f"HOLD {hold}, DWELL {dwell}: steps {seen}")
        else:
            wait = seen[0] - 1 - restart
            if not hold * period + 1 <= wait <= (hold + 1) * period:
                errors.append(f"HOLD {hold}: first step {wait} cycles after the restart, expected "
                              f"{hold * period + 1} to {(hold + 1) * period}")
            if seen[1] - seen[0] != dwell * period:
                errors.append(f"DWELL {dwell}: steps {seen[1] - seen[0]} cycles apart, "
                              f"expected {dwell * period}")
        await tb.write("DROOP_TIMING", (1 << 16) | 0)
        pulse_margin(tb, 8, tb.cycle + 3, [3])
        await tb.cycles(6)
        await wait_idle(tb)

        # SLOT_LEN 129 spaces the visits of a cluster 1,032 cycles apart
        slot_len = 129
        await tb.write("DROOP_SLOT", slot_len)
        drive = tb.cycle + 4
        pulse_margin(tb, 28, drive, [3])
        restart = drive + 1
        await tb.until(restart + 2 * 8 * slot_len + 8)
        seen = falls(tb, 7, drive)
        if len(seen) < 2:
            errors.append(f"SLOT_LEN {slot_len}: steps {seen}")
        else:
            if not 1 <= seen[0] - 1 - restart <= 8 * slot_len:
                errors.append(f"SLOT_LEN {slot_len}: first step {seen[0] - 1 - restart} cycles "
                              "after the restart")
            if seen[1] - seen[0] != 8 * slot_len:
                errors.append(f"SLOT_LEN {slot_len}: steps {seen[1] - seen[0]} cycles apart, "
                              f"expected {8 * slot_len}")
        await tb.write("DROOP_SLOT", 1)
        await wait_idle(tb)
        finish(self, tb, errors)


@test()
class HoldReadAtFirstVisit(ChbTest):
    """HOLD is read at visit 1 and DWELL at every step, so later writes wait for their turn."""

    async def body(self, tb):
        errors = []
        period = 8
        await program(tb, hold=6, dwell=4, slot_len=1)
        start_checkers(tb)
        drive = tb.cycle + 4
        pulse_margin(tb, 16, drive, [3])
        restart = drive + 1

        # HOLD written after visit 1
        await tb.until(restart + 20)
        await tb.write("DROOP_TIMING", (4 << 16) | 1)
        while not falls(tb, 4, drive):
            await tb.cycles(1)
        first = falls(tb, 4, drive)[0]
        if not 6 * period + 1 <= first - 1 - restart <= 7 * period:
            errors.append(f"first step {first - 1 - restart} cycles after the restart, expected "
                          f"{6 * period + 1} to {7 * period} from the HOLD of visit 1")

        # DWELL written between steps
        await tb.until(first + 10)
        await tb.write("DROOP_TIMING", (2 << 16) | 1)
        await wait_idle(tb)
        seen = falls(tb, 4, drive)
        gaps = [after - before for before, after in zip(seen, seen[1:])]
        expected = [4 * period] + [2 * period] * (EMERGENCY_LEVEL - 2)
        if gaps != expected:
            errors.append(f"steps {gaps} cycles apart, expected {expected}")
        finish(self, tb, errors)


@test()
class LevelEqualRestartsHold(ChbTest):
    """A request equal to the level stops the release, and clock stretch falls with 7 to 6."""

    async def body(self, tb):
        errors = []
        core, cluster, period = 6, 1, 8
        await program(tb, warn_level=4, hold=1, dwell=1, slot_len=1)
        start_checkers(tb)
        drive = tb.cycle + 4
        warning_cycles = 300
        pulse_margin(tb, core, drive, [5] * 3 + [20] * warning_cycles)
        end = drive + 3 + warning_cycles
        await tb.until(end)
        levels = cluster_levels(tb, cluster, drive)
        if [level for _, level in levels] != [7, 6, 5, 4]:
            errors.append(f"levels during the warning {levels}, expected 7, 6, 5, 4 and a hold "
                          "at 4")
        seven_to_six = next((cycle for cycle, level in levels if level == 6), None)
        stretch = stretch_changes(tb, cluster, drive)
        if [bit for _, bit in stretch] != [1, 0] or stretch[1][0] != seven_to_six:
            errors.append(f"clock stretch {stretch}, expected low in cycle {seven_to_six} "
                          "with level 6")

        # The last restart is the last cycle of the debounced warning, in end + 1
        await wait_idle(tb)
        after = falls(tb, cluster, end)
        if not after or not period + 1 <= after[0] - 1 - (end + 1) <= 2 * period:
            errors.append(f"first step after the warning in {after[:1]}, expected "
                          f"{period + 1} to {2 * period} cycles after cycle {end + 1}")
        finish(self, tb, errors)


@test()
class StretchOnlyFromEmergency(ChbTest):
    """Level 7 from the external pin gives no stretch, and keeps an emergency's stretch."""

    async def body(self, tb):
        errors = []
        await program(tb, ext_level=7, hold=1, dwell=1, slot_len=1)
        await tb.write("THERMAL_CTRL", thermal_ctrl(ext_in_enable=1))
        start_checkers(tb)
        since = tb.cycle
        tb.sensors.set_ext_throttle(1)
        await tb.cycles(40)
        if tb.ports.throttle != [EMERGENCY_LEVEL] * NUM_CORES or tb.ports.stretch_log:
            errors.append(f"external level 7: throttle {tb.ports.throttle[::4]}, stretch log "
                          f"{tb.ports.stretch_log[:4]}")

        # Emergency under the external level 7
        drive = tb.cycle + 3
        pulse_margin(tb, 12, drive, [3])
        await tb.cycles(150)
        if tb.ports.stretch != 1 << 3:
            errors.append(f"stretch 0x{tb.ports.stretch:02x} while the pin holds level 7, "
                          "expected cluster 3 only")
        released = tb.cycle
        tb.sensors.set_ext_throttle(0)
        await wait_idle(tb)
        seven_to_six = next((cycle for cycle, level in cluster_levels(tb, 3, released)
                             if level == 6), None)
        stretch = stretch_changes(tb, 3, since)
        if stretch != [(drive + 2, 1), (seven_to_six, 0)]:
            errors.append(f"cluster 3 stretch {stretch}, expected high from {drive + 2} and low "
                          f"from {seven_to_six}")
        finish(self, tb, errors)


@test()
class LevelSettingTakesEffect(ChbTest):
    """A higher WARN_LEVEL, CRIT_LEVEL or EXT_LEVEL under its source applies one cycle later."""

    async def body(self, tb):
        errors = []
        await program(tb, debounce=1, warn_level=2, crit_level=2, ext_level=2, hold=0, dwell=1)
        await tb.write("THERMAL_CRIT", (690 << 16) | 700)
        await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=0, ext_in_enable=1))
        start_checkers(tb)
        cases = [("WARN_LEVEL", 0, 0), ("CRIT_LEVEL", 4, 5), ("EXT_LEVEL", 8, 0)]
        for name, shift, cluster in cases:
            if name == "WARN_LEVEL":
                tb.cores.set_margin(0, 20)
            elif name == "CRIT_LEVEL":
                tb.sensors.set_code(cluster, 720)
            else:
                tb.sensors.set_ext_throttle(1)
            await tb.cycles(24)
            word = (2 << 8) | (2 << 4) | 2
            word = (word & ~(0x7 << shift)) | (6 << shift)
            access = tb.cycle + 4
            await tb.apb.write_accepted_in(access, 0x140, word)
            tb.regs.apb_write(0x140, word, 0xF, access)
            await tb.cycles(4)
            rise = first_rise(tb, cluster, access, 6)
            if rise != access + 2:
                errors.append(f"{name} 6 written in cycle {access} under its source: level 6 from "
                              f"{rise}, expected {access + 2}")
            tb.cores.set_margin(0, IDLE_CODE)
            tb.sensors.set_code(cluster, 300)
            tb.sensors.set_ext_throttle(0)
            await tb.write("DROOP_LEVEL", (2 << 8) | (2 << 4) | 2)
            await tb.cycles(24)
            await wait_idle(tb)
        finish(self, tb, errors)


# ============================================================================
# External pins
# ============================================================================
@test()
class ExtPinEnableAndLatency(ChbTest):
    """The pin is ignored until EXT_IN_ENABLE, and reaches the throttle through two flops."""

    async def body(self, tb):
        errors = []
        level = 5
        await program(tb, ext_level=level, hold=0, dwell=1, slot_len=1)
        start_checkers(tb)
        tb.sensors.set_ext_throttle(1)
        await tb.cycles(30)
        state = await tb.read("THERMAL_STATE")
        if tb.ports.throttle_word or state >> EXT_ACTIVE_BIT & 1:
            errors.append(f"pin high with EXT_IN_ENABLE 0: throttle {tb.ports.throttle[::4]}, "
                          f"THERMAL_STATE 0x{state:08x}")

        # Enable written while the pin is high
        access = tb.cycle + 4
        word = thermal_ctrl(ext_in_enable=1)
        await tb.apb.write_accepted_in(access, 0x180, word)
        tb.regs.apb_write(0x180, word, 0xF, access)
        await tb.cycles(6)
        rise = first_rise(tb, 0, access, level)
        if rise != access + 3:
            errors.append(f"EXT_IN_ENABLE written in cycle {access}: level from {rise}, "
                          f"expected {access + 3}")

        # Pin low, then ext_active falls two or three cycles after the synchronizer sees it
        for setup_offset, expected in ((2, 1), (4, 0)):
            change = tb.cycle + 4
            tb.sensors.at(change, lambda: tb.sensors.set_ext_throttle(0))
            value = await read_in(tb, THERMAL_STATE_ADDR, change + setup_offset)
            if value >> EXT_ACTIVE_BIT & 1 != expected:
                errors.append(f"pin low in cycle {change}: EXT_ACTIVE "
                              f"{value >> EXT_ACTIVE_BIT & 1} in cycle {change + setup_offset}, "
                              f"expected {expected}")
            await wait_idle(tb)
            tb.sensors.set_ext_throttle(1)
            await tb.cycles(10)

        # Pin high to throttle: two synchronizer flops, ext_active and the level register
        tb.sensors.set_ext_throttle(0)
        await tb.cycles(10)
        await wait_idle(tb)
        change = tb.cycle + 3
        tb.sensors.at(change, lambda: tb.sensors.set_ext_throttle(1))
        await tb.until(change + 8)
        rise = first_rise(tb, 0, change, level)
        if rise not in (change + 4, change + 5):
            errors.append(f"pin high in cycle {change}: level from {rise}, expected "
                          f"{change + 4} or {change + 5}")
        tb.sensors.set_ext_throttle(0)
        await wait_idle(tb)
        finish(self, tb, errors)


@test()
class ExtOutLimitSource(ChbTest):
    """EXT_OUT_LIMIT drives ext_throttle_out one cycle after a window goes over its limit."""

    async def body(self, tb):
        errors = []
        await tb.write("THERMAL_CTRL", thermal_ctrl(ext_out_select=EXT_OUT_LIMIT))
        await tb.write("IRQ_ENABLE", 1 << IRQ_LIMIT_EXCEEDED)
        activity = cluster_activity([PLANT_ACTIVITY] * NUM_CLUSTERS)
        settings = loop_settings(limit=(LOW_LIMIT_W, LOW_LIMIT_W))
        _, driver, _ = await start_plant(tb, activity, SEED_LIMIT_PLANT, settings)

        # DVFS ordering only, because the model cannot follow the limit targets
        tb.dvfs.start(compare_model=False)
        await tb.epochs(6)
        state = await tb.read("LIMIT_STATE")
        die = driver.results[tb.epoch() - 2]["die"]
        self.logger.info(f"plant die power {die:.1f} W against limits of {LOW_LIMIT_W} W, "
                         f"LIMIT_STATE 0x{state:08x}")
        if state & 0x3 != 0x3:
            errors.append(f"LIMIT_STATE 0x{state:08x} with {die:.1f} W over both limits")

        # ext_throttle_out rises with EXCEEDED_RISE, two cycles before irq
        outs = [cycle for cycle, value in tb.ports.ext_out_log if value]
        irqs = [cycle for cycle, value in tb.ports.irq_log if value]
        if not outs or not irqs or outs[0] != irqs[0] - 2:
            errors.append(f"ext_throttle_out from {outs[:1]}, irq from {irqs[:1]}, expected "
                          "ext_throttle_out two cycles ahead")

        # Select written while the limit is exceeded
        for select, expected in ((EXT_OUT_CRIT | EXT_OUT_EMERG | EXT_OUT_FAULT, 0),
                                 (EXT_OUT_LIMIT, 1), (0, 0), (0xF, 1)):
            access = tb.cycle + 4
            word = thermal_ctrl(ext_out_select=select)
            await tb.apb.write_accepted_in(access, 0x180, word)
            tb.regs.apb_write(0x180, word, 0xF, access)
            before = tb.ports.ext_out
            await tb.cycles(3)
            changes = [(cycle, value) for cycle, value in tb.ports.ext_out_log if cycle > access]
            wanted = [] if before == expected else [(access + 2, expected)]
            if changes != wanted:
                errors.append(f"EXT_OUT_SELECT 0x{select:x} written in cycle {access}: "
                              f"ext_throttle_out changes {changes}, expected {wanted}")
        finish(self, tb, errors)


# ============================================================================
# Thermal unit
# ============================================================================
@test()
class InvalidLimitWidth(ChbTest):
    """INVALID_LIMIT 0 acts as 1, 129 uses bit 7, and a valid sample restarts the count."""

    async def body(self, tb):
        errors = []
        sensor = 6
        await program(tb, crit_level=3, hold=0, dwell=1, slot_len=1)
        start_checkers(tb)
        for limit, pattern in ((0, [0]), (129, [0] * 128 + [1] + [0] * 129)):
            await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=0, invalid_limit=limit))
            start = next_phase(tb, tb.cycle + 4, sensor)
            for index, valid in enumerate(pattern):
                tb.sensors.at(start + 8 * index,
                              lambda valid=valid: tb.sensors.set_code(sensor, 300, valid))
            last = start + 8 * (len(pattern) - 1)
            await tb.until(last + 8)
            rise = first_rise(tb, sensor, start, 3)
            if rise != last + 3:
                errors.append(f"INVALID_LIMIT {limit}: critical level from {rise}, expected "
                              f"{last + 3} from the sample in {last}")
            value = await tb.read("SENSOR_INVALID")
            if value != 1 << sensor:
                errors.append(f"INVALID_LIMIT {limit}: SENSOR_INVALID 0x{value:02x}")
            tb.sensors.set_code(sensor, 300, 1)
            await tb.write("SENSOR_INVALID", 1 << sensor)
            await wait_idle(tb)
        finish(self, tb, errors)


@test()
class InvalidLimitLowered(ChbTest):
    """An invalid sample that brings the count above a lowered INVALID_LIMIT sets the latch."""

    async def body(self, tb):
        errors = []
        sensor = 6
        await program(tb, crit_level=3, hold=0, dwell=1)
        await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=0, invalid_limit=10))
        start_checkers(tb)
        first = next_phase(tb, tb.cycle + 4, sensor)
        tb.sensors.at(first, lambda: tb.sensors.set_code(sensor, 300, 0))

        # Lowered to 3 after the sixth invalid sample, so the seventh sets the latch
        access = first + 8 * 5 + 3
        word = thermal_ctrl(filter_shift=0, invalid_limit=3)
        await tb.apb.write_accepted_in(access, 0x180, word)
        tb.regs.apb_write(0x180, word, 0xF, access)
        seventh = first + 8 * 6
        await tb.until(seventh + 8)
        rise = first_rise(tb, sensor, first, 3)
        if rise != seventh + 3:
            errors.append(f"INVALID_LIMIT lowered from 10 to 3 after six invalid samples: critical "
                          f"level from {rise}, expected {seventh + 3} from the seventh sample")
        tb.sensors.set_code(sensor, 300, 1)
        await tb.write("SENSOR_INVALID", 1 << sensor)
        await wait_idle(tb)
        finish(self, tb, errors)


@test()
class FirstValidSampleLoads(ChbTest):
    """An invalid sensor reads 0 with a working latch, and one valid sample loads the filter."""

    async def body(self, tb):
        errors = []
        tb.sensors.set_code(4, 650, 0)
        tb.sensors.set_code(5, 0, 1)
        await tb.reset()
        await program(tb, crit_level=2, hold=0, dwell=1, slot_len=1)
        await tb.write("THERMAL_HOT", (590 << 16) | 600)
        await tb.write("THERMAL_CRIT", (890 << 16) | 900)
        await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=7, ext_out_select=EXT_OUT_CRIT))
        start_checkers(tb)
        await tb.cycles(60)
        if not tb.ports.ext_out:
            errors.append("ext_throttle_out low with EXT_OUT_CRIT and two invalid latches set")

        state = await tb.read("THERMAL_STATE")
        expected = (0x30 << 8) | (0x30 << 16)
        if state & 0xFFFFFF != expected:
            errors.append(f"invalid sensors 4 and 5: THERMAL_STATE 0x{state:08x}, expected "
                          f"critical and invalid only (0x{expected:06x})")
        for sensor in (4, 5):
            temperature = await tb.read(f"THERMAL_TEMP{sensor}")
            if temperature:
                errors.append(f"THERMAL_TEMP{sensor} {temperature} before a valid sample")
            if tb.ports.cluster_throttle(sensor) != [2] * 4:
                errors.append(f"invalid latch of sensor {sensor}: throttle "
                              f"{tb.ports.cluster_throttle(sensor)}")

        # First valid sample in cycle sample, seen from sample + 2 at FILTER_SHIFT 7
        sample = next_phase(tb, tb.cycle + 4, 4)
        tb.sensors.at(sample, lambda: tb.sensors.set_code(4, 650, 1))
        before = await read_in(tb, THERMAL_TEMP_ADDR + 4 * 4, sample + 1)
        after = await read_in(tb, THERMAL_TEMP_ADDR + 4 * 4, sample + 3)
        if (before, after) != (0, 650):
            errors.append(f"first valid sample in cycle {sample}: THERMAL_TEMP4 {before} in "
                          f"{sample + 1} and {after} in {sample + 3}, expected 0 and 650")
        state = await tb.read("THERMAL_STATE")
        if not state & 1 << 4 or not state & 1 << (16 + 4):
            errors.append(f"after the first valid sample: THERMAL_STATE 0x{state:08x}, expected "
                          "hot set and the invalid latch kept")

        # The latch holds until firmware clears it
        await tb.write("SENSOR_INVALID", 1 << 4)
        await tb.cycles(12)
        state = await tb.read("THERMAL_STATE")
        if state & (1 << (8 + 4) | 1 << (16 + 4)):
            errors.append(f"after the clear: THERMAL_STATE 0x{state:08x}, expected sensor 4 "
                          "neither critical nor invalid at code 650")
        finish(self, tb, errors)


@test()
class ThresholdsOnInvalidSamples(ChbTest):
    """States follow the thresholds at invalid samples too, but not before the first valid one."""

    async def body(self, tb):
        errors = []
        sensor = 2
        tb.sensors.set_code(sensor, 650, 0)
        await tb.reset()
        await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=0, invalid_limit=255))
        await tb.write("THERMAL_HOT", 0)
        await tb.write("THERMAL_CRIT", 0)
        start_checkers(tb)
        await tb.cycles(24)
        state = await tb.read("THERMAL_STATE")
        others = 0xFF & ~(1 << sensor)
        if state & 0xFFFF != others | (others << 8):
            errors.append(f"thresholds 0 before a valid sample of sensor {sensor}: THERMAL_STATE "
                          f"0x{state:08x}, expected 0x{others | (others << 8):04x}")

        # First valid sample, then invalid again with the thresholds moved around T = 650
        tb.sensors.set_code(sensor, 650, 1)
        await tb.write("THERMAL_CRIT", (690 << 16) | 700)
        await tb.cycles(16)
        tb.sensors.set_code(sensor, 650, 0)
        await tb.cycles(16)
        for hot_set, hot_clear, expected in ((700, 660, 0), (640, 600, 1), (700, 660, 0)):
            await tb.write("THERMAL_HOT", (hot_clear << 16) | hot_set)
            await tb.cycles(16)
            state = await tb.read("THERMAL_STATE")
            temperature = await tb.read(f"THERMAL_TEMP{sensor}")
            if (state >> sensor & 1, temperature) != (expected, 650):
                errors.append(f"HOT {hot_set}/{hot_clear} with sensor {sensor} invalid at T 650: "
                              f"hot {state >> sensor & 1}, THERMAL_TEMP {temperature}, expected "
                              f"hot {expected}")
            errors.extend(await tb.compare_status(["THERMAL_STATE"]))
        finish(self, tb, errors)


@test()
class ClearAtOrAboveSet(ChbTest):
    """A clear threshold at or above the set threshold: a value meeting both sets the state."""

    async def body(self, tb):
        errors = []
        sensor = 1
        cases = json.loads((CASES / "thermal_thresholds.json").read_text())["threshold_cases"]
        await program(tb, crit_level=4, hold=0, dwell=1, slot_len=1)
        await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=0))
        start_checkers(tb)
        for case in cases:
            (hot_set, hot_clear), (crit_set, crit_clear) = case["hot"], case["critical"]
            await tb.write("THERMAL_HOT", (hot_clear << 16) | hot_set)
            await tb.write("THERMAL_CRIT", (crit_clear << 16) | crit_set)
            state = await tb.read("THERMAL_STATE")
            hot, critical = state >> sensor & 1, state >> (8 + sensor) & 1
            for code in case["codes"]:
                tb.sensors.set_code(sensor, code)
                await tb.cycles(12)

                # At FILTER_SHIFT 0 the temperature is the code after one sample
                hot = hysteresis(code, hot_set, hot_clear, hot)
                critical = hysteresis(code, crit_set, crit_clear, critical)
                state = await tb.read("THERMAL_STATE")
                seen = (state >> sensor & 1, state >> (8 + sensor) & 1)
                if seen != (hot, critical):
                    errors.append(f"code {code} with HOT {hot_set}/{hot_clear} and CRIT "
                                  f"{crit_set}/{crit_clear}: hot and critical {seen}, expected "
                                  f"{(hot, critical)}")
                errors.extend(await tb.compare_status(["THERMAL_STATE"]))
            tb.sensors.set_code(sensor, 300)
            await tb.cycles(12)
            await wait_idle(tb)
        finish(self, tb, errors)


def hysteresis(temperature, set_threshold, clear_threshold, state):
    """Set at or above the set threshold, else clear at or below the clear threshold, else held."""
    if temperature >= set_threshold:
        return 1
    if temperature <= clear_threshold:
        return 0
    return state


@test()
class SensorClearTiming(ChbTest):
    """A clear waits for the next update of its sensor, and that sample is not counted."""

    async def body(self, tb):
        errors = []
        sensor, limit = 7, 2
        await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=0, invalid_limit=limit))
        start_checkers(tb)
        tb.sensors.set_code(sensor, 300, 0)
        await tb.cycles(40)

        # A write of 0 has no effect
        await tb.write("SENSOR_INVALID", 0)
        await tb.cycles(16)
        value = await tb.read("SENSOR_INVALID")
        if value != 1 << sensor:
            errors.append(f"SENSOR_INVALID 0x{value:02x} after writing 0")

        for phase in range(SENSORS_PER_SCAN):
            await tb.cycles(40)
            access = next_phase(tb, tb.cycle + 4, phase)
            await tb.apb.write_accepted_in(access, SENSOR_INVALID_ADDR, 1 << sensor)
            tb.regs.apb_write(SENSOR_INVALID_ADDR, 1 << sensor, 0xF, access)
            update = next_phase(tb, access + 1, (sensor + 1) % SENSORS_PER_SCAN)
            again = update + 8 * limit + 1
            await expect_in(tb, errors, "SENSOR_INVALID", SENSOR_INVALID_ADDR, update + 1, 0,
                            f"clear accepted in cycle {access}")
            setup, expected = (again - 1, 0) if phase % 2 else (again, 1 << sensor)
            await expect_in(tb, errors, "SENSOR_INVALID", SENSOR_INVALID_ADDR, setup, expected,
                            f"clear accepted in cycle {access}, latch set again from {again}")
        finish(self, tb, errors)


@test()
class ThermalRisePulses(ChbTest):
    """HOT_RISE, CRIT_RISE and INVALID_RISE are high in the first cycle of their state only."""

    async def body(self, tb):
        errors = []
        sensor = 3
        await tb.write("THERMAL_HOT", (590 << 16) | 600)
        await tb.write("THERMAL_CRIT", (690 << 16) | 700)
        await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=0, invalid_limit=1))
        start_checkers(tb)
        tb.sensors.set_code(sensor, 500)

        # Sensor 5 stays hot and critical and sensor 6 invalid, so each pulse follows a new bit
        tb.sensors.set_code(5, 750)
        tb.sensors.set_code(6, 500, 0)
        background = (1 << 5) | (1 << (8 + 5)) | (1 << (8 + 6)) | (1 << (16 + 6))
        cases = [
            ("hot", (650, 1), (1 << HOT_RISE_BIT) | (1 << sensor)),
            ("critical", (750, 1), (1 << HOT_RISE_BIT) | (1 << CRIT_RISE_BIT) | (1 << sensor)
             | (1 << (8 + sensor))),
            ("invalid", (500, 0), (1 << CRIT_RISE_BIT) | (1 << INVALID_RISE_BIT)
             | (1 << (8 + sensor)) | (1 << (16 + sensor))),
        ]
        for name, (code, valid), first in cases:
            for offset in (1, 2, 3):
                await tb.cycles(24)
                sample = next_phase(tb, tb.cycle + 4, sensor)
                tb.sensors.at(sample, lambda code=code, valid=valid:
                              tb.sensors.set_code(sensor, code, valid))
                rising = (1 << HOT_RISE_BIT) | (1 << CRIT_RISE_BIT) | (1 << INVALID_RISE_BIT)
                expected = background | {1: 0, 2: first}.get(offset, first & ~rising)
                await expect_in(tb, errors, "THERMAL_STATE", THERMAL_STATE_ADDR, sample + offset,
                                expected, f"{name} sample in cycle {sample}")
                await tb.cycles(4)
                tb.sensors.set_code(sensor, 500)
                await tb.write("SENSOR_INVALID", 1 << sensor)
        finish(self, tb, errors)


@test()
class FullRangeStepSamples(ChbTest):
    """A step from 1 to 1022 and back is reached after the specified number of samples."""

    async def body(self, tb):
        errors = []

        # The reference reaches the specified counts
        for shift, count in enumerate(FULL_RANGE_SAMPLES):
            for start, target in ((FULL_RANGE_LOW, FULL_RANGE_HIGH),
                                  (FULL_RANGE_HIGH, FULL_RANGE_LOW)):
                seen = reference_samples(start, target, shift)
                if seen != count:
                    errors.append(f"reference FILTER_SHIFT {shift}: {seen} samples from {start} "
                                  f"to {target}, specified {count}")

        up, down = 0, 1
        for shift, count in enumerate(FULL_RANGE_SAMPLES):
            tb.sensors.set_code(up, FULL_RANGE_LOW)
            tb.sensors.set_code(down, FULL_RANGE_HIGH)
            await tb.cycles(4)
            await tb.reset()
            await tb.write("THERMAL_CTRL", thermal_ctrl(filter_shift=shift))
            start_checkers(tb)
            step = next_phase(tb, tb.cycle + 16, 0)
            tb.sensors.at(step, lambda: (tb.sensors.set_code(up, FULL_RANGE_HIGH),
                                         tb.sensors.set_code(down, FULL_RANGE_LOW)))

            # Sample n of sensor s is taken in step + s + 8 (n - 1) and seen two cycles later.
            # Sensor 1 is read one cycle late to leave room between the reads.
            reached = step + 8 * (count - 1) + 2
            reads = [(up, reached - 8, None), (down, reached - 6, None),
                     (up, reached, FULL_RANGE_HIGH), (down, reached + 2, FULL_RANGE_LOW)]
            for sensor, setup, target in reads:
                name = f"THERMAL_TEMP{sensor}"
                value = await read_in(tb, THERMAL_TEMP_ADDR + 4 * sensor, setup)
                modeled = model_word(tb, name, setup)
                if value != modeled or target is not None and value != target:
                    errors.append(f"FILTER_SHIFT {shift}: {name} {value} in cycle {setup}, model "
                                  f"{modeled}, specified {target} after {count} samples")
            self.logger.info(f"FILTER_SHIFT {shift}: full-range step checked at {count} samples")
        tb.fast_path.check()
        tb.irq.check()
        assert not errors, f"{len(errors)} mismatches against the specification"


def reference_samples(start, target, shift):
    """Valid samples until the filter value equals the target, by the rule of the thermal unit."""
    value = start << THERMAL_FRACTION
    goal = target << THERMAL_FRACTION
    count = 0
    while value != goal:
        difference = goal - value
        value += -(-difference >> shift) if difference > 0 else difference >> shift
        count += 1
    return count


# ============================================================================
# Register rules
# ============================================================================
@test()
class ControlAndStatusWrites(ChbTest):
    """CTRL.TABLE ignores writes, a refused OP_POINT write is not counted, W1C clears only ones."""

    async def body(self, tb):
        errors = []

        # TABLE and the undefined bits of CTRL ignore writes
        error = await tb.write("CTRL", 0xFFFF_FFFE)
        value = await tb.read("CTRL")
        if error or value:
            errors.append(f"CTRL write of 0xfffffffe: PSLVERR {error}, reads 0x{value:08x}")

        # A partial-strobe OP_POINT write makes no table commit pending
        error = await tb.write("OP_POINT3", 0x4020, strb=0x3)
        await tb.commit()
        value = await tb.read("CTRL")
        if not error or value != 1:
            errors.append(f"refused OP_POINT3 write: PSLVERR {error}, CTRL 0x{value:x} after "
                          "COMMIT, expected 1")
        await tb.epochs(1)
        await tb.cycles(2)

        # W1C of IRQ_STATUS: zeros keep their bits
        start_checkers(tb)
        await tb.write("MARGIN_THRESHOLD2", EMERG_THRESHOLD << 8)
        pulse_margin(tb, 9, tb.cycle + 3, [3])
        await tb.cycles(10)
        both = (1 << IRQ_DROOP_END) | (1 << IRQ_EMERGENCY)
        for written, expected in ((0, both), (1 << IRQ_EMERGENCY, 1 << IRQ_DROOP_END),
                                  (0xFFFF_FFFF, 0)):
            await tb.write("IRQ_STATUS", written)
            value = await tb.read("IRQ_STATUS") & both
            if value != expected:
                errors.append(f"IRQ_STATUS 0x{value:04x} after writing 0x{written:x}, "
                              f"expected 0x{expected:04x}")

        # irq follows an enabled bit only, one cycle after the enable
        pulse_margin(tb, 9, tb.cycle + 3, [3])
        await tb.cycles(10)
        await tb.write("IRQ_ENABLE", 1 << IRQ_SENSOR_INVALID)
        await tb.cycles(4)
        if tb.ports.irq:
            errors.append("irq high with only a clear bit enabled")
        access = tb.cycle + 4
        await tb.apb.write_accepted_in(access, 0x014, 1 << IRQ_DROOP_END)
        tb.regs.apb_write(0x014, 1 << IRQ_DROOP_END, 0xF, access)
        await tb.cycles(4)
        rises = [cycle for cycle, value in tb.ports.irq_log if value and cycle > access]
        if rises[:1] != [access + 2]:
            errors.append(f"IRQ_ENABLE written in cycle {access}: irq from {rises[:1]}, "
                          f"expected {access + 2}")

        # LNS_STATUS ones on clear bits leave them clear
        await tb.write("LNS_STATUS", 0x3)
        value = await tb.read("LNS_STATUS")
        if value:
            errors.append(f"LNS_STATUS 0x{value:x} after a W1C of clear bits")
        finish(self, tb, errors)


@test()
class ResetClearsTableRecord(ChbTest):
    """Reset forgets an OP_POINT write, and COMMIT reads 1 from the cycle after its write to 319."""

    async def body(self, tb):
        errors = []
        await tb.write("OP_POINT5", (64 << 8) | 200)
        await tb.cycles(4)
        await tb.reset()
        access = tb.cycle + 4
        await tb.apb.write_accepted_in(access, 0x004, 1)
        tb.regs.apb_write(0x004, 1, 0xF, access)
        value = await read_in(tb, 0x004, access + 1)
        if value != 1:
            errors.append(f"CTRL 0x{value:x} in the cycle after COMMIT, expected 1 with the "
                          "OP_POINT write lost in reset")

        # Pending through cycle 319, then cleared by the boundary edge
        for setup_epoch_cycle, expected in ((319, 0x3), (0, 0x0)):
            await tb.write("OP_POINT5", (64 << 8) | 200)
            await tb.commit()
            boundary = tb.boundary_cycle()
            setup = boundary if setup_epoch_cycle == 319 else boundary + 1
            value = await read_in(tb, 0x004, setup)
            if value != expected:
                errors.append(f"CTRL 0x{value:x} in epoch cycle {setup_epoch_cycle}, "
                              f"expected 0x{expected:x}")
            await tb.epochs(1)
        report(self, errors)


@test()
class PartialStrobeSideEffects(ChbTest):
    """A write refused for its strobes neither clears status, counters and latches nor commits."""

    async def body(self, tb):
        errors = []
        await tb.write("MARGIN_THRESHOLD2", EMERG_THRESHOLD << 8)
        await tb.write("THERMAL_CTRL", thermal_ctrl(invalid_limit=1))
        start_checkers(tb)
        pulse_margin(tb, 9, tb.cycle + 3, [3])
        tb.sensors.set_code(4, 300, 0)
        await tb.cycles(24)
        both = (1 << IRQ_DROOP_END) | (1 << IRQ_EMERGENCY)
        cases = [("IRQ_STATUS", 0xFFFF_FFFF, 0x1), ("DROOP_COUNT2", 0, 0x3),
                 ("SENSOR_INVALID", 1 << 4, 0x1), ("CTRL", 1, 0x1)]
        before = {name: await tb.read(name) for name, _, _ in cases}
        if before["IRQ_STATUS"] & both != both or before["DROOP_COUNT2"] != 1 \
                or before["SENSOR_INVALID"] != 1 << 4:
            errors.append(f"state before the writes {before}")
        for name, data, strobe in cases:
            error = await tb.write(name, data, strb=strobe)
            if not error:
                errors.append(f"{name} written with strobe {strobe:04b} without PSLVERR")
        await tb.cycles(24)
        for name, _, _ in cases:
            value = await tb.read(name)
            if value != before[name]:
                errors.append(f"{name} 0x{value:x} after a refused write, before "
                              f"0x{before[name]:x}")
        await tb.epochs(1)
        value = await tb.read("CTRL")
        if value:
            errors.append(f"CTRL 0x{value:x} after the boundary, expected no commit")
        finish(self, tb, errors)


@test()
class ReadIgnoresStrobe(ChbTest):
    """pstrb is ignored on reads."""

    async def body(self, tb):
        errors = []
        await tb.write("DROOP_TIMING", 0x0123_0456)

        # The master clears pstrb on the edge after each transfer, so set it once the bus is idle
        await tb.cycles(2)
        for strobe in (0xF, 0x5, 0x8):
            tb.dut.pstrb.value = strobe
            value, error = await tb.apb.read(0x144)
            seen = tb.apb.last.strb
            if error or value != 0x0123_0456 or seen != strobe:
                errors.append(f"read with pstrb {strobe:04b} (sampled {seen:04b}): 0x{value:08x}, "
                              f"PSLVERR {error}")
            await tb.cycles(2)
        report(self, errors)


@test()
class ResetAssertsAtOnce(ChbTest):
    """Reset between clock edges clears throttle, stretch, requests, irq and pins at once."""

    async def body(self, tb):
        errors = []
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.set_mode(cluster, NEVER)
        await tb.write("OP_POINT0", (70 << 8) | 255)
        await tb.write("DVFS_TIMEOUT", (4000 << 16) | 4000)
        await tb.write("DVFS_CTRL", 1)
        await tb.write("MANUAL_RATIO_LO", 0x1414_1414)
        await tb.write("MANUAL_RATIO_HI", 0x1414_1414)
        await tb.commit_and_wait()
        await tb.write("MARGIN_THRESHOLD0", EMERG_THRESHOLD << 8)
        await tb.write("THERMAL_CTRL", thermal_ctrl(ext_out_select=EXT_OUT_EMERG))
        await tb.write("IRQ_ENABLE", 1 << IRQ_EMERGENCY)
        tb.cores.set_margin(0, 3)
        await tb.cycles(30)

        dut = tb.dut
        ports = ("issue_throttle", "clock_stretch", "volt_req", "freq_req", "ext_throttle_out",
                 "irq", "pready")
        active = {name: int(getattr(dut, name).value) for name in ports}
        if not all(active[name] for name in ports if name != "freq_req"):
            errors.append(f"outputs before reset {active}")
        await RisingEdge(dut.clk)
        await Timer(RESET_EDGE_OFFSET_PS, unit="ps")
        tb.assert_reset()
        await Timer(RESET_SETTLE_PS, unit="ps")
        seen = {name: int(getattr(dut, name).value) for name in ports}
        if any(seen.values()):
            errors.append(f"{RESET_SETTLE_PS} ps after reset, before any clock edge: {seen}")
        tb.cores.set_margin(0, IDLE_CODE)
        await tb.cycles(4)
        tb.clock.release()
        await tb.cycles(4)
        report(self, errors)


@test()
class EveryOffsetDecoded(ChbTest):
    """Every byte address reads with PSLVERR exactly when undefined, and undefined ones read 0."""

    async def body(self, tb):
        errors = []
        for address in range(ADDRESS_SPACE):
            value, error = await tb.apb.read(address)
            undefined = tb.regs.read_error(address)
            if error != undefined or undefined and value:
                errors.append(f"read 0x{address:03x}: PSLVERR {error}, data 0x{value:08x}, "
                              f"{'undefined' if undefined else 'defined'}")
            if undefined and not address % 4:
                if not await tb.apb.write(address, 0xFFFF_FFFF):
                    errors.append(f"write 0x{address:03x}: undefined without PSLVERR")
        report(self, errors)


@test()
class RefusedAcrossResetCommit(ChbTest):
    """A COMMIT or an OP_POINT write set up in reset is refused and leaves nothing pending."""

    async def body(self, tb):
        errors = []
        for name, value in (("CTRL", 1), ("OP_POINT3", (64 << 8) | 100)):
            tb.assert_reset()
            await tb.cycles(5)
            release = tb.clock.release()
            transfer = cocotb.start_soon(tb.write(name, value))
            error = await transfer
            done = tb.apb.last
            if not done.spans_reset or not error or done.cycle != release + 1:
                errors.append(f"{name} set up in reset: PSLVERR {error}, completed in "
                              f"{done.cycle}, expected PSLVERR in {release + 1}")
            if name == "OP_POINT3":
                await tb.commit()
            control = await tb.read("CTRL")
            expected = 1 if name == "OP_POINT3" else 0
            if control != expected:
                errors.append(f"{name} refused across reset: CTRL 0x{control:x}, expected "
                              f"0x{expected:x}")
            await tb.cycles(4)
        report(self, errors)
