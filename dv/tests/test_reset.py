# ============================================================================
# test_reset.py : reset in traffic and the first cycle out of reset
# ============================================================================

import cocotb

from model.telemetry import TIMESTAMP_MASK, pack_record
from tb import NUM_CLUSTERS, ChbTest, test

SETTLE_CYCLES   = 12
RESET_CYCLES    = 5
ACCESS_RESET_PS = 700
EMERG_THRESHOLD = 10
IDLE_CODE       = 63
EVENT_CYCLES    = 3
HAND_OVER_GAP   = 24
DEBOUNCE_WRITE  = 0x2A
ENERGY_CLUSTER  = 3

DEBOUNCE_ADDR   = 0x100
ENERGY_LO_ADDR  = 0xC00 + 8 * ENERGY_CLUSTER
POP_ADDR        = 0xC40


BOOT_CORE_TARGETS = sum(64 << (8 * core) for core in range(32))


def watch_reset_outputs(tb, errors):
    """Check in every reset cycle that requests, throttle, stretch and pready are low."""

    def listen(cycle):
        if not tb.clock.in_reset:
            return
        dut = tb.dut
        seen = {
            "pready": int(dut.pready.value),
            "volt_req": int(dut.volt_req.value),
            "freq_req": int(dut.freq_req.value),
            "issue_throttle": int(dut.issue_throttle.value),
            "clock_stretch": int(dut.clock_stretch.value),
            "core_vreq": int(dut.core_vreq.value),
        }
        for name, value in seen.items():
            if value and len(errors) < 40:
                errors.append(f"cycle {cycle}: {name} = 0x{value:x} in reset")
        targets = int(dut.core_vtarget.value)
        if targets != BOOT_CORE_TARGETS and len(errors) < 40:
            errors.append(f"cycle {cycle}: core_vtarget = 0x{targets:064x} in reset, every core "
                          f"at the boot core code")

    tb.clock.listeners.append(listen)


async def program_traffic(tb):
    """Settings that keep every unit of the fast path and DVFS busy."""
    for cluster in range(8):
        await tb.write(f"MARGIN_THRESHOLD{cluster}", (12 << 8) | 30)
    await tb.write("MARGIN_DEBOUNCE", 2)
    await tb.write("DROOP_LEVEL", 0x0000_0034)
    await tb.write("DROOP_TIMING", (2 << 16) | 3)
    await tb.write("DROOP_SLOT", 2)
    await tb.write("THERMAL_CRIT", (600 << 16) | 700)
    await tb.write("DVFS_CTRL", 1)
    await tb.write("MANUAL_RATIO_LO", 0x1C1A1816)
    await tb.write("MANUAL_RATIO_HI", 0x24222018)
    await tb.commit()


def margin_pattern(tb, start, length):
    for offset in range(0, length, 7):
        core = (offset * 5) % 32
        tb.cores.schedule_margin(start + offset, core, 8 if offset % 3 else 25)
        tb.cores.schedule_margin(start + offset + 2, core, 63)


def report(test, errors):
    if test.tb.apb.ready_in_reset:
        errors.append(f"pready high in reset in cycles {test.tb.apb.ready_in_reset[:4]}")
    for line in errors[:30]:
        test.logger.error(line)
    assert not errors, f"{len(errors)} reset errors"


@test()
class FirstCycleOutOfReset(ChbTest):
    """pready is low in reset and in the first cycle out.

    A transfer set up in the first cycle out runs without wait states, and one
    set up in the last reset cycle is held and refused.
    """

    async def body(self, tb):
        errors = []
        watch_reset_outputs(tb, errors)

        for setup_out, write in ((False, True), (False, False), (True, True), (True, False)):
            tb.assert_reset()
            await tb.cycles(5)
            release = tb.clock.release()
            if setup_out:
                await tb.until(release - 1)
            setup = tb.cycle + 1
            spans = setup < release
            if write:
                transfer = cocotb.start_soon(tb.write("MARGIN_DEBOUNCE", 0x2A))
            else:
                transfer = cocotb.start_soon(tb.apb.read(0x008))
            await tb.until(release)
            if int(tb.dut.pready.value):
                errors.append(f"pready high in the first cycle out of reset ({release})")
            await tb.cycles(1)
            if not int(tb.dut.pready.value):
                errors.append("pready low in the second cycle out of reset")
            result = await transfer
            done = tb.apb.last
            what = f"{'write' if write else 'read'} set up in cycle {setup} (release {release})"
            if done.setup != setup or done.spans_reset != spans:
                errors.append(f"{what}: agent saw setup {done.setup}, spans reset {done.spans_reset}")
            if done.cycle != release + 1:
                errors.append(f"{what} completed in {done.cycle}, expected {release + 1}")
            if write:
                expected_error = tb.regs.write_error(0x100, spans_reset=spans)
            else:
                expected_error = tb.regs.read_error(0x008, spans_reset=spans)
            if done.error != expected_error:
                errors.append(f"{what}: PSLVERR {done.error}, expected {expected_error}")
            if write:
                value = await tb.read("MARGIN_DEBOUNCE")
                expected = tb.regs.expected_read(0x100)
                if value != expected:
                    errors.append(f"{what}: MARGIN_DEBOUNCE 0x{value:x}, expected 0x{expected:x}")
            elif not spans and result[0] != setup - release:
                errors.append(f"{what}: TIMESTAMP {result[0]}, expected {setup - release}")

        # Timestamp and epoch counter start together
        stamp, _ = await tb.apb.read(0x008)
        expected = tb.apb.last.cycle - 1 - tb.clock.release_cycle
        if stamp != expected:
            errors.append(f"TIMESTAMP {stamp}, expected {expected}")
        report(self, errors)


@test()
class ResetInTraffic(ChbTest):
    """Reset asserted in the middle of APB, fast-path and DVFS traffic.

    The block has one clock domain and one reset, so this is every reset the
    block has. It is asserted once before and once after a falling edge.
    """

    async def body(self, tb):
        errors = []
        watch_reset_outputs(tb, errors)
        tb.fast_path.start()
        tb.release.start()
        tb.dvfs.start()
        tb.sensors.set_all(500)
        await program_traffic(tb)
        await tb.epochs(1)

        for offset_ps in (700, 2300):
            margin_pattern(tb, tb.cycle + 1, 150)
            writer = cocotb.start_soon(self.write_stream(tb))
            await tb.cycles(90)
            writer.cancel()
            await tb.assert_reset_async(offset_ps)
            tb.cores.margin_schedule.clear()
            tb.cores.set_all_margin(63)
            await tb.cycles(6)
            release = tb.clock.release()
            await tb.until(release + 1)

            # Every register is back at its reset value
            for name in ("MARGIN_THRESHOLD3", "DROOP_LEVEL", "DVFS_CTRL", "MANUAL_RATIO_LO", "CTRL"):
                value = await tb.read(name)
                expected = tb.regs.lookup(name).reset
                if value != expected:
                    errors.append(f"{name} 0x{value:08x} after reset, expected 0x{expected:08x}")
            await program_traffic(tb)
            await tb.epochs(1)

        await tb.cycles(SETTLE_CYCLES)
        tb.fast_path.check()
        tb.release.check()
        tb.dvfs.check()
        report(self, errors)

    async def write_stream(self, tb):
        """Fast-path writes mixed with shadowed writes and commits."""
        for index in range(40):
            await tb.write("DROOP_SLOT", 1 + index % 3)
            if index % 4 == 0:
                await tb.write("MANUAL_RATIO_HI", 0x20202020 + index)
                await tb.commit()


# ============================================================================
# Transfers across reset
# ============================================================================
def droops(tb, clusters, end):
    """Emergencies ending in cycle end on one core per cluster. Returns the log entries."""
    entries = []
    for cluster in sorted(clusters):
        core = 4 * cluster
        start = end - EVENT_CYCLES
        code = 1 + cluster % EMERG_THRESHOLD
        tb.cores.schedule_margin(start - 1, core, code)
        tb.cores.schedule_margin(end - 1, core, IDLE_CODE)
        stamp = ((start - tb.clock.release_cycle) >> 3) & TIMESTAMP_MASK
        entries.append(pack_record(cluster, stamp, code))
    return entries


async def log_entries(tb, clusters):
    for cluster in range(NUM_CLUSTERS):
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)
    end = tb.cycle + 12
    entries = droops(tb, clusters, end)
    await tb.until(end + HAND_OVER_GAP)
    return entries


def start_transfer(tb, kind):
    if kind == "write":
        return cocotb.start_soon(tb.write("MARGIN_DEBOUNCE", DEBOUNCE_WRITE))
    if kind == "pop":
        return cocotb.start_soon(tb.apb.read(POP_ADDR))
    return cocotb.start_soon(tb.apb.read(ENERGY_LO_ADDR))


def idle_cores(tb):
    tb.cores.margin_schedule.clear()
    tb.cores.set_all_margin(IDLE_CODE)


@test()
class TransferAcrossReset(ChbTest):
    """A write, a pop and a low-word read that reset meets, in the access phase or the setup phase.

    Each is held until the second cycle out of reset and refused with no
    effect. The same transfer set up in the first cycle out runs normally.
    """

    async def body(self, tb):
        errors = []
        watch_reset_outputs(tb, errors)
        tb.fast_path.start()
        tb.release.start()
        tb.telemetry.start()
        tb.irq.start()

        for where in ("access", "setup", "first"):
            for kind in ("write", "pop", "energy"):
                what = f"{kind} with reset in the {where} phase" if where != "first" \
                    else f"{kind} set up in the first cycle out of reset"
                await log_entries(tb, range(NUM_CLUSTERS))
                count_before = tb.telemetry.model.log.count

                # Reset meets the transfer
                if where == "access":
                    transfer = start_transfer(tb, kind)
                    setup = tb.cycle + 1
                    await tb.until(setup)
                    await tb.assert_reset_async(ACCESS_RESET_PS, abort=False)
                    idle_cores(tb)
                    await tb.cycles(RESET_CYCLES)
                    release = tb.clock.release()
                else:
                    tb.assert_reset()
                    idle_cores(tb)
                    await tb.cycles(RESET_CYCLES)
                    release = tb.clock.release()
                    if where == "first":
                        await tb.until(release - 1)
                    transfer = start_transfer(tb, kind)
                    setup = tb.cycle + 1

                await tb.until(release)
                if int(tb.dut.pready.value):
                    errors.append(f"{what}: pready high in the first cycle out of reset")
                result = await transfer
                done = tb.apb.last
                spans = where != "first"
                if done.setup != setup or done.spans_reset != spans:
                    errors.append(f"{what}: agent saw setup {done.setup} (expected {setup}), "
                                  f"spans reset {done.spans_reset}")
                if done.cycle != release + 1:
                    errors.append(f"{what}: completed in cycle {done.cycle}, expected {release + 1}")
                if kind == "write":
                    expected_error = tb.regs.write_error(DEBOUNCE_ADDR, spans_reset=spans)
                else:
                    expected_error = tb.regs.read_error(done.addr, spans_reset=spans)
                if done.error != expected_error:
                    errors.append(f"{what}: PSLVERR {done.error}, expected {expected_error}")
                if count_before == 0:
                    errors.append(f"{what}: log empty before the transfer")

                # No effect beyond the reset itself
                if kind == "write":
                    value = await tb.read("MARGIN_DEBOUNCE")
                    expected = tb.regs.expected_read(DEBOUNCE_ADDR)
                    if value != expected:
                        errors.append(f"{what}: MARGIN_DEBOUNCE 0x{value:x}, expected 0x{expected:x}")
                elif kind == "pop":
                    count = await tb.read("DROOP_LOG_COUNT")
                    if count != tb.telemetry.model.log.count:
                        errors.append(f"{what}: DROOP_LOG_COUNT {count}, expected "
                                      f"{tb.telemetry.model.log.count}")
                    expected = await log_entries(tb, (2, 5))
                    popped = [await tb.read("DROOP_LOG_POP") for _ in expected]
                    if popped != expected:
                        errors.append(f"{what}: popped {[f'{entry:08x}' for entry in popped]}, "
                                      f"expected {[f'{entry:08x}' for entry in expected]}")
                else:
                    high = await tb.read(f"ENERGY_HI{ENERGY_CLUSTER}")
                    if tb.telemetry.model.hold_source is None and high != 0:
                        errors.append(f"{what}: holding register 0x{high:08x}, not loaded since reset")
                    if not spans and result[0] != 0:
                        errors.append(f"{what}: ENERGY_LO{ENERGY_CLUSTER} 0x{result[0]:08x} after reset")
                await tb.cycles(SETTLE_CYCLES)

        tb.telemetry.check()
        tb.fast_path.check()
        tb.release.check()
        tb.irq.check()
        report(self, errors)
