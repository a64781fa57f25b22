# ============================================================================
# test_core_rails.py : per-core voltage domains of the DVFS sequencer
# ============================================================================

import random

import cocotb

from model.dvfs import CORES_PER_CLUSTER, TICK_SHIFT, need
from tb import (DOUBLE, LATE, MISS_FIRST, NEVER, NORMAL, NUM_CLUSTERS, NUM_CORES, STUCK, ChbTest,
                Handshake, test)
from tb.failures import raise_failures, tally
from tb.ordering import (CORE_NEED, CORE_RAISE, HANDSHAKE, ONE_REQUEST, RAIL_DROPOUT, OrderingProbe,
                         replay, violation_lines)

SEED_CORE_SWEEP = 0x5EED_0601

VISIT_CYCLES = 8
TICK_CYCLES  = VISIT_CYCLES << TICK_SHIFT
EPOCH_CYCLES = 320
CTRL_ADDR    = 0x004
TABLE_BIT    = 0x2
BOOT_CORE    = 64
SAFE_RATIO   = 12
EMERG_CODE   = 10
DROOP_STUCK  = 7

# Ratio 8 + 4 i at code 70 + 10 i, so ratio 20 needs 100 and ratio 24 needs 110
TABLE = [(8 + 4 * index, 70 + 10 * index) for index in range(16)]

# Every need 6 codes higher
HIGHER_TABLE = [(ratio, vcode + 6) for ratio, vcode in TABLE]

# Every trim from -8 to 7 twice, both signs in every cluster
TRIMS = [(5 * core) % 16 - 8 for core in range(NUM_CORES)]
DROPOUT = 10

CORE_STATUS = (["DVFS_STATE", "DVFS_RATIO_LO", "DVFS_RATIO_HI", "DVFS_VCODE_LO", "DVFS_VCODE_HI",
                "DVFS_CORE_REQ", "DVFS_CORE_UNCERTAIN", "DVFS_CORE_CAUSE", "DVFS_TIMEOUT_COUNT"]
               + [f"DVFS_CORE_VCODE{cluster}" for cluster in range(NUM_CLUSTERS)])


def bank(table=TABLE, trims=TRIMS, dropout=DROPOUT):
    return {"op_ratio": [ratio for ratio, _ in table], "op_vcode": [vcode for _, vcode in table],
            "core_trim": list(trims), "dropout": dropout}


def cores_of(cluster):
    return range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))


def core_codes(settings, cluster, ratio):
    """c_n of every core of the cluster at ratio, limited to 0 to 255."""
    return tuple(min(255, max(0, need(settings, ratio) + settings["core_trim"][core]))
                 for core in cores_of(cluster))


def rail_code(settings, cluster, ratio, highs=None):
    """V, with `highs` the higher bounds of the cores (their codes when settled)."""
    codes = core_codes(settings, cluster, ratio)
    highs = codes if highs is None else highs
    top = max(max(code, high) for code, high in zip(codes, highs))
    return min(255, max(need(settings, ratio), top + settings["dropout"]))


# ============================================================================
# Settings and waits
# ============================================================================
def trim_words(trims):
    words = []
    for word in range(NUM_CORES // 8):
        words.append(sum((trims[8 * word + index] & 0xF) << (4 * index) for index in range(8)))
    return words


async def write_bank(tb, table=TABLE, trims=TRIMS, dropout=DROPOUT):
    for index, (ratio, vcode) in enumerate(table):
        await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)
    for index, word in enumerate(trim_words(trims)):
        await tb.write(f"CORE_TRIM{index}", word)
    await tb.write("DVFS_DROPOUT", dropout)


async def set_manual_ratios(tb, ratios, commit=True):
    """Write the manual ratios and, with `commit`, return once they are active."""
    await tb.write("MANUAL_RATIO_LO", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[:4])))
    await tb.write("MANUAL_RATIO_HI", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[4:])))
    if commit:
        await tb.commit_and_wait()


async def program(tb, errors, ratios, table=TABLE, trims=TRIMS, dropout=DROPOUT, core_timeout=1024,
                  core_slew=0, volt_timeout=1024, pll_timeout=1024, drain=40, safe=SAFE_RATIO):
    """Program the bank and timeouts, let every cluster settle and give the plant the dropout."""
    await write_bank(tb, table, trims, dropout)
    await tb.write("DVFS_CORE", (core_slew << 16) | core_timeout)
    await tb.write("DVFS_TIMEOUT", (pll_timeout << 16) | volt_timeout)
    await tb.write("DVFS_DRAIN", drain)
    await tb.write("DVFS_CAP_RATIO", (40 << 16) | (40 << 8) | safe)
    await set_manual_ratios(tb, ratios, commit=False)
    await tb.write("DVFS_CTRL", 1)
    await tb.commit_and_wait()
    await wait_quiet(tb, errors)

    # The boot rail has no headroom over the boot core code, so the plant takes the
    # programmed dropout only once the rails have risen above the cores
    tb.plant.config.core_dropout = dropout


async def start_checkers(tb):
    """Start the scoreboards, and the ordering monitor from a fresh reset so it sees the release."""
    probe = OrderingProbe(tb.dut)
    probe.attach(tb.clock)
    await tb.reset()
    tb.fast_path.start()
    tb.release.start()
    tb.dvfs.start()
    tb.irq.start()
    return probe.monitor


def finish(test, tb, errors, monitor):
    """Fail with every failing checker, one line per kind."""
    for line in errors[:30]:
        test.logger.error(line)
    for violation in monitor.violations[:20]:
        test.logger.error(f"ordering: {violation}")
    test.logger.info(f"{monitor.requests} requests seen by the ordering monitor, "
                     f"{len(tb.core_regulators.log)} core handshakes, "
                     f"{tb.plant.supply_checks} cycles of supply checks")
    lines = []
    for board in (tb.dvfs, tb.supply, tb.fast_path, tb.release, tb.irq):
        lines += board.check_report()
    lines += violation_lines(monitor.violations)
    if not monitor.requests:
        lines.append("ordering: nothing compared: the ordering monitor saw no request")
    lines += tally("test", (("directed check failed", line) for line in errors)).lines()
    raise_failures(lines)


async def wait_quiet(tb, errors, limit=40000):
    """Wait until no request is high and the model has had nothing pending for four visits."""
    quiet = 0
    dut = tb.dut
    for _ in range(limit // VISIT_CYCLES):
        busy = any(state.busy or state.retry for state in tb.dvfs.model.clusters)
        busy = busy or int(dut.volt_req.value) or int(dut.freq_req.value) or int(dut.core_vreq.value)
        quiet = 0 if busy else quiet + 1
        if quiet >= 4:
            return
        await tb.cycles(VISIT_CYCLES)
    errors.append(f"DVFS did not settle within {limit} cycles")


async def wait_commit(tb):
    """Return in cycle 0 of the epoch after the pending commits have been made."""
    while tb.regs.commit_pending:
        await tb.clock.until_epoch_cycle(0)


async def wait_for(tb, condition, what, limit=40000):
    for _ in range(limit):
        if condition():
            return tb.cycle
        await tb.cycles(1)
    raise AssertionError(f"{what} not seen within {limit} cycles")


def steps(tb, cluster, since):
    """Requests of the cluster from cycle `since` in order: ("volt", code), ("freq", ratio) and
    ("core", payloads), a core step with None for the cores that take no part."""
    found = [(shake.req_cycle, "volt", shake.payload[0]) for shake in tb.regulators.handshakes(cluster)
             if shake.req_cycle is not None and shake.req_cycle >= since]
    found += [(shake.req_cycle, "freq", shake.payload[0]) for shake in tb.plls.handshakes(cluster)
              if shake.req_cycle is not None and shake.req_cycle >= since]
    groups = {}
    for index, core in enumerate(cores_of(cluster)):
        for shake in tb.core_regulators.handshakes(core):
            if shake.req_cycle is not None and shake.req_cycle >= since:
                groups.setdefault(shake.req_cycle, [None] * CORES_PER_CLUSTER)[index] = shake.payload[0]
    found += [(cycle, "core", tuple(payloads)) for cycle, payloads in groups.items()]
    return [(rail, value) for _, rail, value in sorted(found)]


def core_handshakes(tb, core, since):
    return [shake for shake in tb.core_regulators.handshakes(core)
            if shake.req_cycle is not None and shake.req_cycle >= since]


async def read_bytes(tb, name):
    word = await tb.read(f"{name}_LO") | (await tb.read(f"{name}_HI") << 32)
    return [(word >> (8 * cluster)) & 0xFF for cluster in range(NUM_CLUSTERS)]


async def core_vcodes(tb, cluster):
    word = await tb.read(f"DVFS_CORE_VCODE{cluster}")
    return tuple((word >> (8 * index)) & 0xFF for index in range(CORES_PER_CLUSTER))


async def check_settled(tb, errors, settings, ratios):
    """Applied ratio, rail and core codes of every cluster as the specification gives them."""
    applied = await read_bytes(tb, "DVFS_RATIO")
    rails = await read_bytes(tb, "DVFS_VCODE")
    for cluster in range(NUM_CLUSTERS):
        codes = await core_vcodes(tb, cluster)
        ratio = ratios[cluster]
        expected = (ratio, rail_code(settings, cluster, ratio), core_codes(settings, cluster, ratio))
        seen = (applied[cluster], rails[cluster], codes)
        if seen != expected:
            errors.append(f"cluster {cluster} settled at (ratio, rail, cores) {seen}, expected {expected}")


def boundary_after(tb, cycle):
    """Last cycle (319) of the epoch that holds `cycle`."""
    release = tb.clock.release_cycle
    return release + ((cycle - release) // EPOCH_CYCLES + 1) * EPOCH_CYCLES - 1


# ============================================================================
# Raises and lowers
# ============================================================================
@test()
class CoreRaiseLowerExample(ChbTest):
    """The raise from ratio 20 to 24 and the lower back, cluster 1 with trims 0, -4, 2 and 0."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        trims = list(TRIMS)
        trims[4:8] = [0, -4, 2, 0]
        settings = bank(trims=trims)
        ratios = [16] * NUM_CLUSTERS
        ratios[1] = 20
        await program(tb, errors, ratios, trims=trims)
        await check_settled(tb, errors, settings, ratios)
        if await core_vcodes(tb, 1) != (100, 96, 102, 100):
            errors.append("cluster 1 cores not at 100, 96, 102 and 100 at ratio 20")

        since = tb.cycle
        ratios[1] = 24
        await set_manual_ratios(tb, ratios)
        await wait_quiet(tb, errors)
        seen = steps(tb, 1, since)
        expected = [("volt", 122), ("core", (110, 106, 112, 110)), ("freq", 24)]
        if seen != expected:
            errors.append(f"raise to 24: {seen}, expected {expected}")

        since = tb.cycle
        ratios[1] = 20
        await set_manual_ratios(tb, ratios)
        await wait_quiet(tb, errors)
        seen = steps(tb, 1, since)
        expected = [("freq", 20), ("core", (100, 96, 102, 100)), ("volt", 112)]
        if seen != expected:
            errors.append(f"lower to 20: {seen}, expected {expected}")
        await check_settled(tb, errors, settings, ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


@test()
class CoreSweepWholeTable(ChbTest):
    """Random manual targets over the whole table, trims from -8 to 7 and a dropout of 10."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_CORE_SWEEP)
        monitor = await start_checkers(tb)
        for core in range(NUM_CORES):
            tb.core_regulators.delay[core] = rng.randrange(2, 40)
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.delay[cluster] = rng.randrange(2, 30)
            tb.plls.delay[cluster] = rng.randrange(2, 30)
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios)

        # Every entry of the table as a target of every cluster, in a shuffled order
        orders = []
        for _ in range(NUM_CLUSTERS):
            order = [ratio for ratio, _ in TABLE]
            rng.shuffle(order)
            orders.append(order)
        for round_index in range(len(TABLE)):
            ratios = [orders[cluster][round_index] for cluster in range(NUM_CLUSTERS)]
            await set_manual_ratios(tb, ratios)
            await tb.cycles(rng.randrange(100, 900))
            errors.extend(await tb.compare_status(CORE_STATUS))
        await wait_quiet(tb, errors)
        await check_settled(tb, errors, bank(), ratios)

        # Every raise took rail, cores, PLL and every lower the reverse, as far as each ran
        for cluster in range(NUM_CLUSTERS):
            rails = [rail for rail, _ in steps(tb, cluster, 0)]
            if "core" not in rails:
                errors.append(f"cluster {cluster} made no core step")
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


@test()
class TrimCommitRaisesOneCore(ChbTest):
    """A trim commit that raises one core at the present ratio steps that core alone."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        ratios[3] = 40
        await program(tb, errors, ratios)

        # The core of cluster 3 with the highest trim (4) goes to 7, so the rail is short first
        trims = list(TRIMS)
        highest = max(cores_of(3), key=lambda core: TRIMS[core])
        assert TRIMS[highest] <= 4
        trims[highest] = 7
        settings = bank(trims=trims)
        since = tb.cycle
        await write_bank(tb, trims=trims)
        await tb.commit_and_wait()
        await wait_quiet(tb, errors)

        seen = steps(tb, 3, since)
        codes = core_codes(settings, 3, 40)
        payloads = tuple(codes[index] if core == highest else None
                         for index, core in enumerate(cores_of(3)))
        expected = [("core", payloads)]
        old_rail = rail_code(bank(), 3, 40)
        new_rail = rail_code(settings, 3, 40)
        if new_rail > old_rail:
            expected.insert(0, ("volt", new_rail))
        if seen != expected:
            errors.append(f"after the trim commit of core {highest}: {seen}, expected {expected}")
        for cluster in range(NUM_CLUSTERS):
            if cluster != 3 and steps(tb, cluster, since):
                errors.append(f"cluster {cluster} moved after a trim commit of cluster 3")
        await check_settled(tb, errors, settings, ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# Table commit during a core step
# ============================================================================
async def commit_during_step(test, tb, errors, raise_step):
    """A table commit written while a slow core step runs is made at the first boundary after the
    step has completed, and CTRL.TABLE reads 1 at every boundary before."""
    cluster = 5
    slow = CORES_PER_CLUSTER * cluster + 2
    ratios = [16] * NUM_CLUSTERS
    ratios[cluster] = 16 if raise_step else 48
    await program(tb, errors, ratios)
    tb.core_regulators.delay[slow] = 3 * EPOCH_CYCLES

    since = tb.cycle
    ratios[cluster] = 48 if raise_step else 16
    await set_manual_ratios(tb, ratios)
    await wait_for(tb, lambda: int(tb.dut.core_vreq.value) >> slow & 1, f"core {slow} request")
    step_start = tb.cycle

    # Core status during the step, against the model and with the slow request showing
    errors.extend(await tb.compare_status(CORE_STATUS))
    if not await tb.read("DVFS_CORE_REQ") >> slow & 1:
        errors.append(f"DVFS_CORE_REQ does not show the request of core {slow} in flight")
    await write_bank(tb, table=HIGHER_TABLE)
    await tb.commit()
    written = tb.apb.last.cycle

    # CTRL.TABLE after each boundary at which the slow request is still high
    boundaries = 0
    boundary = boundary_after(tb, tb.cycle + 4)
    while True:
        await tb.until(boundary)
        if not int(tb.dut.core_vreq.value) >> slow & 1:
            break
        word, _ = await tb.apb.read_accepted_in(boundary + 3, CTRL_ADDR)
        if not word & TABLE_BIT:
            errors.append(f"CTRL 0x{word:x} after the boundary ending cycle {boundary}, the table "
                          f"commit was made during the core step")
        boundaries += 1
        boundary += EPOCH_CYCLES
    if not boundaries:
        errors.append("the core step ended before a boundary, the hold is not exercised")
    tb.core_regulators.delay[slow] = 4

    # The commit is made at the first boundary after the step has completed
    shake = core_handshakes(tb, slow, since)[0]
    await wait_for(tb, lambda: shake.req_fall_cycle is not None, f"end of the core {slow} request")
    made = boundary_after(tb, shake.req_fall_cycle)
    word, _ = await tb.apb.read_accepted_in(max(made, tb.cycle + 2) + 3, CTRL_ADDR)
    if word & TABLE_BIT:
        errors.append(f"CTRL 0x{word:x} in cycle {tb.apb.last.cycle - 1}, the table commit is still "
                      f"pending after the step ended in cycle {shake.req_fall_cycle}")
    await wait_quiet(tb, errors)
    await check_settled(tb, errors, bank(table=HIGHER_TABLE), ratios)
    seen = steps(tb, cluster, since)
    test.logger.info(f"step from cycle {step_start}, commit written in cycle {written}, "
                     f"{boundaries} held boundaries, requests {seen}")
    errors.extend(await tb.compare_status(CORE_STATUS))


@test()
class CommitHeldByCoreStepUp(ChbTest):
    """A table commit during a core raise waits for the step."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        await commit_during_step(self, tb, errors, raise_step=True)
        finish(self, tb, errors, monitor)


@test()
class CommitHeldByCoreStepDown(ChbTest):
    """A table commit during a core lower waits for the step."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        await commit_during_step(self, tb, errors, raise_step=False)
        finish(self, tb, errors, monitor)


@test()
class TrimCommitHeldByCoreStep(ChbTest):
    """A trim commit during a core raise waits for the step, then raises the trimmed core."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 6
        slow = CORES_PER_CLUSTER * cluster
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios)
        tb.core_regulators.delay[slow] = 2 * EPOCH_CYCLES

        since = tb.cycle
        ratios[cluster] = 32
        await set_manual_ratios(tb, ratios)
        await wait_for(tb, lambda: int(tb.dut.core_vreq.value) >> slow & 1, f"core {slow} request")
        trims = list(TRIMS)
        trims[slow + 1] = min(7, TRIMS[slow + 1] + 5)
        await write_bank(tb, trims=trims)
        await tb.commit()
        step = core_handshakes(tb, slow, since)[0]
        await wait_for(tb, lambda: step.req_fall_cycle is not None, f"end of the core {slow} request")
        tb.core_regulators.delay[slow] = 4
        await wait_commit(tb)
        await wait_quiet(tb, errors)
        if step.req_fall_cycle is None:
            errors.append(f"core {slow} step never ended")
        else:
            # No core of the cluster moves to the new trim before the step has ended
            for core in cores_of(cluster):
                for shake in core_handshakes(tb, core, since):
                    if shake.req_cycle < step.req_fall_cycle and shake.req_cycle != step.req_cycle:
                        errors.append(f"core {core} request in cycle {shake.req_cycle} during the "
                                      f"step that ended in cycle {step.req_fall_cycle}")
        await check_settled(tb, errors, bank(trims=trims), ratios)
        self.logger.info(f"requests of cluster {cluster}: {steps(tb, cluster, since)}")
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# Second table commit before the cores have followed
# ============================================================================
RAIL_LATE_CYCLES = 150


@test()
class SecondCommitBeforeCoresFollow(ChbTest):
    """A table commit raises the need of the running ratio 16 of cluster 3 while its target is 24,
    and a second table commit is written while the rail raise runs. The plant must never see a
    core below its need plus trim at the running ratio."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 3
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios)

        # First commit: every need 6 codes higher and a target above the running ratio, with a
        # slow rail so that the second commit is written before the core step can start
        tb.regulators.set_mode(cluster, LATE, delay=RAIL_LATE_CYCLES)
        since = tb.cycle
        ratios[cluster] = 24
        await write_bank(tb, table=HIGHER_TABLE)
        await set_manual_ratios(tb, ratios, commit=False)
        await tb.commit_and_wait()
        first = tb.cycle

        # Second commit: one trim of cluster 6
        trims = list(TRIMS)
        trims[24] = min(7, TRIMS[24] + 1)
        await tb.write("CORE_TRIM3", trim_words(trims)[3])
        await tb.commit()
        second = tb.apb.last.cycle

        # The hazard holds only if the rail raise ends while the second commit is pending
        await wait_for(tb, lambda: any(shake.req_fall_cycle is not None
                                       for shake in tb.regulators.handshakes(cluster)
                                       if shake.req_cycle >= since), f"rail raise of cluster {cluster}")
        raise_end = next(shake.req_fall_cycle for shake in tb.regulators.handshakes(cluster)
                         if shake.req_cycle >= since and shake.req_fall_cycle is not None)
        if not tb.regs.table_pending_in(raise_end):
            errors.append(f"the rail raise of cluster {cluster} ended in cycle {raise_end} with no "
                          f"table commit pending, so the second commit held nothing back")
        tb.regulators.set_mode(cluster, NORMAL)
        await wait_commit(tb)
        await wait_quiet(tb, errors)

        self.logger.info(f"first commit active from cycle {first}, second written in cycle {second}, "
                         f"rail raise ended in cycle {raise_end}, requests of cluster {cluster}: "
                         f"{steps(tb, cluster, since)}")
        await check_settled(tb, errors, bank(table=HIGHER_TABLE, trims=trims), ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# Timeouts, faults and stuck dones
# ============================================================================
CORE_TIMEOUT = 64


def timeout_window(step):
    """Cycles a core request that times out is high for, as (more than, at most)."""
    ticks = -(-(CORE_TIMEOUT + step) // (1 << TICK_SHIFT))
    return NUM_CLUSTERS * (1 << TICK_SHIFT) * ticks, NUM_CLUSTERS * (1 << TICK_SHIFT) * (ticks + 1)


@test()
class CoreTimeoutRetrySucceeds(ChbTest):
    """One core of a group step misses its first request, times out and completes on the retry."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 1
        late = CORES_PER_CLUSTER * cluster + 1
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios, core_timeout=CORE_TIMEOUT)
        old = core_codes(bank(), cluster, 16)

        tb.core_regulators.set_mode(late, MISS_FIRST)
        since = tb.cycle
        ratios[cluster] = 40
        await set_manual_ratios(tb, ratios)
        first = (await wait_for_shakes(tb, late, since, 1))[0]
        await wait_for(tb, lambda: first.req_fall_cycle is not None, "timeout of the first request")

        # Uncertain and cause while the drain and retry run
        await tb.cycles(2)
        errors.extend(await tb.compare_status(CORE_STATUS))
        shakes = await wait_for_shakes(tb, late, since, 2)
        await wait_quiet(tb, errors)
        shakes = core_handshakes(tb, late, since)
        retry = shakes[1]
        if retry.payload != first.payload:
            errors.append(f"retry payload {retry.payload}, first {first.payload}")
        others = [shake for core in cores_of(cluster) if core != late
                  for shake in core_handshakes(tb, core, since)]
        if len(shakes) != 2 or any(shake.req_cycle != first.req_cycle for shake in others):
            errors.append(f"core {late} had {len(shakes)} requests, the others "
                          f"{[shake.req_cycle for shake in others]}, the retry is for core {late} alone")
        low, high = timeout_window(abs(first.payload[0] - old[1]))
        length = first.req_fall_cycle - first.req_cycle
        if not low < length <= high:
            errors.append(f"core {late} timed out after {length} cycles, expected more than {low} "
                          f"and at most {high}")
        seen = steps(tb, cluster, since)
        if seen[-1] != ("freq", 40) or [rail for rail, _ in seen].count("freq") != 1:
            errors.append(f"requests {seen}, the frequency is raised once, after the retry")
        state = tb.dvfs.model.clusters[cluster]
        if state.fault or not state.cores[1].cause:
            errors.append(f"model fault {state.fault}, cause {[core.cause for core in state.cores]}")
        await check_settled(tb, errors, bank(), ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


async def wait_for_shakes(tb, core, since, count, limit=40000):
    for _ in range(limit):
        shakes = core_handshakes(tb, core, since)
        if len(shakes) >= count:
            return shakes
        await tb.cycles(1)
    raise AssertionError(f"core {core} raised fewer than {count} requests")


def tick_visits(tb, cluster, edge, count):
    """Cycles of the first `count` tick visits of the cluster after edge `edge` (a visit cycle)."""
    release = tb.clock.release_cycle
    local = edge - release
    tick = VISIT_CYCLES << TICK_SHIFT
    first = ((local - cluster) // tick + 1) * tick + cluster
    return [release + first + index * tick for index in range(count)]


@test()
class CoreDoneAtExpiryVisit(ChbTest):
    """One core of a step completes at the tick visit at which the bound of the other core alone
    has expired. G still counts the completing core there, so the other times out a tick later."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 0
        silent, late = 1, 0
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios, core_timeout=CORE_TIMEOUT, core_slew=4)

        # Trims of core 1 up by 1 and core 0 up by 7: G << 4 is 16 or 112 visits
        trims = list(TRIMS)
        trims[silent] += 1
        trims[late] += 7
        tb.core_regulators.set_mode(silent, NEVER)
        tb.core_regulators.set_mode(late, NEVER)
        since = tb.cycle
        await write_bank(tb, trims=trims)
        await tb.commit_and_wait()
        step = (await wait_for_shakes(tb, late, since, 1))[0]
        alone = -(-(CORE_TIMEOUT + (1 << 4)) // (1 << TICK_SHIFT))
        both = -(-(CORE_TIMEOUT + (7 << 4)) // (1 << TICK_SHIFT))
        visits = tick_visits(tb, cluster, step.req_cycle - 1, both + 2)
        target = visits[alone]

        # The late done is raised so that the visit in cycle `target` sees it first
        responders = tb.core_regulators

        def acknowledge(cycle):
            if cycle == target - 2:
                responders.mode[late] = NORMAL
                responders.phase[late] = "acked"
                responders.ack[late] = 1
                step.ack_cycle = cycle
                responders.moved(cycle, late, step.payload, 0)
                responders.completed(late, step.payload)

        tb.clock.drivers.insert(0, acknowledge)
        first = core_handshakes(tb, silent, step.req_cycle)[0]
        await wait_for(tb, lambda: first.req_fall_cycle is not None, f"timeout of core {silent}")
        # The completing core still has q set at that tick visit, so G counts it there
        fell = first.req_fall_cycle - 1
        if fell != visits[alone + 1]:
            errors.append(f"core {silent} timed out at the visit in cycle {fell}, expected the tick "
                          f"visit in cycle {visits[alone + 1]} after the one in cycle {target}")
        tb.clock.drivers.remove(acknowledge)
        tb.core_regulators.set_mode(silent, NORMAL)
        await wait_quiet(tb, errors)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


@test()
class CoreTimeoutTwiceFaults(ChbTest):
    """A core that never answers times out twice, faults its cluster and sends it to the safe ratio."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 2
        dead = CORES_PER_CLUSTER * cluster + 3
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios, core_timeout=CORE_TIMEOUT)

        tb.core_regulators.set_mode(dead, NEVER)
        since = tb.cycle
        ratios[cluster] = 40
        await set_manual_ratios(tb, ratios)
        shakes = await wait_for_shakes(tb, dead, since, 2)
        await wait_for(tb, lambda: shakes[1].req_fall_cycle is not None, "second timeout")
        await wait_quiet(tb, errors)
        errors.extend(await tb.compare_status(CORE_STATUS))

        state_word = await tb.read("DVFS_STATE")
        cause = await tb.read("DVFS_CORE_CAUSE")
        uncertain = await tb.read("DVFS_CORE_UNCERTAIN")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[cluster]
        if not state_word >> (8 + cluster) & 1 or cause != 1 << dead or not uncertain >> dead & 1:
            errors.append(f"DVFS_STATE 0x{state_word:x}, cause 0x{cause:x}, uncertain 0x{uncertain:x}, "
                          f"expected fault of cluster {cluster} caused by core {dead}")
        if applied != SAFE_RATIO:
            errors.append(f"faulted cluster at ratio {applied}, expected the safe ratio {SAFE_RATIO}")
        fault_cycle = shakes[1].req_fall_cycle
        volts = [shake for shake in tb.regulators.handshakes(cluster)
                 if shake.req_cycle is not None and shake.req_cycle > fault_cycle]
        cores = [shake for core in cores_of(cluster) for shake in core_handshakes(tb, core, fault_cycle)]
        if volts or cores:
            errors.append(f"faulted cluster raised rail requests {[shake.payload for shake in volts]} "
                          f"and core requests {[(shake.cluster, shake.payload) for shake in cores]}")

        # Repaired and cleared, the uncertain core steps and the cluster reaches its target
        tb.core_regulators.set_mode(dead, NORMAL)
        await tb.write("DVFS_FAULT", 1 << cluster)
        await wait_quiet(tb, errors)
        await check_settled(tb, errors, bank(), ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


@test()
class CoreDoneStuckHigh(ChbTest):
    """A core done stuck high after a lower step: stuck, cause bit, level 7, PLL still lowered."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 4
        stuck = CORES_PER_CLUSTER * cluster + 2
        ratios = [16] * NUM_CLUSTERS
        ratios[cluster] = 40
        await program(tb, errors, ratios)

        tb.core_regulators.set_mode(stuck, STUCK)
        since = tb.cycle
        ratios[cluster] = 24
        await set_manual_ratios(tb, ratios)
        await wait_for(tb, lambda: tb.dvfs.model.clusters[cluster].stuck, "stuck in the model")
        await wait_for(tb, lambda: tb.dvfs.model.clusters[cluster].ratio == SAFE_RATIO
                       and not int(tb.dut.freq_req.value) >> cluster & 1, "PLL lowered to the safe ratio")

        # The stuck done keeps the cluster in drain waits, so it never goes quiet
        await tb.cycles(4 * VISIT_CYCLES)

        state_word = await tb.read("DVFS_STATE")
        cause = await tb.read("DVFS_CORE_CAUSE")
        level = (await tb.read("DROOP_LEVEL_STATE")) >> (4 * cluster) & 0x7
        applied = (await read_bytes(tb, "DVFS_RATIO"))[cluster]
        if not state_word >> (16 + cluster) & 1 or cause != 1 << stuck:
            errors.append(f"DVFS_STATE 0x{state_word:x}, cause 0x{cause:x}, expected cluster "
                          f"{cluster} stuck by core {stuck}")
        if level != DROOP_STUCK or tb.ports.cluster_throttle(cluster) != [DROOP_STUCK] * 4:
            errors.append(f"droop level {level}, throttle {tb.ports.cluster_throttle(cluster)}, "
                          f"expected level {DROOP_STUCK} on every core of the cluster")
        if applied != SAFE_RATIO:
            errors.append(f"stuck cluster at ratio {applied}, expected {SAFE_RATIO}")
        self.logger.info(f"requests of cluster {cluster}: {steps(tb, cluster, since)}")
        errors.extend(await tb.compare_status(CORE_STATUS))

        # Repaired and cleared, the cluster returns to its target
        tb.core_regulators.release_stuck(stuck)
        await tb.cycles(20)
        await tb.write("DVFS_FAULT", 1 << cluster)
        await wait_quiet(tb, errors)
        await check_settled(tb, errors, bank(), ratios)
        finish(self, tb, errors, monitor)


@test()
class UncertainCoreStepsAboveFirst(ChbTest):
    """A core left uncertain by a lower that faulted steps to its higher bound, then to its target."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 3
        dead = CORES_PER_CLUSTER * cluster + 1
        ratios = [16] * NUM_CLUSTERS
        ratios[cluster] = 40
        await program(tb, errors, ratios, core_timeout=CORE_TIMEOUT)
        high = core_codes(bank(), cluster, 40)

        # Lower to 16 with one silent core: two timeouts, fault, safe ratio
        tb.core_regulators.set_mode(dead, NEVER)
        ratios[cluster] = 16
        await set_manual_ratios(tb, ratios)
        shakes = await wait_for_shakes(tb, dead, 0, 2)
        await wait_for(tb, lambda: shakes[-1].req_fall_cycle is not None, "second timeout")
        await wait_quiet(tb, errors)
        errors.extend(await tb.compare_status(CORE_STATUS))

        # Repaired and cleared: the uncertain core goes to its higher bound, then down
        tb.core_regulators.set_mode(dead, NORMAL)
        since = tb.cycle
        await tb.write("DVFS_FAULT", 1 << cluster)
        await wait_quiet(tb, errors)
        low = core_codes(bank(), cluster, 16)
        index = dead - CORES_PER_CLUSTER * cluster
        first = tuple(high[index] if core == dead else None for core in cores_of(cluster))
        second = tuple(low[index] if core == dead else None for core in cores_of(cluster))
        seen = steps(tb, cluster, since)
        expected = [("core", first), ("core", second), ("freq", 16)]
        if rail_code(bank(), cluster, 16) < rail_code(bank(), cluster, 40):
            expected.append(("volt", rail_code(bank(), cluster, 16)))
        if seen != expected:
            errors.append(f"after the clear: {seen}, expected {expected}")
        await check_settled(tb, errors, bank(), ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


@test()
class SpuriousCoreDone(ChbTest):
    """A core done that rises again unasked starts a drain wait, and no request rises until it falls."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 7
        echo = CORES_PER_CLUSTER * cluster + 3
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios)
        tb.core_regulators.set_mode(echo, DOUBLE)
        tb.core_regulators.double_length = 40
        since = tb.cycle
        ratios[cluster] = 36
        await set_manual_ratios(tb, ratios)
        await wait_quiet(tb, errors)

        spurious = [shake for shake in tb.core_regulators.handshakes(echo) if shake.spurious]
        if not spurious:
            errors.append(f"core {echo} raised no spurious done")
        else:
            high = spurious[0].ack_cycle
            low = spurious[0].ack_fall_cycle
            rises = [("volt", shake.req_cycle) for shake in tb.regulators.handshakes(cluster)]
            rises += [("freq", shake.req_cycle) for shake in tb.plls.handshakes(cluster)]
            rises += [("core", shake.req_cycle) for core in cores_of(cluster)
                      for shake in core_handshakes(tb, core, since)]
            late = [(rail, cycle) for rail, cycle in rises
                    if cycle is not None and high + 2 < cycle <= low + 2]
            if late:
                errors.append(f"requests {late} rose while the spurious done of core {echo} was high "
                              f"from cycle {high} to {low}")
        await check_settled(tb, errors, bank(), ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


@test()
class CoreDoneHighOutOfReset(ChbTest):
    """A core done high through reset is drained, and faults its cluster as stuck with its cause
    bit when it stays high until the drain wait expires."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        cluster = 5
        stuck = CORES_PER_CLUSTER * cluster + 2
        await tb.write("DVFS_DRAIN", 20)
        await tb.commit_and_wait()

        # The done is raised by hand and held through a reset, which restores a drain of 1024
        responders = tb.core_regulators
        shake = Handshake(cluster=stuck, payload=(BOOT_CORE,), req_cycle=None, ack_cycle=tb.cycle,
                          spurious=True)
        responders.log.append(shake)
        responders.active[stuck] = shake
        responders.mode[stuck] = STUCK
        responders.phase[stuck] = "acked"
        responders.ack[stuck] = 1
        await tb.cycles(4)
        release = await tb.reset()
        await wait_for(tb, lambda: tb.dvfs.model.clusters[cluster].stuck, "stuck in the model",
                       limit=60000)
        await tb.cycles(4 * VISIT_CYCLES)
        state_word = await tb.read("DVFS_STATE")
        cause = await tb.read("DVFS_CORE_CAUSE")
        if not state_word >> (16 + cluster) & 1 or cause != 1 << stuck:
            errors.append(f"DVFS_STATE 0x{state_word:x}, cause 0x{cause:x}, expected cluster "
                          f"{cluster} stuck by core {stuck}")
        errors.extend(await tb.compare_status(CORE_STATUS))

        responders.release_stuck(stuck)
        await tb.cycles(20)
        await tb.write("DVFS_FAULT", 1 << cluster)
        await wait_quiet(tb, errors)
        if any(core_handshakes(tb, core, release) for core in range(NUM_CORES)):
            errors.append("core requests after reset with the reset bank")
        ratios = [16] * NUM_CLUSTERS
        ratios[cluster] = 28
        await program(tb, errors, ratios)
        await check_settled(tb, errors, bank(), ratios)
        errors.extend(await tb.compare_status(CORE_STATUS))
        finish(self, tb, errors, monitor)


# ============================================================================
# Fast path and reset during a core step
# ============================================================================
@test()
class EmergencyDuringCoreStep(ChbTest):
    """An emergency on every channel during a core step reaches stretch and code 7 within 2 cycles."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        for cluster in range(NUM_CLUSTERS):
            await tb.write(f"MARGIN_THRESHOLD{cluster}", (EMERG_CODE << 8) | 30)
        await tb.write("MARGIN_DEBOUNCE", 3)
        await tb.write("DROOP_LEVEL", (5 << 8) | (6 << 4) | 4)
        await tb.write("DROOP_TIMING", (1 << 16) | 1)
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios)
        for core in range(NUM_CORES):
            tb.core_regulators.delay[core] = 200

        ratios = [44] * NUM_CLUSTERS
        await set_manual_ratios(tb, ratios)
        await wait_for(tb, lambda: int(tb.dut.core_vreq.value) != 0, "a core step")
        drive = tb.cycle + 3
        for core in range(NUM_CORES):
            tb.cores.schedule_margin(drive, core, 0)
            tb.cores.schedule_margin(drive + 4, core, 63)
        await tb.until(drive + 1)
        steps_high = int(tb.dut.core_vreq.value)
        reached = None
        for cycle in range(drive + 1, drive + 4):
            await tb.until(cycle)
            if tb.ports.stretch == 0xFF and all(code == 7 for code in tb.ports.throttle):
                reached = cycle - (drive + 1)
                break
        if reached is None or reached > 2:
            errors.append(f"emergency on every channel reached stretch and code 7 after {reached} "
                          f"cycles, the limit is 2")
        if not steps_high:
            errors.append("no core request was high when the emergency came")
        await wait_quiet(tb, errors)
        await check_settled(tb, errors, bank(), ratios)
        finish(self, tb, errors, monitor)


@test()
class ResetInCoreStep(ChbTest):
    """Reset in the middle of a core step, then an APB access and the core outputs in the first
    cycle out of reset."""

    async def body(self, tb):
        errors = []
        monitor = await start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios)
        for core in range(NUM_CORES):
            tb.core_regulators.delay[core] = 300
        ratios = [36] * NUM_CLUSTERS
        await set_manual_ratios(tb, ratios)
        await wait_for(tb, lambda: int(tb.dut.core_vreq.value) != 0, "a core step")
        await tb.cycles(40)

        tb.assert_reset()
        await tb.cycles(2)
        if int(tb.dut.core_vreq.value):
            errors.append(f"core_vreq 0x{int(tb.dut.core_vreq.value):08x} in reset")
        await tb.cycles(4)
        tb.plant.config.core_dropout = 0
        release = tb.clock.release()
        await tb.until(release - 1)
        setup = tb.cycle + 1
        transfer = cocotb.start_soon(tb.apb.read(tb.regs.lookup("DVFS_CORE_VCODE0").address))
        await tb.until(release)
        boot_targets = sum(BOOT_CORE << (8 * core) for core in range(NUM_CORES))
        if int(tb.dut.core_vreq.value) or int(tb.dut.core_vtarget.value) != boot_targets:
            errors.append(f"first cycle out of reset: core_vreq 0x{int(tb.dut.core_vreq.value):08x}, "
                          f"core_vtarget 0x{int(tb.dut.core_vtarget.value):064x}")
        value, error = await transfer
        done = tb.apb.last
        if done.setup != setup or done.cycle != release + 1 or error or value != 0x40404040:
            errors.append(f"DVFS_CORE_VCODE0 set up in cycle {done.setup} (release {release}): "
                          f"0x{value:08x}, PSLVERR {error}, completed in {done.cycle}")
        errors.extend(await tb.compare_status(CORE_STATUS))

        # After reset the bank is back at its reset values and the cores stay at the boot code
        for core in range(NUM_CORES):
            tb.core_regulators.delay[core] = 4
        await tb.cycles(400)
        if any(core_handshakes(tb, core, release) for core in range(NUM_CORES)):
            errors.append("core requests after reset with the reset bank")
        ratios = [16] * NUM_CLUSTERS
        await program(tb, errors, ratios)
        await check_settled(tb, errors, bank(), ratios)
        finish(self, tb, errors, monitor)


# ============================================================================
# Ordering monitor on recorded traces
# ============================================================================
RESET_ROWS = [
    (0, {"rst_n": 0}),
    (4, {"rst_n": 1}),
    (7, {"pready": 1}),
]

# Dropout 8 written and committed, so a boot core at 64 needs a rail of 72
DROPOUT_ROWS = [
    (20, {"psel": 1, "pwrite": 1, "paddr": 0x590, "pwdata": 8, "pstrb": 0xF}),
    (21, {"penable": 1}),
    (22, {"psel": 0, "penable": 0}),
    (30, {"psel": 1, "pwrite": 1, "paddr": 0x004, "pwdata": 0x1, "pstrb": 0xF}),
    (31, {"penable": 1}),
    (32, {"psel": 0, "penable": 0}),
]


def rail_rows(code, visit=333):
    """Cluster 0 raises its rail at the visit in cycle `visit` (local 328)."""
    return [
        (visit + 1,  {"volt_req": 0x01, "volt_target": code}),
        (visit + 12, {"volt_done": 0x01}),
        (visit + 17, {"volt_req": 0x00}),
        (visit + 20, {"volt_done": 0x00}),
    ]


def core_rows(payload, visit=373, done_early=False):
    """Core 1 steps at the visit of cluster 0 in cycle `visit`."""
    rows = [
        (visit + 1,  {"core_vreq": 0x2, "core_vtarget": payload << 8}),
        (visit + 12, {"core_vdone": 0x2}),
        (visit + 17, {"core_vreq": 0x0}),
        (visit + 20, {"core_vdone": 0x0}),
    ]
    if done_early:
        rows.insert(0, (visit - 2, {"core_vdone": 0x2}))
    return rows


def found(monitor):
    return sorted({(violation.cluster, violation.rule) for violation in monitor.violations})


@cocotb.test()
async def monitor_core_rules(dut):
    """The ordering monitor reports each core rule on a trace that breaks it, and nothing on the
    same trace kept in order."""
    clean = replay(RESET_ROWS + DROPOUT_ROWS + rail_rows(72) + core_rows(64))
    assert not clean.violations and clean.requests == 2, [str(item) for item in clean.violations]

    short_rail = replay(RESET_ROWS + DROPOUT_ROWS + rail_rows(70))
    assert found(short_rail) == [(0, RAIL_DROPOUT)], [str(item) for item in short_rail.violations]

    high_core = replay(RESET_ROWS + DROPOUT_ROWS + rail_rows(72) + core_rows(66))
    assert found(high_core) == [(0, CORE_NEED)], [str(item) for item in high_core.violations]

    early = replay(RESET_ROWS + DROPOUT_ROWS + rail_rows(72) + core_rows(64, done_early=True))
    assert (0, HANDSHAKE) in found(early), [str(item) for item in early.violations]

    together = replay(RESET_ROWS + DROPOUT_ROWS + rail_rows(72)
                      + core_rows(64) + [(375, {"freq_req": 0x01, "freq_ratio": 16})])
    assert (0, ONE_REQUEST) in found(together), [str(item) for item in together.violations]

    # A frequency raise after the cores were stepped below the boot need of 64
    raise_rows = [(414, {"freq_req": 0x01, "freq_ratio": 20}), (430, {"freq_lock": 0x01}),
                  (438, {"freq_req": 0x00}), (441, {"freq_lock": 0x00})]
    below = replay(RESET_ROWS + DROPOUT_ROWS + rail_rows(72) + core_rows(64) + raise_rows)
    assert not below.violations, [str(item) for item in below.violations]
    low = replay(RESET_ROWS + core_rows(56, visit=45) + raise_rows)
    assert (0, CORE_RAISE) in found(low) and (0, CORE_NEED) in found(low), [
        str(item) for item in low.violations]


@cocotb.test()
async def spec_rail_targets(dut):
    """Rail and core targets of the worked example, from the formulas alone."""
    trims = [0] * NUM_CORES
    trims[4:8] = [0, -4, 2, 0]
    settings = bank(trims=trims, dropout=10)
    assert core_codes(settings, 1, 20) == (100, 96, 102, 100)
    assert rail_code(settings, 1, 20) == 112
    assert rail_code(settings, 1, 24, highs=(100, 96, 102, 100)) == 122
    assert core_codes(settings, 1, 24) == (110, 106, 112, 110)
    assert rail_code(settings, 1, 20, highs=(110, 106, 112, 110)) == 122
