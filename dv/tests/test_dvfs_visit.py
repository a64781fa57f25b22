# ============================================================================
# test_dvfs_visit.py : DVFS visit reading its inputs one cycle ahead
# ============================================================================

from model.dvfs import TICK_SHIFT
from tb import NEVER, NORMAL, NUM_CLUSTERS, ChbTest, test
from test_core_rails import (HIGHER_TABLE, TABLE, bank, core_codes, finish, program, rail_code,
                             read_bytes, start_checkers, wait_quiet)
from test_spec_dvfs import CycleHooks, acknowledge, expiry_visit, fixed, stepped

VISIT_CYCLES = 8
TICK_VISITS  = 1 << TICK_SHIFT
TICK_CYCLES  = VISIT_CYCLES << TICK_SHIFT
EPOCH_CYCLES = 320
COMMIT_LEAD  = 318
WRITE_MARGIN = 100

DVFS_STATE_ADDR  = 0x910
DVFS_FAULT_ADDR  = 0x914
EXT_IN_ENABLE    = 1 << 4
THERMAL_DEFAULT  = 0x00040003
BUSY_BIT         = 0
FAULT_BIT        = 8
STUCK_BIT        = 16
DRAIN_LONG       = 4000
SYNC_CYCLES      = 2
EXT_ACTIVE_DELAY = 3

# A bank that changes only the need of ratio 8, which no cluster runs at
IDLE_TABLE = [(TABLE[0][0], TABLE[0][1] + 2)] + TABLE[1:]

VISIT_STATUS = ["DVFS_STATE", "DVFS_RATIO_LO", "DVFS_RATIO_HI", "DVFS_VCODE_LO", "DVFS_VCODE_HI",
                "DVFS_CORE_REQ", "DVFS_CORE_UNCERTAIN", "DVFS_TIMEOUT_COUNT"]


# ============================================================================
# Schedule
# ============================================================================
def local(tb, cycle):
    return cycle - tb.clock.release_cycle


def next_visit(tb, cluster, cycle):
    """First visit of the cluster at or after `cycle`."""
    while local(tb, cycle) % VISIT_CYCLES != cluster:
        cycle += 1
    return cycle


def acting_visit(tb, cluster, cycle):
    """First visit of the cluster that reads an input changed in `cycle`."""
    return next_visit(tb, cluster, cycle + 1)


def stale_visit(tb, cycle):
    """First visit of cluster 0 in epoch cycle 0 at or after `cycle`."""
    while local(tb, cycle) % EPOCH_CYCLES:
        cycle += 1
    return cycle


def next_tick_visit(tb, cycle):
    """First tick visit of cluster 0 after `cycle`."""
    cycle += 1
    while local(tb, cycle) % TICK_CYCLES:
        cycle += 1
    return cycle


# ============================================================================
# Pins and registers
# ============================================================================
def release(responders, channel, mode):
    """Lower a held acknowledge pin in the hook's cycle and leave the channel in `mode`."""

    def action(cycle):
        responders.mode[channel] = mode
        responders.phase[channel] = "idle"
        responders.ack[channel] = 0
        shake = responders.active[channel]
        if shake is not None and shake.ack_fall_cycle is None:
            shake.ack_fall_cycle = cycle

    return action


async def commit_for(tb, stale, writes):
    """Write registers, then COMMIT in the epoch before the stale visit, so both banks load on
    the edge that ends cycle stale - 1. Returns the cycle in which COMMIT was accepted."""
    for name, value in writes:
        await tb.write(name, value)
    await tb.until(max(tb.cycle, stale - COMMIT_LEAD))
    await tb.commit()
    accepted = tb.apb.last.cycle
    assert stale - EPOCH_CYCLES <= accepted <= stale - 2, (
        f"COMMIT accepted in cycle {accepted}, outside the epoch before the visit in cycle {stale}")
    return accepted


async def set_ratios(tb, ratios):
    for name, value in manual_writes(ratios):
        await tb.write(name, value)
    await tb.commit()


def table_writes(table):
    return [(f"OP_POINT{index}", (vcode << 8) | ratio) for index, (ratio, vcode) in enumerate(table)]


def manual_writes(ratios):
    return [("MANUAL_RATIO_LO", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[:4]))),
            ("MANUAL_RATIO_HI", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[4:])))]


def raised(tb, cluster, since, until=None):
    """(rise cycle, rail, payload) of every request of the cluster rising in `since` to `until`."""
    found = []
    for rail, responders, channels in (("volt", tb.regulators, [cluster]),
                                       ("freq", tb.plls, [cluster]),
                                       ("core", tb.core_regulators,
                                        range(4 * cluster, 4 * cluster + 4))):
        for channel in channels:
            for shake in responders.handshakes(channel):
                cycle = shake.req_cycle
                if cycle is not None and cycle >= since and (until is None or cycle <= until):
                    found.append((cycle, rail, shake.payload[0]))
    return sorted(found)


async def state_word(tb, cycle):
    """DVFS_STATE as it stands in `cycle`."""
    word, _ = await tb.apb.read_accepted_in(cycle + 1, DVFS_STATE_ADDR)
    return word


def model_bits(tb, cycles, shift, cluster=0):
    return [tb.dvfs.status_at(cycle)["DVFS_STATE"] >> (shift + cluster) & 1 for cycle in cycles]


def check_commit(tb, errors, before, stale):
    if tb.regs.table_commits != before + 1:
        errors.append(f"{tb.regs.table_commits - before} table commits by cycle {tb.cycle}, "
                      f"expected one on the edge that ends cycle {stale - 1}")


# ============================================================================
# Ready clusters at the stale visit
# ============================================================================
@test()
class StaleVisitRaisesNextRound(ChbTest):
    """A table commit that raises every need: cluster 0 raises its rail one round late.

    Every cluster runs at ratio 24 and is ready. Cluster c of 1 to 7 raises
    its rail at its visit in cycle stale + c, and cluster 0, whose visit in
    the stale cycle still reads the old bank, at the visit after it.
    """

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        ratios = [24] * NUM_CLUSTERS
        await program(tb, errors, ratios)
        old, new = bank(), bank(HIGHER_TABLE)
        codes = [core_codes(old, cluster, 24) for cluster in range(NUM_CLUSTERS)]
        before = tb.regs.table_commits

        stale = stale_visit(tb, tb.cycle + 2 * COMMIT_LEAD)
        await commit_for(tb, stale, table_writes(HIGHER_TABLE))
        await tb.until(stale + 2 * VISIT_CYCLES + 2)
        check_commit(tb, errors, before, stale)
        for cluster in range(NUM_CLUSTERS):
            visit = stale + VISIT_CYCLES if cluster == 0 else stale + cluster
            code = rail_code(new, cluster, 24, highs=codes[cluster])
            seen = raised(tb, cluster, stale - EPOCH_CYCLES)
            if seen[:1] != [(visit + 1, "volt", code)]:
                errors.append(f"cluster {cluster} requests {seen}, expected the rail to {code} "
                              f"rising in cycle {visit + 1}")
        await wait_quiet(tb, errors)
        applied = await read_bytes(tb, "DVFS_RATIO")
        rails = await read_bytes(tb, "DVFS_VCODE")
        expected = [rail_code(new, cluster, 24) for cluster in range(NUM_CLUSTERS)]
        if applied != ratios or rails != expected:
            errors.append(f"ratios {applied} on rails {rails}, expected 24 on {expected}")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


@test()
class StaleVisitNothingToDo(ChbTest):
    """A table commit that changes no running need leaves every cluster idle.

    Cluster 0 raises nothing at the stale visit, and nothing at the visit
    after it, and no cluster moves in the two epochs after the commit.
    """

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        ratios = [24] * NUM_CLUSTERS
        await program(tb, errors, ratios)
        before = tb.regs.table_commits

        stale = stale_visit(tb, tb.cycle + 2 * COMMIT_LEAD)
        await commit_for(tb, stale, table_writes(IDLE_TABLE))
        busy = await state_word(tb, stale + 2)
        await tb.until(stale + 2 * EPOCH_CYCLES)
        check_commit(tb, errors, before, stale)
        if busy & 0xFF:
            errors.append(f"DVFS_STATE 0x{busy:08x} in cycle {stale + 2}, no cluster may be busy")
        for cluster in range(NUM_CLUSTERS):
            seen = raised(tb, cluster, stale - EPOCH_CYCLES)
            if seen:
                errors.append(f"cluster {cluster} requests {seen} after a commit that changes no "
                              f"running need")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# Drain waits ending at the stale visit
# ============================================================================
@test()
class StaleVisitEndsDrain(ChbTest):
    """A drain wait with no retry pending that first sees its done low at the stale visit ends there.

    Cluster 0 raises its rail for ratio 24 and its regulator holds done high
    until cycle stale - 2. BUSY of the cluster is low from cycle stale + 1,
    and the next step, the rail to the need of the new bank, starts at the
    visit after the stale one.
    """

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        hooks = CycleHooks(tb)
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios, drain=DRAIN_LONG)
        old, new = bank(), bank(HIGHER_TABLE)
        before = tb.regs.table_commits

        tb.regulators.set_mode(0, NEVER)
        since = tb.cycle
        ratios[0] = 24
        await set_ratios(tb, ratios)
        first = await wait_rise(tb, tb.regulators, 0, since)
        raise_code = rail_code(old, 0, 24, highs=core_codes(old, 0, 16))
        if first.payload[0] != raise_code:
            errors.append(f"rail request {first.payload}, expected {raise_code}")

        # Done rises in time to complete the raise and falls to be first seen low at the stale visit
        hooks.at(first.req_cycle + 10, acknowledge(tb.regulators, 0, stuck=True))
        stale = stale_visit(tb, first.req_cycle + WRITE_MARGIN)
        hooks.at(stale - SYNC_CYCLES, release(tb.regulators, 0, NORMAL))
        await commit_for(tb, stale, table_writes(HIGHER_TABLE))
        idle = await state_word(tb, stale + 4)
        await tb.until(stale + 2 * VISIT_CYCLES + 2)
        check_commit(tb, errors, before, stale)

        if first.req_fall_cycle is None or first.req_fall_cycle >= stale:
            errors.append(f"rail request from cycle {first.req_cycle} fell in cycle "
                          f"{first.req_fall_cycle}, before the stale visit {stale}")
        if idle >> BUSY_BIT & 1:
            errors.append(f"DVFS_STATE 0x{idle:08x} in cycle {stale + 4}, the drain ended at the "
                          f"stale visit {stale}")
        expected = [0] * VISIT_CYCLES + [1]
        modelled = model_bits(tb, range(stale + 1, stale + VISIT_CYCLES + 2), BUSY_BIT)
        if modelled != expected:
            errors.append(f"model BUSY of cluster 0 {modelled} from cycle {stale + 1}, spec {expected}")
        code = rail_code(new, 0, 24, highs=core_codes(old, 0, 16))
        seen = raised(tb, 0, first.req_cycle + 1)
        if seen[:1] != [(stale + VISIT_CYCLES + 1, "volt", code)]:
            errors.append(f"cluster 0 requests {seen}, expected the rail to {code} from the visit in "
                          f"cycle {stale + VISIT_CYCLES}")
        await wait_quiet(tb, errors)
        applied = (await read_bytes(tb, "DVFS_RATIO"))[0]
        if applied != 24:
            errors.append(f"cluster 0 at ratio {applied}, expected 24")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


@test()
class StaleVisitRestartsRetryDrain(ChbTest):
    """A drain wait with a retry pending restarts at the stale visit, the retry one round later.

    The rail raise of cluster 0 times out on a silent regulator, whose late
    done is held high until cycle stale - 2. The stale visit raises nothing,
    BUSY stays high, and the retry rises from the visit after it.
    """

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        hooks = CycleHooks(tb)
        ratios = [16] * NUM_CLUSTERS
        volt_timeout = 40
        await program(tb, errors, ratios, volt_timeout=volt_timeout, drain=DRAIN_LONG)
        old = bank()
        before = tb.regs.table_commits

        tb.regulators.set_mode(0, NEVER)
        since = tb.cycle
        ratios[0] = 24
        await set_ratios(tb, ratios)
        first = await wait_rise(tb, tb.regulators, 0, since)
        step = abs(first.payload[0] - rail_code(old, 0, 16))
        timeout = expiry_visit(tb, first.req_cycle, fixed(volt_timeout + step))
        hooks.at(timeout + 1, acknowledge(tb.regulators, 0, stuck=True))
        stale = stale_visit(tb, max(timeout + 2 * VISIT_CYCLES, tb.cycle + WRITE_MARGIN))
        hooks.at(stale - SYNC_CYCLES, release(tb.regulators, 0, NORMAL))
        await commit_for(tb, stale, table_writes(HIGHER_TABLE))
        busy = await state_word(tb, stale + 4)
        await tb.until(stale + 2 * VISIT_CYCLES + 2)
        check_commit(tb, errors, before, stale)

        if first.req_fall_cycle != timeout + 1:
            errors.append(f"rail request from cycle {first.req_cycle} fell in cycle "
                          f"{first.req_fall_cycle}, expected the timeout at the visit in cycle "
                          f"{timeout}")
        if not busy >> BUSY_BIT & 1:
            errors.append(f"DVFS_STATE 0x{busy:08x} in cycle {stale + 4}, the restarted drain keeps "
                          f"cluster 0 busy")
        modelled = model_bits(tb, range(stale - 1, stale + VISIT_CYCLES + 2), BUSY_BIT)
        if modelled != [1] * len(modelled):
            errors.append(f"model BUSY of cluster 0 {modelled} from cycle {stale - 1}, spec all high")
        seen = raised(tb, 0, first.req_cycle + 1)
        if seen[:1] != [(stale + VISIT_CYCLES + 1, "volt", first.payload[0])]:
            errors.append(f"cluster 0 requests {seen}, expected the retry to {first.payload[0]} "
                          f"from the visit in cycle {stale + VISIT_CYCLES}")
        await wait_quiet(tb, errors)
        state = await tb.read("DVFS_STATE")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[0]
        if applied != 24 or state >> FAULT_BIT & 1:
            errors.append(f"cluster 0 at ratio {applied} with DVFS_STATE 0x{state:08x}, expected "
                          f"24 and no fault")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


@test()
class StaleVisitRestartedDrainHeld(ChbTest):
    """A lock that rises again after the stale visit keeps the restarted drain running.

    The frequency lower of cluster 0 times out on a silent PLL, whose late
    lock falls in cycle stale - 2 and rises again in cycle stale + 1. The
    DRAIN_TIME committed with the table is 2^K times the ticks that the
    first drain counted before the stale visit, so a drain that kept its E
    would expire stuck at the next tick visit. The restarted one does not,
    and the retry rises from the first visit that sees the lock low.
    """

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        hooks = CycleHooks(tb)
        ratios = [16] * NUM_CLUSTERS
        pll_timeout = 40
        await program(tb, errors, ratios, pll_timeout=pll_timeout, drain=DRAIN_LONG)
        before = tb.regs.table_commits

        tb.plls.set_mode(0, NEVER)
        since = tb.cycle
        ratios[0] = 12
        await set_ratios(tb, ratios)
        first = await wait_rise(tb, tb.plls, 0, since)
        timeout = expiry_visit(tb, first.req_cycle, fixed(pll_timeout))
        hooks.at(timeout + 1, acknowledge(tb.plls, 0, stuck=True))
        stale = stale_visit(tb, max(timeout + TICK_CYCLES + 1, tb.cycle + WRITE_MARGIN))
        counted = (stale - timeout - 1) // TICK_CYCLES
        drain = counted * TICK_VISITS
        tick = next_tick_visit(tb, stale)
        hooks.at(stale - SYNC_CYCLES, release(tb.plls, 0, NEVER))
        hooks.at(stale + 1, acknowledge(tb.plls, 0, stuck=True))
        hooks.at(tick + VISIT_CYCLES - SYNC_CYCLES, release(tb.plls, 0, NORMAL))
        await commit_for(tb, stale, table_writes(HIGHER_TABLE) + [("DVFS_DRAIN", drain)])
        await tb.until(tick + 2 * VISIT_CYCLES + 2)
        check_commit(tb, errors, before, stale)

        if first.req_fall_cycle != timeout + 1:
            errors.append(f"PLL request from cycle {first.req_cycle} fell in cycle "
                          f"{first.req_fall_cycle}, expected the timeout at the visit in cycle "
                          f"{timeout}")
        stuck = model_bits(tb, range(tick + 1, tick + 3), STUCK_BIT)
        if any(stuck):
            errors.append(f"model stuck flag {stuck} after the tick visit in cycle {tick}")
        seen = raised(tb, 0, first.req_cycle + 1)
        retry = tick + VISIT_CYCLES
        if seen[:1] != [(retry + 1, "freq", first.payload[0])]:
            errors.append(f"cluster 0 requests {seen}, expected the retry to {first.payload[0]} "
                          f"from the visit in cycle {retry}, the first to see the lock low")
        await wait_quiet(tb, errors)
        state = await tb.read("DVFS_STATE")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[0]
        if applied != 12 or state & (0xFF << FAULT_BIT | 0xFF << STUCK_BIT):
            errors.append(f"cluster 0 at ratio {applied} with DVFS_STATE 0x{state:08x}, expected 12 "
                          f"and neither fault nor stuck")
        self.logger.info(f"timeout at {timeout}, stale visit {stale}, {counted} ticks counted, "
                         f"DRAIN_TIME {drain}, next tick visit {tick}")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# Fault clear and timeout setting at the stale visit
# ============================================================================
@test()
class StaleVisitAppliesFaultClear(ChbTest):
    """A DVFS_FAULT pulse in the cycle before the stale visit clears cluster 0 there.

    The fault flag is low from cycle stale + 1, and the cleared cluster
    raises its rail for the new bank from the visit after the stale one.
    """

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios, volt_timeout=8)
        old, new = bank(), bank(HIGHER_TABLE)
        before = tb.regs.table_commits

        tb.regulators.set_mode(0, NEVER)
        ratios[0] = 24
        await set_ratios(tb, ratios)
        for _ in range(40):
            await tb.cycles(TICK_CYCLES // 2)
            if (await tb.read("DVFS_FAULT")) & 1:
                break
        await wait_quiet(tb, errors)
        if not (await tb.read("DVFS_FAULT")) & 1:
            errors.append("cluster 0 did not fault on its silent regulator")
        tb.regulators.set_mode(0, NORMAL)

        stale = stale_visit(tb, tb.cycle + 2 * COMMIT_LEAD)
        since = tb.cycle
        await commit_for(tb, stale, table_writes(HIGHER_TABLE))
        await tb.apb.write_accepted_in(stale - SYNC_CYCLES, DVFS_FAULT_ADDR, 1)
        held, _ = await tb.apb.read_accepted_in(stale + 1, DVFS_FAULT_ADDR)
        cleared, _ = await tb.apb.read_accepted_in(stale + 3, DVFS_FAULT_ADDR)
        await tb.until(stale + 2 * VISIT_CYCLES + 2)
        check_commit(tb, errors, before, stale)

        if not held & 1 or cleared & 1:
            errors.append(f"DVFS_FAULT 0x{held:02x} in cycle {stale} and 0x{cleared:02x} in cycle "
                          f"{stale + 2}, the pulse in cycle {stale - 1} clears cluster 0 at the "
                          f"visit in cycle {stale}")
        modelled = model_bits(tb, (stale, stale + 1), FAULT_BIT)
        if modelled != [1, 0]:
            errors.append(f"model fault flag of cluster 0 {modelled} in cycles {stale} and "
                          f"{stale + 1}, spec [1, 0]")
        codes = core_codes(old, 0, 16)
        code = rail_code(new, 0, 24, highs=codes)
        seen = raised(tb, 0, since)
        if seen[:1] != [(stale + VISIT_CYCLES + 1, "volt", code)]:
            errors.append(f"cluster 0 requests {seen}, expected the rail to {code} from the visit in "
                          f"cycle {stale + VISIT_CYCLES}")
        await wait_quiet(tb, errors)
        applied = (await read_bytes(tb, "DVFS_RATIO"))[0]
        if applied != 24:
            errors.append(f"cluster 0 at ratio {applied} after the clear, expected 24")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


@test()
class StaleTickVisitOldTimeout(ChbTest):
    """PLL_TIMEOUT lowered on the boundary before a stale tick visit of cluster 0.

    The stale visit is a tick visit, in a cycle count that is a multiple of
    1280. The lower of cluster 0 has counted two ticks there, so E x 2^K is
    64, between the new bound of 40 and the old one of 100. It is checked
    against the old bound at the stale visit and times out by the new one
    at the next tick visit.
    """

    OLD_BOUND = 100
    NEW_BOUND = 40

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios, pll_timeout=self.OLD_BOUND)
        before = tb.regs.table_commits
        span = EPOCH_CYCLES * TICK_CYCLES // 64
        stale = tb.clock.release_cycle + (local(tb, tb.cycle) // span + 2) * span
        assert local(tb, stale) % TICK_CYCLES == 0 and local(tb, stale) % EPOCH_CYCLES == 0

        # The lower starts at the visit in epoch cycle 8 two epochs before
        tb.plls.set_mode(0, NEVER)
        ratios[0] = 12
        start = stale - 2 * EPOCH_CYCLES
        await commit_for(tb, start, manual_writes(ratios))
        first = await wait_rise(tb, tb.plls, 0, start - 1)
        if first.req_cycle != start + VISIT_CYCLES + 1:
            errors.append(f"PLL request rose in cycle {first.req_cycle}, expected "
                          f"{start + VISIT_CYCLES + 1}")
        counted = sum(1 for cycle in range(first.req_cycle, stale)
                      if local(tb, cycle) % TICK_CYCLES == 0)
        assert self.NEW_BOUND <= counted * TICK_VISITS < self.OLD_BOUND, (
            f"{counted} ticks counted before the stale visit")

        await commit_for(tb, stale, table_writes(HIGHER_TABLE)
                         + [("DVFS_TIMEOUT", (self.NEW_BOUND << 16) | 1024)])
        await tb.until(stale + 2)
        tb.plls.set_mode(0, NORMAL)
        expiry = expiry_visit(tb, first.req_cycle,
                              stepped([(0, self.OLD_BOUND), (stale, self.NEW_BOUND)]))
        fall = await wait_fall(tb, first)
        check_commit(tb, errors, before, stale)
        if expiry != stale + TICK_CYCLES or fall != expiry + 1:
            errors.append(f"PLL request from cycle {first.req_cycle} fell in cycle {fall}, expected "
                          f"the tick visit in cycle {stale + TICK_CYCLES} after the stale one "
                          f"(expiry {expiry})")
        await wait_quiet(tb, errors)
        state = await tb.read("DVFS_STATE")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[0]
        shakes = raised(tb, 0, first.req_cycle)
        if applied != 12 or state >> FAULT_BIT & 1 or [rail for _, rail, _ in shakes[:2]] != ["freq"] * 2:
            errors.append(f"cluster 0 at ratio {applied}, DVFS_STATE 0x{state:08x}, requests "
                          f"{shakes}, expected one timeout, a retry that locks and ratio 12")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# External cap around the visit
# ============================================================================
@test()
class ExtCapAroundVisit(ChbTest):
    """ext_throttle_in raised and dropped so that ext_active_i changes in a visit cycle.

    The pin change in cycle k reaches ext_active_i in cycle k + 3. Cluster 4,
    visited in cycle k + 4, reads it at once, and cluster 3, visited in
    cycle k + 3, one round later. Every cluster lowers its frequency to
    EXT_RATIO from the first visit that reads the cap, and raises its rail
    again from the first visit that reads it cleared.
    """

    EXT_RATIO = 20

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        ratios = [48] * NUM_CLUSTERS
        await tb.write("THERMAL_CTRL", THERMAL_DEFAULT | EXT_IN_ENABLE)
        await program(tb, errors, ratios)
        await tb.write("DVFS_CAP_RATIO", (self.EXT_RATIO << 16) | (40 << 8) | 12)
        await tb.commit_and_wait()
        await wait_quiet(tb, errors)
        settings = bank()

        for level in (1, 0):
            pin = next_visit(tb, 0, tb.cycle + 16)
            tb.sensors.at(pin, lambda level=level: tb.sensors.set_ext_throttle(level))
            active = pin + EXT_ACTIVE_DELAY
            await tb.until(active + 2 * VISIT_CYCLES + 2)
            for cluster in range(NUM_CLUSTERS):
                visit = acting_visit(tb, cluster, active)
                seen = raised(tb, cluster, pin)
                if level:
                    want = (visit + 1, "freq", self.EXT_RATIO)
                else:
                    want = (visit + 1, "volt",
                            rail_code(settings, cluster, 48,
                                      highs=core_codes(settings, cluster, self.EXT_RATIO)))
                if seen[:1] != [want]:
                    errors.append(f"pin {level} in cycle {pin}: cluster {cluster} requests {seen[:2]}, "
                                  f"expected {want} from the visit in cycle {visit}")
            await wait_quiet(tb, errors)
            expected = [self.EXT_RATIO if level else 48] * NUM_CLUSTERS
            applied = await read_bytes(tb, "DVFS_RATIO")
            if applied != expected:
                errors.append(f"ratios {applied} with the pin at {level}, expected {expected}")
        errors.extend(await tb.compare_status(VISIT_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# Waits
# ============================================================================
async def wait_rise(tb, responders, channel, since, limit=6000):
    for _ in range(limit):
        for shake in responders.handshakes(channel):
            if shake.req_cycle is not None and shake.req_cycle >= since:
                return shake
        await tb.cycles(1)
    raise AssertionError(f"channel {channel} raised no request in {limit} cycles from {since}")


async def wait_fall(tb, shake, limit=20000):
    for _ in range(limit):
        if shake.req_fall_cycle is not None:
            return shake.req_fall_cycle
        await tb.cycles(1)
    raise AssertionError(f"request from cycle {shake.req_cycle} never fell")
