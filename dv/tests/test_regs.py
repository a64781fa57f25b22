# ============================================================================
# test_regs.py : register map, PSLVERR, shadowing and interrupts
# ============================================================================

import random

from model.regs import (ADDRESS_SPACE, IRQ_ALL, IRQ_DROOP_END, IRQ_EMERGENCY, RO, RW, RWS,
                        TELEMETRY_BASE, TELEMETRY_END)
from tb import EPOCH_CYCLES, ChbTest, test

SEED_ACCESS_PATTERNS = 0x5EED_0101
SEED_UNMAPPED        = 0x5EED_0102

COUNT_MAX    = 0xFFFF
REQUEST_WAIT = 80


async def read_expect(tb, errors, name, expected, what=""):
    value = await tb.read(name)
    if value != expected:
        errors.append(f"{name}{what}: read 0x{value:08x}, expected 0x{expected:08x}")
    return value


def report(test, errors):
    for line in errors[:30]:
        test.logger.error(line)
    assert not errors, f"{len(errors)} register mismatches"


# ============================================================================
# Reset values and access types
# ============================================================================
@test()
class RegisterResetValues(ChbTest):
    """Every register reads its reset value after reset."""

    async def body(self, tb):
        errors = []
        checked = 0
        for register in tb.regs:
            value, error = await tb.apb.read(register.address)
            if error:
                errors.append(f"{register.name}: PSLVERR on read")
                continue
            checked += 1
            if register.name == "TIMESTAMP":
                expected = tb.apb.last.cycle - 1 - tb.clock.release_cycle
            elif register.name.startswith("THERMAL_TEMP"):
                # Sensors have been driven with a steady valid code since reset
                expected = tb.sensors.code[int(register.name[len("THERMAL_TEMP"):])]
            else:
                expected = register.reset
            if value != expected:
                errors.append(f"{register.name} @0x{register.address:03x}: read 0x{value:08x}, "
                              f"reset 0x{expected:08x}")
        self.logger.info(f"{checked} registers read after reset")
        report(self, errors)


@test()
class RegisterAccessTypes(ChbTest):
    """RW and RWS registers keep exactly their defined bits; RO writes fail."""

    async def body(self, tb):
        rng = random.Random(SEED_ACCESS_PATTERNS)
        errors = []
        for register in tb.regs:
            if register.access not in (RW, RWS):
                continue
            for pattern in (0xFFFF_FFFF, 0x0000_0000, rng.getrandbits(32), rng.getrandbits(32)):
                error = await tb.write(register.name, pattern)
                if error:
                    errors.append(f"{register.name}: PSLVERR on write")
                await read_expect(tb, errors, register.name, pattern & register.mask,
                                  f" after writing 0x{pattern:08x}")
            await tb.write(register.name, register.reset)

        for register in tb.regs:
            if register.access != RO:
                continue
            before, _ = await tb.apb.read(register.address)
            error = await tb.apb.write(register.address, ~before & 0xFFFF_FFFF)
            if not error:
                errors.append(f"{register.name}: read-only write without PSLVERR")
            if register.name == "ID":
                await read_expect(tb, errors, "ID", register.reset, " after write")

        # CTRL is W1S: 0 has no effect, 1 sets COMMIT until the boundary. The OP_POINT
        # writes above also make a table commit pending, so TABLE reads 1 with it.
        await tb.write("CTRL", 0)
        await read_expect(tb, errors, "CTRL", 0, " after writing 0")
        await tb.write("CTRL", 1)
        await read_expect(tb, errors, "CTRL", 3, " after writing 1")
        await tb.until(tb.boundary_cycle() + 2)
        await read_expect(tb, errors, "CTRL", 0, " after the boundary")
        report(self, errors)


# ============================================================================
# PSLVERR
# ============================================================================
@test()
class SlaveErrors(ChbTest):
    """Unmapped, unaligned, telemetry, read-only and partial-strobe transfers."""

    async def body(self, tb):
        rng = random.Random(SEED_UNMAPPED)
        errors = []

        # Unmapped word offsets, random and at the edges of the gaps
        unmapped = [address for address in range(0, ADDRESS_SPACE, 4)
                    if not tb.regs.defined(address) and not TELEMETRY_BASE <= address <= TELEMETRY_END]
        sample = sorted(set(rng.sample(unmapped, 48) + [0x00C, 0x01C, 0x104, 0x14C, 0x18C, 0x208,
                                                        0x51C, 0x594, 0x5FC, 0x944, 0xBFC, 0xD00, 0xFFC]))
        for address in sample:
            value, error = await tb.apb.read(address)
            if not error or value != 0:
                errors.append(f"read 0x{address:03x}: PSLVERR {error}, data 0x{value:08x}")
            if not await tb.apb.write(address, 0xFFFF_FFFF):
                errors.append(f"write 0x{address:03x}: no PSLVERR")

        # Unaligned offsets of a defined register
        for address in (0x101, 0x102, 0x103, 0x005, 0x54E, 0xC42):
            value, error = await tb.apb.read(address)
            if not error or value != 0:
                errors.append(f"read 0x{address:03x}: PSLVERR {error}, data 0x{value:08x}")
            if not await tb.apb.write(address, 0x5A):
                errors.append(f"write 0x{address:03x}: no PSLVERR")
        await read_expect(tb, errors, "MARGIN_DEBOUNCE", 4, " after unaligned writes")

        # Undefined words of the telemetry range
        for address in range(TELEMETRY_BASE, TELEMETRY_END + 1, 4):
            if tb.regs.defined(address):
                continue
            value, error = await tb.apb.read(address)
            if not error or value != 0:
                errors.append(f"telemetry read 0x{address:03x}: PSLVERR {error}, data 0x{value:08x}")
            if not await tb.apb.write(address, 0):
                errors.append(f"telemetry write 0x{address:03x}: no PSLVERR")

        # Partial strobes on RW and RWS registers
        for name in ("DROOP_TIMING", "WEIGHT3", "IRQ_ENABLE", "DROOP_LOG_LEVEL"):
            before = await tb.read(name)
            for strobe in range(0xF):
                if not await tb.write(name, 0x1234_5678 ^ strobe, strb=strobe):
                    errors.append(f"{name}: strobe {strobe:04b} without PSLVERR")
            await read_expect(tb, errors, name, before, " after partial strobes")

        # pprot is ignored
        for prot in range(8):
            pattern = 0x0101 * (prot + 1)
            if await tb.apb.write(0x144, pattern, prot=prot):
                errors.append(f"pprot {prot}: PSLVERR on a write")
            value, error = await tb.apb.read(0x144, prot=prot)
            if error or value != pattern:
                errors.append(f"pprot {prot}: read 0x{value:08x}, PSLVERR {error}")

        # Writes to the W1C, WC and W1P registers are accepted
        for name in ("IRQ_STATUS", "LNS_STATUS", "DROOP_COUNT0", "DVFS_TIMEOUT_COUNT",
                     "SENSOR_INVALID", "DVFS_FAULT", "DROOP_LOG_DROPS"):
            if await tb.apb.write(tb.regs.lookup(name).address, 0):
                errors.append(f"{name}: PSLVERR on a full write")
        report(self, errors)


# ============================================================================
# Shadow swap
# ============================================================================
async def first_request(tb, start, stop):
    """First cycle in [start, stop) with any PLL request high, or None."""
    for handshake in tb.plls.log:
        if start <= handshake.req_cycle < stop:
            return handshake
    return None


@test()
class ShadowCommit(ChbTest):
    """Programming copies reach the units only at a committed boundary.

    Manual mode with a new ratio is the visible effect: with the reset table
    every ratio needs the boot voltage, so the DVFS sequencer issues a PLL
    request as soon as the manual target becomes active.
    """

    async def body(self, tb):
        errors = []
        tb.dvfs.start()
        await tb.write_field("MANUAL_RATIO_LO", "RATIO_0", 20)
        await tb.write_field("DVFS_CTRL", "MANUAL_ENABLE", 1)
        await read_expect(tb, errors, "DVFS_CTRL", 1, " (programming copy)")

        # No commit: nothing moves for two epochs
        written = tb.cycle
        await tb.epochs(2)
        if tb.plls.log:
            errors.append(f"PLL request at cycle {tb.plls.log[0].req_cycle} without a commit")

        # Commit mid-epoch: COMMIT reads 1 until the boundary
        await tb.until_epoch_cycle(100)
        await tb.commit()
        commit_cycle = tb.apb.last.cycle
        boundary = tb.boundary_cycle(tb.epoch(commit_cycle))
        await read_expect(tb, errors, "CTRL", 1, " while the commit is pending")
        await tb.until(boundary - 3)
        await read_expect(tb, errors, "CTRL", 1, " just before the boundary")
        await tb.until(boundary + 20)
        await read_expect(tb, errors, "CTRL", 0, " after the boundary")
        early = await first_request(tb, written, boundary + 1)
        if early:
            errors.append(f"PLL request at cycle {early.req_cycle}, before the boundary {boundary}")
        late = await first_request(tb, boundary + 1, boundary + 40)
        if late is None:
            errors.append("no PLL request after the commit")
        elif late.payload != (20,):
            errors.append(f"PLL request ratio {late.payload}, expected 20")
        await tb.cycles(200)
        tb.dvfs.check()
        report(self, errors)


@test()
class ShadowCommitInBoundaryCycle(ChbTest):
    """A COMMIT accepted in cycle 319 waits for the following boundary."""

    async def body(self, tb):
        errors = []
        tb.dvfs.start()
        await tb.write_field("MANUAL_RATIO_LO", "RATIO_1", 24)
        await tb.write_field("DVFS_CTRL", "MANUAL_ENABLE", 1)
        await tb.until_epoch_cycle(100)
        boundary = tb.boundary_cycle()
        await tb.apb.write_accepted_in(boundary, 0x004, 1)
        tb.regs.apb_write(0x004, 1, 0xF, boundary)
        await tb.until(boundary + 2)
        await read_expect(tb, errors, "CTRL", 1, " in cycle 1 after a boundary-cycle commit")
        next_boundary = boundary + EPOCH_CYCLES
        await tb.until(next_boundary + 40)
        early = await first_request(tb, boundary, next_boundary + 1)
        if early:
            errors.append(f"PLL request at cycle {early.req_cycle}, before boundary {next_boundary}")
        late = await first_request(tb, next_boundary + 1, next_boundary + 40)
        if late is None or late.payload != (24,):
            errors.append(f"PLL request after the second boundary: {late}")
        await read_expect(tb, errors, "CTRL", 0, " after the commit")

        # A pending commit still happens, and a second COMMIT in 319 re-arms it
        await tb.write_field("MANUAL_RATIO_LO", "RATIO_2", 28)
        await tb.commit()
        boundary = tb.boundary_cycle()
        await tb.apb.write_accepted_in(boundary, 0x004, 1)
        tb.regs.apb_write(0x004, 1, 0xF, boundary)
        await tb.until(boundary + 2)
        await read_expect(tb, errors, "CTRL", 1, " after a commit with a second COMMIT in 319")
        await tb.until(boundary + 40)
        taken = await first_request(tb, boundary + 1, boundary + 40)
        if taken is None or taken.payload != (28,) or taken.cluster != 2:
            errors.append(f"pending commit not taken at the boundary: {taken}")
        await tb.until(boundary + EPOCH_CYCLES + 2)
        await read_expect(tb, errors, "CTRL", 0, " after the re-armed commit")
        await tb.cycles(40)
        tb.dvfs.check()
        report(self, errors)


@test()
class ShadowWriteInBoundaryCycle(ChbTest):
    """A programming write accepted in cycle 319 joins the next commit only."""

    async def body(self, tb):
        errors = []
        tb.dvfs.start()
        await tb.write_field("DVFS_CTRL", "MANUAL_ENABLE", 1)
        await tb.write_field("MANUAL_RATIO_LO", "RATIO_3", 20)
        await tb.commit()
        boundary = tb.boundary_cycle()
        word = tb.regs.lookup("MANUAL_RATIO_LO").set_field(tb.regs.mirror_word(0x510), "RATIO_3", 30)
        await tb.apb.write_accepted_in(boundary, 0x510, word)
        tb.regs.apb_write(0x510, word, 0xF, boundary)
        await tb.until(boundary + 60)
        first = [h for h in tb.plls.log if h.cluster == 3]
        if not first or first[0].payload != (20,):
            errors.append(f"cluster 3 after the boundary: {first[:1]}, expected ratio 20")
        await tb.commit_and_wait()
        await tb.cycles(60)
        second = [h for h in tb.plls.log if h.cluster == 3]
        if len(second) < 2 or second[-1].payload != (30,):
            errors.append(f"cluster 3 after the second commit: {second}, expected ratio 30")
        tb.dvfs.check()
        report(self, errors)


def first_ratio(tb, cluster, start, stop):
    """Ratio of the first PLL request of the cluster in [start, stop), or None."""
    for handshake in tb.plls.log:
        if handshake.cluster == cluster and start <= handshake.req_cycle < stop:
            return handshake.payload[0]
    return None


def manual_ratio(tb, cluster):
    """Manual ratio of the cluster in the model's active copy."""
    name = "MANUAL_RATIO_LO" if cluster < 4 else "MANUAL_RATIO_HI"
    return tb.regs.active_field(name, f"RATIO_{cluster}")


async def write_ratio_in(tb, cycle, cluster, ratio):
    name = "MANUAL_RATIO_LO" if cluster < 4 else "MANUAL_RATIO_HI"
    register = tb.regs.lookup(name)
    word = register.set_field(tb.regs.mirror_word(register.address), f"RATIO_{cluster}", ratio)
    await tb.apb.write_accepted_in(cycle, register.address, word)
    tb.regs.apb_write(register.address, word, 0xF, cycle)


def compare_ratios(tb, errors, since, boundary, clusters, what):
    """Each cluster moves after the boundary exactly when the model's active copy changed."""
    for cluster, before in clusters.items():
        after = manual_ratio(tb, cluster)
        early = first_ratio(tb, cluster, since, boundary + 1)
        late = first_ratio(tb, cluster, boundary + 1, boundary + REQUEST_WAIT)
        expected = after if after != before else None
        if early is not None:
            errors.append(f"{what}: cluster {cluster} PLL request before the boundary {boundary}")
        if late != expected:
            errors.append(f"{what}: cluster {cluster} PLL request {late} after the boundary, "
                          f"model {expected}")


@test()
class WriteJoinsPendingCommit(ChbTest):
    """A programming write while COMMIT reads 1 joins the pending commit.

    Manual ratios make the active copy visible as PLL requests. A write
    accepted in cycle 318 joins the commit on the next boundary edge, and one
    accepted in cycle 319 waits for the next commit.
    """

    async def body(self, tb):
        errors = []
        tb.dvfs.start()

        # Group A, commit, then cluster 5 while the commit is pending
        since = tb.cycle
        before = {cluster: manual_ratio(tb, cluster) for cluster in (0, 5)}
        await tb.write_field("MANUAL_RATIO_LO", "RATIO_0", 20)
        await tb.write_field("DVFS_CTRL", "MANUAL_ENABLE", 1)
        await tb.until_epoch_cycle(100)
        await tb.commit()
        boundary = tb.boundary_cycle()
        await write_ratio_in(tb, boundary - 1, 5, 26)
        if not tb.regs.commit_pending_in(boundary - 1):
            errors.append("model has no commit pending in cycle 318")
        await tb.until(boundary + REQUEST_WAIT)
        if (manual_ratio(tb, 0), manual_ratio(tb, 5)) != (20, 26):
            errors.append(f"model active ratios {manual_ratio(tb, 0)} and {manual_ratio(tb, 5)} "
                          "after the first commit")
        compare_ratios(tb, errors, since, boundary, before, "write in cycle 318")
        await read_expect(tb, errors, "CTRL", 0, " after the first commit")

        # Cluster 1 committed, cluster 6 written in cycle 319 of the same epoch
        since = tb.cycle
        before = {cluster: manual_ratio(tb, cluster) for cluster in (1, 6)}
        await tb.write_field("MANUAL_RATIO_LO", "RATIO_1", 22)
        await tb.until_epoch_cycle(100)
        await tb.commit()
        boundary = tb.boundary_cycle()
        await write_ratio_in(tb, boundary, 6, 28)
        await tb.until(boundary + REQUEST_WAIT)
        compare_ratios(tb, errors, since, boundary, before, "write in cycle 319")
        if manual_ratio(tb, 6) == 28:
            errors.append("model took the cycle 319 write into the commit")
        await read_expect(tb, errors, "CTRL", 0, " after the second commit")

        # The next commit takes cluster 6
        since = tb.cycle
        before = {cluster: manual_ratio(tb, cluster) for cluster in (1, 6)}
        await tb.commit()
        boundary = tb.boundary_cycle()
        await tb.until(boundary + REQUEST_WAIT)
        if manual_ratio(tb, 6) != 28:
            errors.append(f"model active ratio {manual_ratio(tb, 6)} for cluster 6 after the third commit")
        compare_ratios(tb, errors, since, boundary, before, "commit after the cycle 319 write")
        tb.dvfs.check()
        report(self, errors)


# ============================================================================
# Interrupts and counters
# ============================================================================
async def setup_emergency(tb, cluster, threshold=10):
    await tb.write(f"MARGIN_THRESHOLD{cluster}", threshold << 8)


@test()
class InterruptStatusW1C(ChbTest):
    """Emergency rise sets IRQ_STATUS, irq follows IRQ_ENABLE, W1C clears.

    A W1C in the cycle the source fires leaves the bit set.
    """

    async def body(self, tb):
        errors = []
        await setup_emergency(tb, 2)
        await tb.write("IRQ_ENABLE", 1 << IRQ_EMERGENCY)

        # Source in cycle t: status from t + 1, irq from t + 2
        drive = tb.cycle + 4
        tb.cores.schedule_margin(drive, 9, 5)
        tb.cores.schedule_margin(drive + 1, 9, 63)
        source = drive + 1
        await tb.until(source + 4)
        rises = [c for c, v in tb.ports.irq_log if v and c > drive]
        if not rises or rises[0] != source + 2:
            errors.append(f"irq rose in {rises[:1]}, expected cycle {source + 2}")
        status = await tb.read("IRQ_STATUS")
        if not status >> IRQ_EMERGENCY & 1:
            errors.append(f"IRQ_STATUS 0x{status:03x} without EMERGENCY")

        # W1C clears it and irq falls one cycle later
        await tb.write("IRQ_STATUS", 1 << IRQ_EMERGENCY)
        cleared = tb.apb.last.cycle
        await tb.cycles(3)
        falls = [c for c, v in tb.ports.irq_log if not v and c > cleared]
        if not falls or falls[0] != cleared + 2:
            errors.append(f"irq fell in {falls[:1]}, expected cycle {cleared + 2}")
        await read_expect(tb, errors, "IRQ_STATUS", 1 << IRQ_DROOP_END, " after W1C")

        # W1C in the source cycle: set wins
        await tb.write("IRQ_STATUS", IRQ_ALL)
        access = tb.cycle + 10
        tb.cores.schedule_margin(access - 1, 9, 5)
        tb.cores.schedule_margin(access, 9, 63)
        await tb.apb.write_accepted_in(access, 0x010, 1 << IRQ_EMERGENCY)
        await tb.cycles(2)
        status = await tb.read("IRQ_STATUS")
        if not status >> IRQ_EMERGENCY & 1:
            errors.append(f"EMERGENCY cleared by a W1C in its source cycle (0x{status:03x})")
        await tb.write("IRQ_STATUS", IRQ_ALL)
        await tb.cycles(2)
        await read_expect(tb, errors, "IRQ_STATUS", 0, " after the final clear")
        tb.irq.check()
        report(self, errors)


@test()
class DroopCounters(ChbTest):
    """DROOP_COUNTn counts event ends, WC clears, a clear meeting an event wins."""

    async def body(self, tb):
        errors = []
        await setup_emergency(tb, 5)
        for _ in range(3):
            start = tb.cycle + 4
            tb.cores.schedule_margin(start, 21, 3)
            tb.cores.schedule_margin(start + 1, 21, 63)
            await tb.cycles(12)
        await read_expect(tb, errors, "DROOP_COUNT5", 3)
        await read_expect(tb, errors, "DROOP_COUNT4", 0)
        await read_expect(tb, errors, "IRQ_STATUS", (1 << IRQ_DROOP_END) | (1 << IRQ_EMERGENCY))
        await tb.write("DROOP_COUNT5", 0x1234)
        await read_expect(tb, errors, "DROOP_COUNT5", 0, " after WC")

        # A one-cycle emergency driven in cycle k is in the input register in
        # k + 1, and k + 2 is the end cycle, in which event_end is high.
        access = tb.cycle + 12
        drive = access - 2
        tb.cores.schedule_margin(drive, 21, 3)
        tb.cores.schedule_margin(drive + 1, 21, 63)
        await tb.apb.write_accepted_in(access, 0x054, 0)
        await tb.cycles(4)
        await read_expect(tb, errors, "DROOP_COUNT5", 0, " after a clear meeting an event end")
        state = await tb.read("MARGIN_LAST_EVENT5")
        expected = (((drive + 1 - tb.clock.release_cycle) >> 3) << 6) | 3
        if state != expected:
            errors.append(f"MARGIN_LAST_EVENT5 0x{state:08x}, expected 0x{expected:08x}")
        errors.extend(await tb.compare_status(["IRQ_STATUS", "DROOP_COUNT5", "DROOP_COUNT4"]))
        tb.irq.check()
        report(self, errors)


@test()
class CounterSaturation(ChbTest):
    """DROOP_COUNTn holds at 0xFFFF.

    Every cluster sees an emergency code on every other cycle, which makes one
    droop event per two cycles. The models are switched off to keep the run
    short, and the expected counts follow from the stimulus alone.
    """

    async def body(self, tb):
        errors = []
        for scoreboard in (tb.fast_path, tb.release, tb.dvfs, tb.telemetry, tb.irq):
            scoreboard.enabled = False
        for cluster in range(8):
            await tb.write(f"MARGIN_THRESHOLD{cluster}", 10 << 8)
        low = [5 if core % 4 == 0 else 63 for core in range(32)]
        high = [63] * 32
        start = tb.cycle + 1
        pulses = COUNT_MAX + 40

        def toggle(cycle):
            offset = cycle - start
            if 0 <= offset < 2 * pulses:
                tb.cores.margin = low if offset % 2 == 0 else high

        tb.clock.drivers.insert(0, toggle)
        await tb.until(start + 2 * (COUNT_MAX - 10))
        for cluster in (0, 7):
            value = await tb.read(f"DROOP_COUNT{cluster}")
            if not COUNT_MAX - 20 <= value < COUNT_MAX:
                errors.append(f"DROOP_COUNT{cluster} {value} before saturation")
        await tb.until(start + 2 * pulses + 8)
        for cluster in range(8):
            await read_expect(tb, errors, f"DROOP_COUNT{cluster}", COUNT_MAX, " after saturation")
        await tb.write("DROOP_COUNT3", 0)
        await read_expect(tb, errors, "DROOP_COUNT3", 0, " after the clear")

        # The droop log is full and its lost records saturate
        await read_expect(tb, errors, "DROOP_LOG_COUNT", 32, " after saturation")
        await read_expect(tb, errors, "DROOP_LOG_DROPS", COUNT_MAX, " after saturation")
        await tb.write("DROOP_LOG_DROPS", 0)
        await read_expect(tb, errors, "DROOP_LOG_DROPS", 0, " after the clear")
        await read_expect(tb, errors, "DROOP_COUNT2", COUNT_MAX, " beside the clear")
        report(self, errors)
