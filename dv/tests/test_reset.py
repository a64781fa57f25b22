# ============================================================================
# test_reset.py : reset in traffic and the first cycle out of reset
# ============================================================================

import cocotb

from tb import ChbTest, test

SETTLE_CYCLES = 12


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
        }
        for name, value in seen.items():
            if value and len(errors) < 40:
                errors.append(f"cycle {cycle}: {name} = 0x{value:x} in reset")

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
    """pready is low in reset and in the first cycle out; an access there waits one cycle."""

    async def body(self, tb):
        errors = []
        watch_reset_outputs(tb, errors)

        for attempt in range(2):
            tb.assert_reset()
            await tb.cycles(5)
            release = tb.clock.release()
            if attempt == 0:
                transfer = cocotb.start_soon(tb.apb.write(0x100, 0x2A))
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
            if done.cycle != release + 1:
                errors.append(f"transfer started into the first cycle completed in {done.cycle}, "
                              f"expected {release + 1}")
            if done.error:
                errors.append("PSLVERR on the first transfer after reset")
            if attempt == 0:
                value = await tb.read("MARGIN_DEBOUNCE")
                if value != 0x2A:
                    errors.append(f"write in the first cycle lost: MARGIN_DEBOUNCE 0x{value:x}")
            else:
                value = result[0]
                if value != 0:
                    errors.append(f"TIMESTAMP read over the first cycle returned {value}, expected 0")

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
