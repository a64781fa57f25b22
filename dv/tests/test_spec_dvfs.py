# ============================================================================
# test_spec_dvfs.py : DVFS, telemetry and activity rules at their edges
# ============================================================================

from model import power as power_model
from model.dvfs import TICK_SHIFT, TIMER_MAX, need
from model.lns import SIGN_BIT, ZERO_BIT, Lns
from model.power import NUM_CORES, NUM_EVENTS, PowerSettings
from model.regs import IRQ_DVFS_FAULT, IRQ_DVFS_TIMEOUT, IRQ_LOG_LEVEL
from model.telemetry import LOG_DEPTH, TIMESTAMP_MASK, antilog_results, pack_record
from tb import NEVER, NORMAL, NUM_CLUSTERS, STUCK, ChbTest, Handshake, test

VISIT_CYCLES = 8
TICK_VISITS  = 1 << TICK_SHIFT
TICK_CYCLES  = VISIT_CYCLES << TICK_SHIFT
FIRST_VISIT  = 2
EPOCH_LAST   = 319

CTRL_ADDR          = 0x004
IRQ_STATUS_ADDR    = 0x010
TIMEOUT_COUNT_ADDR = 0x060
DVFS_STATE_ADDR    = 0x910
DVFS_FAULT_ADDR    = 0x914

STATE_TIMEOUT    = 1 << 24
STATE_FAULT_RISE = 1 << 25
DVFS_STATUS      = ["DVFS_STATE", "DVFS_RATIO_LO", "DVFS_RATIO_HI", "DVFS_VCODE_LO", "DVFS_VCODE_HI",
                    "IRQ_STATUS", "DVFS_TIMEOUT_COUNT"]

# Ratio 8 + 4 i at code 40 + 5 i, so ratio 16 needs 50, 24 needs 60 and 40 needs 80
TABLE = [(8 + 4 * index, 40 + 5 * index) for index in range(16)]

# Ratio 16 + 2 i at code 72 + 4 i, so ratio 30 needs 100 and 40 needs 120
LOWER_TABLE = [(16 + 2 * index, 72 + 4 * index) for index in range(16)]


def table_settings(table):
    return {"op_ratio": [ratio for ratio, _ in table], "op_vcode": [vcode for _, vcode in table]}


# ============================================================================
# Settings and waits
# ============================================================================
async def write_table(tb, table):
    for index, (ratio, vcode) in enumerate(table):
        await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)


async def set_manual_ratios(tb, ratios, commit=True):
    await tb.write("MANUAL_RATIO_LO", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[:4])))
    await tb.write("MANUAL_RATIO_HI", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[4:])))
    if commit:
        await tb.commit()


async def program_dvfs(tb, ratios, table=TABLE, volt_timeout=40, pll_timeout=40, drain=20, slew=0,
                       safe=12, hot=30, ext=24):
    await write_table(tb, table)
    await tb.write("DVFS_TIMEOUT", (pll_timeout << 16) | volt_timeout)
    await tb.write("DVFS_DRAIN", drain)
    await tb.write("DVFS_CAP_RATIO", (ext << 16) | (hot << 8) | safe)
    await set_manual_ratios(tb, ratios, commit=False)
    await tb.write("DVFS_CTRL", (slew << 4) | 1)
    await tb.commit_and_wait()


async def commit_field(tb, name, field, value):
    """Commit one DVFS setting. Returns the first cycle in which it is active."""
    await tb.write_field(name, field, value)
    await tb.commit_and_wait()
    return tb.cycle


def start_checkers(tb):
    tb.fast_path.start()
    tb.release.start()
    tb.dvfs.start()
    tb.irq.start()


def finish(test, tb, errors):
    for line in errors[:30]:
        test.logger.error(line)
    tb.dvfs.check()
    tb.fast_path.check()
    tb.release.check()
    tb.irq.check()
    assert not errors, f"{len(errors)} errors"


async def wait_quiet(tb, errors, limit=20000):
    """Wait until no request is high and the model has had nothing pending for four visits."""
    quiet = 0
    for _ in range(limit // VISIT_CYCLES):
        busy = any(state.busy or state.retry
                   for state in tb.dvfs.model.clusters)
        dut = tb.dut
        busy = busy or int(dut.volt_req.value) or int(dut.freq_req.value) or int(dut.core_vreq.value)
        quiet = 0 if busy else quiet + 1
        if quiet >= 4:
            return
        await tb.cycles(VISIT_CYCLES)
    errors.append(f"DVFS did not settle within {limit} cycles")


async def wait_request(tb, responders, cluster, payload=None, since=0, limit=6000):
    """First handshake of the cluster raised from cycle `since`, with `payload` as its code or ratio."""
    for _ in range(limit):
        for shake in responders.handshakes(cluster):
            if shake.req_cycle is None or shake.req_cycle < since:
                continue
            if payload is None or shake.payload[0] == payload:
                return shake
        await tb.cycles(1)
    raise AssertionError(f"cluster {cluster} raised no request for {payload} in {limit} cycles")


async def wait_fall(tb, shake, limit=20000):
    for _ in range(limit):
        if shake.req_fall_cycle is not None:
            return shake.req_fall_cycle
        await tb.cycles(1)
    raise AssertionError(f"request of cluster {shake.cluster} from cycle {shake.req_cycle} never fell")


async def read_bytes(tb, name):
    word = await tb.read(f"{name}_LO") | (await tb.read(f"{name}_HI") << 32)
    return [(word >> (8 * cluster)) & 0xFF for cluster in range(NUM_CLUSTERS)]


def rail_steps(tb, cluster, since):
    """(rail, code or ratio) of every request of the cluster from cycle `since`, in order.

    A core step is ("core", code) when its cores all step to one code, and
    ("core", payloads) with None for a core that takes no part otherwise.
    """
    steps = sorted([(h.req_cycle, "volt", h.payload[0]) for h in requests_since(tb.regulators, cluster, since)]
                   + [(h.req_cycle, "freq", h.payload[0]) for h in requests_since(tb.plls, cluster, since)])
    groups = {}
    for index in range(4):
        for shake in requests_since(tb.core_regulators, 4 * cluster + index, since):
            groups.setdefault(shake.req_cycle, [None] * 4)[index] = shake.payload[0]
    for cycle, payloads in groups.items():
        value = payloads[0] if len(set(payloads)) == 1 else tuple(payloads)
        steps.append((cycle, "core", value))
    return [(rail, value) for _, rail, value in sorted(steps)]


def requests_since(responders, cluster, since):
    return [shake for shake in responders.handshakes(cluster)
            if shake.req_cycle is not None and shake.req_cycle >= since]


# ============================================================================
# Shared timebase
# ============================================================================
def local(tb, cycle):
    return cycle - tb.clock.release_cycle


def is_tick_visit(tb, cycle):
    visit = local(tb, cycle)
    return visit >= FIRST_VISIT and (visit // VISIT_CYCLES) % TICK_VISITS == 0


def next_visit(tb, cluster, cycle):
    """First visit of the cluster at or after `cycle`.

    A visit reads its settings, caps and clears in the cycle before it, so
    the first visit to act on an input of cycle c is next_visit(c + 1).
    """
    while local(tb, cycle) % VISIT_CYCLES != cluster or local(tb, cycle) < FIRST_VISIT:
        cycle += 1
    return cycle


def expiry_visit(tb, first_cycle, bound):
    """Tick visit at which a wait that started on the edge ending `first_cycle - 1` expires.

    `bound(cycle)` gives the bound in visits in force in a cycle. Every tick
    visit compares the elapsed ticks E with the bound of the cycle before it
    and counts on otherwise.
    """
    visit = first_cycle - 1
    elapsed = 0
    while True:
        visit += VISIT_CYCLES
        if not is_tick_visit(tb, visit):
            continue
        if elapsed * TICK_VISITS >= bound(visit - 1) or elapsed == TIMER_MAX:
            return visit
        elapsed += 1


def fixed(value):
    return lambda cycle: value


def stepped(changes):
    """Bound from a list of (first active cycle, value) in order."""
    return lambda cycle: [value for start, value in changes if start <= cycle][-1]


def boundary_at_or_after(tb, cycle):
    while tb.epoch_cycle(cycle) != EPOCH_LAST:
        cycle += 1
    return cycle


class CycleHooks:
    """Actions run in a chosen cycle, ahead of the responders driving their pins."""

    def __init__(self, tb):
        self.actions = {}
        tb.clock.drivers.insert(0, self._run)

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def _run(self, cycle):
        for action in self.actions.pop(cycle, ()):
            action(cycle)


def acknowledge(responders, cluster, stuck=False):
    """Raise the acknowledge pin of a silent responder in the hook's cycle."""

    def action(cycle):
        responders.mode[cluster] = STUCK if stuck else NORMAL
        responders.phase[cluster] = "acked"
        responders.ack[cluster] = 1
        shake = responders.active[cluster]
        if shake is not None:
            shake.ack_cycle = cycle
            responders.moved(cycle, cluster, shake.payload, 0)
            responders.completed(cluster, shake.payload)

    return action


# ============================================================================
# Acknowledge against the timer
# ============================================================================
@test()
class AcknowledgeInTimeoutVisit(ChbTest):
    """An acknowledge first seen at the tick visit that would time out completes the request.

    Seen one visit later, the request has timed out, the late acknowledge is
    drained and the retry with the same payload completes.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        hooks = CycleHooks(tb)
        ratios = [16] * NUM_CLUSTERS
        await program_dvfs(tb, ratios, volt_timeout=40, pll_timeout=40)
        await wait_quiet(tb, errors)
        settings = table_settings(TABLE)

        # (cluster, rail, cycles after the latest pin rise that is still seen at the expiry visit)
        cases = [(1, tb.plls, 0), (2, tb.plls, 1), (3, tb.regulators, 0), (4, tb.regulators, 1)]
        for cluster, responders, late in cases:
            rail = "PLL" if responders is tb.plls else "regulator"
            count = await tb.read("DVFS_TIMEOUT_COUNT")
            responders.set_mode(cluster, NEVER)
            since = tb.cycle
            if responders is tb.plls:
                ratios[cluster] = 12
                bound = 40
            else:
                ratios[cluster] = 24
                bound = 40 + abs(need(settings, 24) - need(settings, 16))
            await set_manual_ratios(tb, ratios)
            shake = await wait_request(tb, responders, cluster, since=since)
            expiry = expiry_visit(tb, shake.req_cycle, fixed(bound))
            hooks.at(expiry - 2 + late, acknowledge(responders, cluster))
            fall = await wait_fall(tb, shake)
            await wait_quiet(tb, errors)

            what = f"cluster {cluster} {rail} request from cycle {shake.req_cycle}"
            if fall != expiry + 1:
                errors.append(f"{what} fell in cycle {fall}, expiry visit {expiry}")
            shakes = requests_since(responders, cluster, since)
            timeouts = await tb.read("DVFS_TIMEOUT_COUNT") - count
            if late == 0 and (timeouts != 0 or len(shakes) != 1):
                errors.append(f"{what}: acknowledge seen at the expiry visit gave {timeouts} "
                              f"timeouts and {len(shakes)} requests, expected none and one")
            if late and (timeouts != 1 or [h.payload for h in shakes] != [shake.payload] * 2):
                errors.append(f"{what}: acknowledge seen after the expiry visit gave {timeouts} "
                              f"timeouts and requests {[h.payload for h in shakes]}, expected one "
                              f"timeout and one retry of {shake.payload}")
            applied = await read_bytes(tb, "DVFS_RATIO")
            if applied[cluster] != ratios[cluster]:
                errors.append(f"{what}: applied ratio {applied[cluster]}, target {ratios[cluster]}")
            self.logger.info(f"{what}: expiry visit {expiry}, pin raised {late} cycles late, "
                             f"{timeouts} timeouts, {len(shakes)} requests")
        state = await tb.read("DVFS_STATE")
        if state & 0xFF00:
            errors.append(f"DVFS_STATE 0x{state:08x}, no cluster may be faulted")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Timeout and fault pulses against register writes
# ============================================================================
@test()
class TimeoutPulseCollisions(ChbTest):
    """TIMEOUT and FAULT_RISE read in their pulse cycle, and clears meeting their sources."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        volt_timeout = 40
        await program_dvfs(tb, ratios, volt_timeout=volt_timeout)
        await wait_quiet(tb, errors)
        settings = table_settings(TABLE)
        first_bound = volt_timeout + need(settings, 24) - need(settings, 16)
        retry_bound = volt_timeout + 255

        # Cluster 5: the first timeout meets a clear of DVFS_TIMEOUT_COUNT
        tb.regulators.set_mode(5, NEVER)
        since = tb.cycle
        ratios[5] = 24
        await set_manual_ratios(tb, ratios)
        first = await wait_request(tb, tb.regulators, 5, since=since)
        expiry = expiry_visit(tb, first.req_cycle, fixed(first_bound))
        await tb.apb.write_accepted_in(expiry + 1, TIMEOUT_COUNT_ADDR, 0)
        count = await tb.read("DVFS_TIMEOUT_COUNT")
        if count != 0:
            errors.append(f"DVFS_TIMEOUT_COUNT {count} after a clear in the timeout pulse cycle")

        # Its retry times out again and faults the cluster
        retry = await wait_request(tb, tb.regulators, 5, since=first.req_cycle + 1)
        expiry = expiry_visit(tb, retry.req_cycle, fixed(retry_bound))
        before, _ = await tb.apb.read_accepted_in(expiry, DVFS_STATE_ADDR)
        state, _ = await tb.apb.read_accepted_in(expiry + 2, DVFS_STATE_ADDR)
        after, _ = await tb.apb.read_accepted_in(expiry + 4, DVFS_STATE_ADDR)
        pulses = STATE_TIMEOUT | STATE_FAULT_RISE
        if before & (pulses | 1 << 13) or not before & (1 << 5):
            errors.append(f"DVFS_STATE 0x{before:08x} in the expiry visit {expiry}")
        if state & (pulses | 1 << 13 | 1 << 5) != pulses | 1 << 13 | 1 << 5:
            errors.append(f"DVFS_STATE 0x{state:08x} in cycle {expiry + 1}, expected TIMEOUT, "
                          f"FAULT_RISE, FAULT and BUSY of cluster 5")
        if after & pulses or not after & (1 << 13):
            errors.append(f"DVFS_STATE 0x{after:08x} in cycle {expiry + 3}")
        count = await tb.read("DVFS_TIMEOUT_COUNT")
        if count != 1:
            errors.append(f"DVFS_TIMEOUT_COUNT {count}, expected the second timeout only")

        # Cluster 6: W1C of both status bits in the pulse cycles
        mask = (1 << IRQ_DVFS_TIMEOUT) | (1 << IRQ_DVFS_FAULT)
        await tb.write("IRQ_STATUS", mask)
        if await tb.read("IRQ_STATUS") & mask:
            errors.append("DVFS status bits not cleared by W1C")
        tb.regulators.set_mode(6, NEVER)
        since = tb.cycle
        ratios[6] = 24
        await set_manual_ratios(tb, ratios)
        first = await wait_request(tb, tb.regulators, 6, since=since)
        expiry = expiry_visit(tb, first.req_cycle, fixed(first_bound))
        await tb.apb.write_accepted_in(expiry + 1, IRQ_STATUS_ADDR, mask)
        status = await tb.read("IRQ_STATUS") & mask
        if status != 1 << IRQ_DVFS_TIMEOUT:
            errors.append(f"IRQ_STATUS DVFS bits 0x{status:03x} after a W1C in the timeout pulse cycle")
        retry = await wait_request(tb, tb.regulators, 6, since=first.req_cycle + 1)
        expiry = expiry_visit(tb, retry.req_cycle, fixed(retry_bound))
        await tb.write("IRQ_STATUS", mask)
        await tb.apb.write_accepted_in(expiry + 1, IRQ_STATUS_ADDR, mask)
        status = await tb.read("IRQ_STATUS") & mask
        if status != mask:
            errors.append(f"IRQ_STATUS DVFS bits 0x{status:03x} after a W1C in the fault pulse cycle")
        await tb.write("IRQ_STATUS", mask)
        await tb.cycles(2)
        if await tb.read("IRQ_STATUS") & mask:
            errors.append("DVFS status bits set again without a source")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Fault clear pulse against the visit
# ============================================================================
@test()
class FaultClearAtVisit(ChbTest):
    """A clear pulse acts at the first visit whose previous cycle is at or after it.

    One pulse meets three faulted clusters: it lands in the cycle before the
    visit of cluster 4, which clears at once, in the visit cycle of cluster
    3, which clears one round later, and in the cycle after the visit of
    cluster 2, which clears at its next visit.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        faulted_mask = 0x1C
        await program_dvfs(tb, ratios, volt_timeout=8)
        await wait_quiet(tb, errors)
        for cluster in (2, 3, 4):
            tb.regulators.set_mode(cluster, NEVER)
            ratios[cluster] = 24
        await set_manual_ratios(tb, ratios)
        for _ in range(60):
            await tb.cycles(TICK_CYCLES // 2)
            if (await tb.read("DVFS_FAULT")) & faulted_mask == faulted_mask:
                break
        faulted = await tb.read("DVFS_FAULT")
        assert faulted == faulted_mask, f"DVFS_FAULT 0x{faulted:02x}, clusters 2 to 4 did not fault"
        await wait_quiet(tb, errors)
        for cluster in (2, 3, 4):
            tb.regulators.set_mode(cluster, NORMAL)

        # A write of 0 clears nothing
        await tb.write("DVFS_FAULT", 0)
        await tb.cycles(2 * VISIT_CYCLES)
        if await tb.read("DVFS_FAULT") != faulted_mask:
            errors.append("DVFS_FAULT changed after a write of 0")

        # The pulse falls in the visit of cluster 3
        pulse = next_visit(tb, 3, tb.cycle + 12)
        await tb.apb.write_accepted_in(pulse - 1, DVFS_FAULT_ADDR, faulted_mask)
        visits = {4: pulse + 1, 2: pulse + VISIT_CYCLES - 1, 3: pulse + VISIT_CYCLES}

        def flags(cycle):
            return sum(1 << cluster for cluster, visit in visits.items() if cycle <= visit)

        for setup in (pulse, pulse + 2, pulse + VISIT_CYCLES, pulse + VISIT_CYCLES + 2):
            seen, _ = await tb.apb.read_accepted_in(setup + 1, DVFS_FAULT_ADDR)
            if seen != flags(setup):
                errors.append(f"DVFS_FAULT 0x{seen:02x} in cycle {setup}, clear pulse in cycle "
                              f"{pulse}, expected 0x{flags(setup):02x}")
        for cycle in range(pulse, pulse + VISIT_CYCLES + 3):
            model = tb.dvfs.status_at(cycle)["DVFS_STATE"] >> 8 & 0xFF
            if model != flags(cycle):
                errors.append(f"model fault flags 0x{model:02x} in cycle {cycle}, spec "
                              f"0x{flags(cycle):02x}")

        # Each clearing visit already decides without the safe cap
        for cluster, visit in sorted(visits.items()):
            shakes = requests_since(tb.regulators, cluster, pulse)
            if not shakes or shakes[0].req_cycle != visit + 1 or shakes[0].payload[0] != 60:
                errors.append(f"cluster {cluster} regulator requests "
                              f"{[(h.req_cycle, h.payload) for h in shakes]}, expected 60 raised at "
                              f"the clearing visit in cycle {visit}")
        await wait_quiet(tb, errors)
        applied = await read_bytes(tb, "DVFS_RATIO")
        if applied[2:5] != [24, 24, 24]:
            errors.append(f"clusters 2 to 4 at ratios {applied[2:5]} after the clear")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Fault while a lower holds the table commit
# ============================================================================
# Needs of 130 from ratio 24 up, above the code the lower leaves
HOLD_TABLE = [(ratio, max(vcode, 130)) if ratio >= 24 else (ratio, vcode) for ratio, vcode in LOWER_TABLE]
HOLD_CLUSTER = 2
HOLD_SAFE    = 26


@test()
class FaultDuringTableHold(ChbTest):
    """A lower that faults on its second timeout releases the held table commit.

    The faulted cluster then falls to the safe ratio by a frequency lower,
    although the new table needs more than its rail, and raises no voltage.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        ratios[HOLD_CLUSTER] = 40
        volt_timeout = 100
        await program_dvfs(tb, ratios, table=LOWER_TABLE, volt_timeout=volt_timeout, safe=HOLD_SAFE)
        await wait_quiet(tb, errors)
        old = table_settings(LOWER_TABLE)
        new = table_settings(HOLD_TABLE)

        # Frequency 40 to 30, then the rail from 120 to 100 on a silent regulator
        tb.regulators.set_mode(HOLD_CLUSTER, NEVER)
        since = tb.cycle
        ratios[HOLD_CLUSTER] = 30
        await set_manual_ratios(tb, ratios)
        lower = await wait_request(tb, tb.regulators, HOLD_CLUSTER, need(old, 30), since=since)

        # The new table is committed while the lower is in flight
        await write_table(tb, HOLD_TABLE)
        await tb.commit()
        committed = tb.apb.last.cycle
        first = expiry_visit(tb, lower.req_cycle, fixed(volt_timeout + need(old, 40) - need(old, 30)))
        retry = await wait_request(tb, tb.regulators, HOLD_CLUSTER, since=lower.req_cycle + 1)
        if retry.req_cycle != first + VISIT_CYCLES + 1 or retry.payload != lower.payload:
            errors.append(f"retry {retry.payload} in cycle {retry.req_cycle}, expected {lower.payload} "
                          f"from the drain end at the visit in cycle {first + VISIT_CYCLES}")
        fault = expiry_visit(tb, retry.req_cycle, fixed(volt_timeout + 255))
        boundary = boundary_at_or_after(tb, fault + 1)
        held = boundary_at_or_after(tb, tb.cycle + 2)
        if held >= boundary:
            errors.append(f"no boundary between the retry in cycle {retry.req_cycle} and the fault "
                          f"in cycle {fault}, the hold is not exercised")

        # TABLE reads 1 at the held boundaries and 0 after the first one with the hold low
        while held < boundary:
            word, _ = await tb.apb.read_accepted_in(held + 3, CTRL_ADDR)
            if not word & 2:
                errors.append(f"CTRL 0x{word:x} in cycle {held + 2}, the table commit was made "
                              f"while the lower was in flight")
            held += 320
        word, _ = await tb.apb.read_accepted_in(boundary + 1, CTRL_ADDR)
        after, _ = await tb.apb.read_accepted_in(boundary + 3, CTRL_ADDR)
        if not word & 2 or after & 2:
            errors.append(f"CTRL 0x{word:x} in cycle {boundary} and 0x{after:x} in cycle "
                          f"{boundary + 2}, the table commit is due at the boundary after the fault "
                          f"in cycle {fault}")

        # The faulted cluster lowers its frequency to the safe ratio, and nothing else
        safe = await wait_request(tb, tb.plls, HOLD_CLUSTER, HOLD_SAFE, since=fault)
        if safe.req_cycle != fault + VISIT_CYCLES + 1:
            errors.append(f"safe-ratio request in cycle {safe.req_cycle}, the drain after the fault "
                          f"ends at the visit in cycle {fault + VISIT_CYCLES}")
        await wait_quiet(tb, errors)
        volts = requests_since(tb.regulators, HOLD_CLUSTER, retry.req_cycle + 1)
        if volts:
            errors.append(f"faulted cluster raised voltage requests {[h.payload for h in volts]}")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[HOLD_CLUSTER]
        vcode = (await read_bytes(tb, "DVFS_VCODE"))[HOLD_CLUSTER]
        if applied != HOLD_SAFE or vcode != need(old, 30) or need(new, HOLD_SAFE) <= vcode:
            errors.append(f"faulted cluster at ratio {applied} on code {vcode}, expected the safe "
                          f"ratio {HOLD_SAFE} on {need(old, 30)} below its need {need(new, HOLD_SAFE)}")

        # Repaired and cleared, the rail rises to the new need before the frequency
        tb.regulators.set_mode(HOLD_CLUSTER, NORMAL)
        since = tb.cycle
        await tb.write("DVFS_FAULT", 1 << HOLD_CLUSTER)
        await wait_quiet(tb, errors)
        steps = rail_steps(tb, HOLD_CLUSTER, since)
        expected = [("volt", need(new, 30)), ("core", need(new, 30)), ("freq", 30)]
        if steps != expected:
            errors.append(f"after the clear: {steps}, expected {expected}")
        self.logger.info(f"lower from cycle {lower.req_cycle}, commit written in cycle {committed}, "
                         f"first timeout at {first}, fault at {fault}, table made at the boundary "
                         f"ending cycle {boundary}")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Retry dropped after a table commit
# ============================================================================
# Every need 60 codes higher, so ratio 16 needs 110
HIGHER_TABLE = [(ratio, vcode + 60) for ratio, vcode in TABLE]
RETRY_CLUSTER = 4


@test()
class RetryDroppedByTableCommit(ChbTest):
    """A voltage raise retry whose code no longer meets need(R) is dropped, not faulted.

    The raise does not hold the table commit. The cluster is ready at its
    next visit and asks for the need of the new table.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        volt_timeout = 40
        await program_dvfs(tb, ratios, volt_timeout=volt_timeout)
        await wait_quiet(tb, errors)
        old = table_settings(TABLE)
        new = table_settings(HIGHER_TABLE)
        count = await tb.read("DVFS_TIMEOUT_COUNT")

        tb.regulators.set_mode(RETRY_CLUSTER, NEVER)
        since = tb.cycle
        ratios[RETRY_CLUSTER] = 40
        await set_manual_ratios(tb, ratios)
        first = await wait_request(tb, tb.regulators, RETRY_CLUSTER, need(old, 40), since=since)
        expiry = expiry_visit(tb, first.req_cycle, fixed(volt_timeout + need(old, 40) - need(old, 16)))

        # The table commit lands while the raise waits
        await write_table(tb, HIGHER_TABLE)
        await tb.commit_and_wait()
        if tb.cycle >= expiry:
            errors.append(f"table active from cycle {tb.cycle}, after the expiry visit {expiry}")
        tb.regulators.set_mode(RETRY_CLUSTER, NORMAL)
        await wait_fall(tb, first)
        await wait_quiet(tb, errors)

        shakes = requests_since(tb.regulators, RETRY_CLUSTER, since)
        codes = [shake.payload[0] for shake in shakes]
        if codes != [need(old, 40), need(new, 40)]:
            errors.append(f"regulator requests {codes}, expected {need(old, 40)} and then "
                          f"{need(new, 40)} without a retry")
        elif shakes[1].req_cycle != expiry + 2 * VISIT_CYCLES + 1:
            errors.append(f"request for {need(new, 40)} in cycle {shakes[1].req_cycle}, the retry is "
                          f"dropped at the visit in cycle {expiry + VISIT_CYCLES}")
        timeouts = await tb.read("DVFS_TIMEOUT_COUNT") - count
        state = await tb.read("DVFS_STATE")
        if timeouts != 1 or state & 0xFFFF00:
            errors.append(f"{timeouts} timeouts and DVFS_STATE 0x{state:08x}, expected one timeout "
                          f"and no fault")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[RETRY_CLUSTER]
        vcode = (await read_bytes(tb, "DVFS_VCODE"))[RETRY_CLUSTER]
        if (applied, vcode) != (40, need(new, 40)):
            errors.append(f"cluster {RETRY_CLUSTER} at ratio {applied} on code {vcode}")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Spurious acknowledges on both rails
# ============================================================================
SPURIOUS_CLUSTER = 6
SPURIOUS_DRAIN   = 100


def spurious(responders, cluster):
    """Raise an acknowledge with no request, held until released."""

    def action(cycle):
        echo = Handshake(cluster=cluster, payload=(), req_cycle=None, ack_cycle=cycle, spurious=True)
        responders.log.append(echo)
        responders.active[cluster] = echo
        responders.mode[cluster] = STUCK
        responders.phase[cluster] = "acked"
        responders.ack[cluster] = 1

    return action


@test()
class SpuriousBothAcknowledges(ChbTest):
    """Both acknowledges high at an idle cluster drain the voltage rail first.

    No request is raised until both fall. The drain wait expires as stuck and
    restarts on the voltage rail, so a release of the PLL acknowledge alone
    does not move the next expiry.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        hooks = CycleHooks(tb)
        ratios = [16] * NUM_CLUSTERS
        await program_dvfs(tb, ratios, drain=SPURIOUS_DRAIN)
        await wait_quiet(tb, errors)
        cluster = SPURIOUS_CLUSTER
        stuck_bit = 1 << (16 + cluster)

        # Both pins rise together, and a raise is asked for
        rise = tb.cycle + 4
        hooks.at(rise, spurious(tb.regulators, cluster))
        hooks.at(rise, spurious(tb.plls, cluster))
        ratios[cluster] = 24
        await set_manual_ratios(tb, ratios)
        start = next_visit(tb, cluster, rise + 2)
        first = expiry_visit(tb, start + 1, fixed(SPURIOUS_DRAIN))
        before, _ = await tb.apb.read_accepted_in(first, DVFS_STATE_ADDR)
        after, _ = await tb.apb.read_accepted_in(first + 2, DVFS_STATE_ADDR)
        if before & stuck_bit or not before & (1 << cluster):
            errors.append(f"DVFS_STATE 0x{before:08x} in cycle {first - 1}, expected busy, not stuck")
        flags = stuck_bit | 1 << (8 + cluster) | STATE_FAULT_RISE
        if after & flags != flags:
            errors.append(f"DVFS_STATE 0x{after:08x} in cycle {first + 1}, the drain wait started "
                          f"at the visit in cycle {start} expires at the tick visit {first}")

        # The PLL acknowledge falls alone, the voltage drain restarted at the next visit runs on
        await tb.cycles(40)
        tb.plls.release_stuck(cluster)
        await tb.cycles(40)
        await tb.write("DVFS_FAULT", 1 << cluster)
        second = expiry_visit(tb, first + VISIT_CYCLES + 1, fixed(SPURIOUS_DRAIN))
        before, _ = await tb.apb.read_accepted_in(second, DVFS_STATE_ADDR)
        after, _ = await tb.apb.read_accepted_in(second + 2, DVFS_STATE_ADDR)
        if before & stuck_bit or not after & stuck_bit:
            errors.append(f"DVFS_STATE 0x{before:08x} in cycle {second - 1} and 0x{after:08x} in "
                          f"cycle {second + 1}, the voltage drain restarted in cycle "
                          f"{first + VISIT_CYCLES} expires at the tick visit {second}")

        # Released and cleared, the cluster moves
        released = tb.cycle
        tb.regulators.release_stuck(cluster)
        await tb.cycles(4 * VISIT_CYCLES)
        await tb.write("DVFS_FAULT", 1 << cluster)
        await wait_quiet(tb, errors)
        early = [(name, shake.req_cycle) for name, responders in (("volt", tb.regulators), ("freq", tb.plls))
                 for shake in requests_since(responders, cluster, rise) if shake.req_cycle <= released + 4]
        if early:
            errors.append(f"requests {early} raised while an acknowledge was high")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[cluster]
        if applied != 24:
            errors.append(f"cluster {cluster} at ratio {applied} after the release, target 24")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Bounds changed while a wait runs
# ============================================================================
@test()
class BoundsChangedMidWait(ChbTest):
    """VOLT_TIMEOUT with slew and DRAIN_TIME lowered mid-wait, and a PLL timeout of 0.

    A wait already past its new bound expires at the next tick visit, and a
    bound of 0 expires at the first tick visit after the request.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        slew = 2
        await program_dvfs(tb, ratios, volt_timeout=400, pll_timeout=40, drain=2000, slew=slew)
        await wait_quiet(tb, errors)
        settings = table_settings(TABLE)
        step = (need(settings, 24) - need(settings, 16)) << slew

        # Voltage raise of cluster 1 on a silent regulator, VOLT_TIMEOUT 400 then 8
        tb.regulators.set_mode(1, NEVER)
        since = tb.cycle
        ratios[1] = 24
        await set_manual_ratios(tb, ratios)
        shake = await wait_request(tb, tb.regulators, 1, since=since)
        await tb.cycles(3 * TICK_CYCLES)
        active = await commit_field(tb, "DVFS_TIMEOUT", "VOLT", 8)
        expiry = expiry_visit(tb, shake.req_cycle, stepped([(0, 400 + step), (active, 8 + step)]))
        fall = await wait_fall(tb, shake)
        if fall != expiry + 1:
            errors.append(f"voltage request from cycle {shake.req_cycle} fell in cycle {fall}, bound "
                          f"{400 + step} then {8 + step} visits from cycle {active}, expected "
                          f"{expiry + 1}")
        tb.regulators.set_mode(1, NORMAL)
        await wait_quiet(tb, errors)

        # Stuck lock of cluster 2, DRAIN_TIME 2000 then 10
        tb.plls.set_mode(2, STUCK)
        since = tb.cycle
        ratios[2] = 12
        await set_manual_ratios(tb, ratios)
        shake = await wait_request(tb, tb.plls, 2, since=since)
        drain_start = await wait_fall(tb, shake)
        await tb.cycles(3 * TICK_CYCLES)
        active = await commit_field(tb, "DVFS_DRAIN", "DRAIN_TIME", 10)
        expiry = expiry_visit(tb, drain_start, stepped([(0, 2000), (active, 10)]))
        before, _ = await tb.apb.read_accepted_in(expiry, DVFS_STATE_ADDR)
        after, _ = await tb.apb.read_accepted_in(expiry + 2, DVFS_STATE_ADDR)
        if before & (1 << 18) or not after & (1 << 18) or not after & STATE_FAULT_RISE:
            errors.append(f"DVFS_STATE 0x{before:08x} in cycle {expiry - 1} and 0x{after:08x} in "
                          f"cycle {expiry + 1}, the drain from cycle {drain_start} expires at "
                          f"{expiry}")
        tb.plls.release_stuck(2)
        await tb.cycles(4 * VISIT_CYCLES)
        await tb.write("DVFS_FAULT", 1 << 2)
        await wait_quiet(tb, errors)

        # PLL_TIMEOUT 0 on a silent PLL: every request ends at the next tick visit
        await commit_field(tb, "DVFS_TIMEOUT", "PLL", 0)
        count = await tb.read("DVFS_TIMEOUT_COUNT")
        tb.plls.set_mode(3, NEVER)
        since = tb.cycle
        ratios[3] = 12
        await set_manual_ratios(tb, ratios)
        await tb.cycles(6 * TICK_CYCLES)
        shakes = requests_since(tb.plls, 3, since)
        for shake in shakes:
            if shake.req_fall_cycle is None:
                continue
            expiry = expiry_visit(tb, shake.req_cycle, fixed(0))
            if shake.req_fall_cycle != expiry + 1:
                errors.append(f"PLL request from cycle {shake.req_cycle} fell in cycle "
                              f"{shake.req_fall_cycle}, expected {expiry + 1} with a bound of 0")
        timeouts = await tb.read("DVFS_TIMEOUT_COUNT") - count
        state = await tb.read("DVFS_STATE")
        if len(shakes) < 4 or timeouts < 4 or not state & (1 << 11):
            errors.append(f"{len(shakes)} PLL requests, {timeouts} timeouts and DVFS_STATE "
                          f"0x{state:08x}, a faulted cluster keeps retrying its frequency")
        if {shake.payload for shake in shakes} != {(12,)}:
            errors.append(f"PLL payloads {[shake.payload for shake in shakes]}, expected 12")
        await commit_field(tb, "DVFS_TIMEOUT", "PLL", 40)
        tb.plls.set_mode(3, NORMAL)
        await tb.write("DVFS_FAULT", 1 << 3)
        await wait_quiet(tb, errors)
        applied = await read_bytes(tb, "DVFS_RATIO")
        if applied[1:4] != [24, 12, 12]:
            errors.append(f"clusters 1 to 3 at ratios {applied[1:4]}, expected 24, 12 and 12")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Targets above the top of the table, all clusters at once
# ============================================================================
TOP_TABLE = TABLE[:15] + [(68, 130)]


@test()
class TargetsAboveTableTop(ChbTest):
    """OP_RATIO[15] caps every target, and ratios above entry 14 need OP_VCODE[15].

    All eight clusters move in the same epochs. A table commit that lowers
    OP_RATIO[15] brings every cluster above it down at the first visit that
    reads the new bank, which for cluster 0 is one round after the boundary.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        await program_dvfs(tb, [16] * NUM_CLUSTERS, table=TOP_TABLE)
        await wait_quiet(tb, errors)
        settings = table_settings(TOP_TABLE)
        since = tb.cycle
        ratios = [200, 255, 69, 68, 100, 65, 90, 250]
        await set_manual_ratios(tb, ratios, commit=False)
        await tb.commit_and_wait()
        await wait_quiet(tb, errors)
        expected = [min(ratio, 68) for ratio in ratios]
        applied = await read_bytes(tb, "DVFS_RATIO")
        vcodes = await read_bytes(tb, "DVFS_VCODE")
        if applied != expected or vcodes != [130] * NUM_CLUSTERS:
            errors.append(f"ratios {applied} on codes {vcodes}, expected {expected} on "
                          f"{need(settings, 65)}")
        for cluster in range(NUM_CLUSTERS):
            steps = rail_steps(tb, cluster, since)
            if steps != [("volt", 130), ("core", 130), ("freq", expected[cluster])]:
                errors.append(f"cluster {cluster} requests {steps}")

        # Entry 15 lowered to 66
        since = tb.cycle
        lowered = TOP_TABLE[:15] + [(66, 130)]
        await write_table(tb, lowered)
        await tb.commit_and_wait()
        active = tb.cycle
        await wait_quiet(tb, errors)
        applied = await read_bytes(tb, "DVFS_RATIO")
        expected = [min(ratio, 66) for ratio in ratios]
        if applied != expected:
            errors.append(f"ratios {applied} after OP_RATIO[15] fell to 66, expected {expected}")
        for cluster in range(NUM_CLUSTERS):
            shakes = requests_since(tb.plls, cluster, since)
            if cluster == 5 and shakes:
                errors.append(f"cluster 5 at 65 moved: {[h.payload for h in shakes]}")
            if cluster != 5 and ([h.payload for h in shakes] != [(66,)]
                                 or shakes[0].req_cycle != next_visit(tb, cluster, active + 1) + 1):
                errors.append(f"cluster {cluster} PLL requests {[(h.req_cycle, h.payload) for h in shakes]}, "
                              f"expected 66 from its first visit after cycle {active}")
            if requests_since(tb.regulators, cluster, since):
                errors.append(f"cluster {cluster} changed its rail at ratio 66, which needs 130 too")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Table hold ended by a stuck drain
# ============================================================================
# Ratios 16 to 24 at code 100, and the raised table asks 110 from ratio 22 on
RAISE_TABLE  = [(16 + 2 * index, 100 + 4 * max(index - 4, 0)) for index in range(16)]
RAISED_TABLE = [(ratio, max(vcode, 110)) if ratio >= 22 else (ratio, vcode) for ratio, vcode in RAISE_TABLE]
STUCK_CLUSTER = 2


@test()
class TableHoldEndedByStuckDrain(ChbTest):
    """A frequency raise times out, its lock comes late and sticks, and the drain expiry ends L.

    The held table commit is made at the first boundary after the stuck
    fault, the cluster is throttled at level 7, and after release and clear
    the rail rises to the new need before the frequency.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        hooks = CycleHooks(tb)
        await tb.write("DROOP_TIMING", (1 << 16) | 1)
        await tb.write("DROOP_SLOT", 1)
        ratios = [16] * NUM_CLUSTERS
        ratios[STUCK_CLUSTER] = 20
        pll_timeout, drain = 40, 20
        await program_dvfs(tb, ratios, table=RAISE_TABLE, pll_timeout=pll_timeout, drain=drain, safe=16)
        await wait_quiet(tb, errors)
        new = table_settings(RAISED_TABLE)

        # Raise 20 to 24 on a silent PLL, with the raised table committed while it waits
        tb.plls.set_mode(STUCK_CLUSTER, NEVER)
        since = tb.cycle
        ratios[STUCK_CLUSTER] = 24
        await set_manual_ratios(tb, ratios)
        shake = await wait_request(tb, tb.plls, STUCK_CLUSTER, 24, since=since)
        timeout = expiry_visit(tb, shake.req_cycle, fixed(pll_timeout))
        hooks.at(timeout - 1, acknowledge(tb.plls, STUCK_CLUSTER, stuck=True))
        await write_table(tb, RAISED_TABLE)
        await tb.commit()
        committed = tb.apb.last.cycle
        stuck = expiry_visit(tb, timeout + 1, fixed(drain))
        boundary = boundary_at_or_after(tb, stuck + 1)
        if boundary_at_or_after(tb, committed + 1) >= boundary:
            errors.append(f"no boundary between the commit in cycle {committed} and the stuck "
                          f"fault in cycle {stuck}, the hold is not exercised")
        word, _ = await tb.apb.read_accepted_in(boundary + 1, CTRL_ADDR)
        after, _ = await tb.apb.read_accepted_in(boundary + 3, CTRL_ADDR)
        if not word & 2 or after & 2:
            errors.append(f"CTRL 0x{word:x} in cycle {boundary} and 0x{after:x} in cycle "
                          f"{boundary + 2}, the table commit is due at the boundary after the stuck "
                          f"fault in cycle {stuck}")
        state = await tb.read("DVFS_STATE")
        if state >> 16 & 0xFF != 1 << STUCK_CLUSTER:
            errors.append(f"DVFS_STATE 0x{state:08x}, cluster {STUCK_CLUSTER} not stuck")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[STUCK_CLUSTER]
        if applied != 24:
            errors.append(f"ratio {applied} after the PLL timeout, expected the higher of 20 and 24")
        await tb.cycles(64)
        if tb.ports.cluster_throttle(STUCK_CLUSTER) != [7] * 4:
            errors.append(f"stuck cluster throttle {tb.ports.cluster_throttle(STUCK_CLUSTER)}")
        shakes = requests_since(tb.plls, STUCK_CLUSTER, since)
        if [h.payload for h in shakes] != [(24,)]:
            errors.append(f"PLL requests {[(h.req_cycle, h.payload) for h in shakes]}, the retry "
                          f"waits for the acknowledge and is cleared by the stuck fault")

        # Released, the faulted cluster falls to the safe ratio
        since = tb.cycle
        tb.plls.release_stuck(STUCK_CLUSTER)
        await wait_quiet(tb, errors)
        steps = rail_steps(tb, STUCK_CLUSTER, since)
        if steps != [("freq", 16)]:
            errors.append(f"after the release: {steps}, expected the safe ratio 16")

        # Cleared, the rail rises to the new need before the frequency
        since = tb.cycle
        await tb.write("DVFS_FAULT", 1 << STUCK_CLUSTER)
        await wait_quiet(tb, errors)
        steps = rail_steps(tb, STUCK_CLUSTER, since)
        expected = [("volt", need(new, 24)), ("core", need(new, 24)), ("freq", 24)]
        if steps != expected:
            errors.append(f"after the clear: {steps}, expected {expected}")
        applied = (await read_bytes(tb, "DVFS_RATIO"))[STUCK_CLUSTER]
        if applied != 24:
            errors.append(f"cluster {STUCK_CLUSTER} at ratio {applied}, expected 24")
        self.logger.info(f"raise from cycle {shake.req_cycle}, timeout at {timeout}, commit written "
                         f"in cycle {committed}, stuck at {stuck}, table made at the boundary ending "
                         f"cycle {boundary}")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Telemetry
# ============================================================================
EMERG_THRESHOLD = 10
IDLE_CODE       = 63
EVENT_CYCLES    = 3
HAND_OVER_GAP   = 24
READ_CYCLE      = 40
ENERGY_EPOCHS   = 6

# Leakage of -2^6.5 W on every cluster, with B_COEF and C_COEF at 0
NEGATIVE_LEAK = SIGN_BIT | 6656


def start_telemetry(tb):
    tb.fast_path.start()
    tb.release.start()
    tb.telemetry.start()
    tb.irq.start()


def finish_telemetry(test, tb, errors):
    for line in errors[:30]:
        test.logger.error(line)
    tb.telemetry.check()
    tb.fast_path.check()
    tb.irq.check()
    assert not errors, f"{len(errors)} errors"


async def program_margins(tb):
    for cluster in range(NUM_CLUSTERS):
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)


def droop_round(tb, end, round_index):
    """An emergency on one core of every cluster, all ending in cycle `end`. Returns the entries."""
    entries = []
    for cluster in range(NUM_CLUSTERS):
        core = 4 * cluster + cluster % 4
        code = 1 + (cluster + round_index) % EMERG_THRESHOLD
        start = end - EVENT_CYCLES - cluster % 3
        tb.cores.schedule_margin(start - 1, core, code)
        tb.cores.schedule_margin(end - 1, core, IDLE_CODE)
        stamp = ((start - tb.clock.release_cycle) >> 3) & TIMESTAMP_MASK
        entries.append(pack_record(cluster, stamp, code))
    return entries


async def fill_log(tb, rounds):
    entries = []
    for index in range(rounds):
        end = tb.cycle + 12
        entries += droop_round(tb, end, index)
        await tb.until(end + HAND_OVER_GAP)
    return entries


async def expect(tb, errors, name, expected, what=""):
    value = await tb.read(name)
    if value != expected:
        errors.append(f"{name}{what}: read 0x{value:x}, expected 0x{expected:x}")
    return value


@test()
class EnergyOfNegativePower(ChbTest):
    """A negative published power adds its magnitude to the energy counter."""

    async def body(self, tb):
        errors = []
        start_telemetry(tb)
        await tb.write("POWER_LEAK_A", NEGATIVE_LEAK)
        await tb.write("POWER_LEAK", 0)
        await tb.commit_and_wait()
        await tb.epochs(2)

        previous = None
        checked = 0
        for _ in range(ENERGY_EPOCHS):
            await tb.until(tb.clock.cycle_of(tb.epoch() + 1, READ_CYCLE))
            epoch = tb.epoch()
            words = [await tb.read(f"CLUSTER_POWER{cluster}") for cluster in range(NUM_CLUSTERS)]
            values = []
            for cluster in range(NUM_CLUSTERS):
                low = await tb.read(f"ENERGY_LO{cluster}")
                values.append((await tb.read(f"ENERGY_HI{cluster}") << 32) | low)
            assert tb.epoch() == epoch, "energy readout crossed a boundary"
            for cluster, word in enumerate(words):
                if word & ZERO_BIT or not word & SIGN_BIT:
                    errors.append(f"epoch {epoch}: CLUSTER_POWER{cluster} 0x{word:05x} is not negative")
            if previous is not None:
                for cluster in range(NUM_CLUSTERS):
                    step = (values[cluster] - previous[cluster]) % (1 << 64)
                    allowed = antilog_results(words[cluster] & ~SIGN_BIT)
                    checked += 1
                    if step not in allowed:
                        errors.append(f"epoch {epoch} cluster {cluster}: power 0x{words[cluster]:05x} "
                                      f"added {step}, its magnitude gives {allowed}")
            previous = values
        self.logger.info(f"{checked} increments of negative powers checked")
        assert checked == NUM_CLUSTERS * (ENERGY_EPOCHS - 1)
        finish_telemetry(self, tb, errors)


@test()
class LogLevelAtDepth(ChbTest):
    """LOG_LEVEL at levels 32, 33 and 63 on a full log, and the level field width."""

    async def body(self, tb):
        errors = []
        start_telemetry(tb)
        await program_margins(tb)
        level_bit = 1 << IRQ_LOG_LEVEL
        await tb.write("DROOP_LOG_LEVEL", 0)
        await fill_log(tb, LOG_DEPTH // NUM_CLUSTERS)
        await expect(tb, errors, "DROOP_LOG_COUNT", LOG_DEPTH, " when full")
        if await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL set with DROOP_LOG_LEVEL at 0")

        # Level 32 on a full log raises the source
        await tb.write("DROOP_LOG_LEVEL", LOG_DEPTH)
        await tb.cycles(2)
        await tb.write("IRQ_STATUS", level_bit)
        if not await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL not set with 32 entries at level 32")

        # Levels above 32 never raise it
        for word, level in ((LOG_DEPTH + 1, 33), (0xFFFF_FFE1, 33), (0x3F, 63)):
            await tb.write("DROOP_LOG_LEVEL", word)
            await expect(tb, errors, "DROOP_LOG_LEVEL", level, f" after a write of 0x{word:x}")
            await tb.write("IRQ_STATUS", level_bit)
            await tb.cycles(4)
            if await tb.read("IRQ_STATUS") & level_bit:
                errors.append(f"LOG_LEVEL set at level {level} with a full log")

        # One pop below level 32 and the source falls
        await tb.write("DROOP_LOG_LEVEL", LOG_DEPTH)
        await tb.read("DROOP_LOG_POP")
        await tb.write("IRQ_STATUS", level_bit)
        await tb.cycles(4)
        if await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL set with 31 entries at level 32")
        finish_telemetry(self, tb, errors)


# ============================================================================
# Fault clear meeting a stuck expiry
# ============================================================================
CLEAR_CLUSTER = 5


@test()
class FaultClearMeetsStuckExpiry(ChbTest):
    """A clear acting one visit before a drain expiry, and one acting at that visit.

    A visit takes the clear pulses up to the cycle before it. The clear acts
    first and the expiry sets fault and stuck again. Cleared one visit
    earlier, the flag rises on the expiry edge and FAULT_RISE follows.
    Cleared by the expiry visit itself, the flag stays high and does not
    rise.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        drain = 20
        await program_dvfs(tb, ratios, drain=drain)
        await wait_quiet(tb, errors)
        cluster = CLEAR_CLUSTER
        fault_bit, stuck_bit = 1 << (8 + cluster), 1 << (16 + cluster)

        # The lock sticks after a frequency lower, and the drain expires as stuck
        tb.plls.set_mode(cluster, STUCK)
        since = tb.cycle
        ratios[cluster] = 12
        await set_manual_ratios(tb, ratios)
        shake = await wait_request(tb, tb.plls, cluster, since=since)
        expiry = expiry_visit(tb, await wait_fall(tb, shake), fixed(drain))

        # Clear at the visit before the next expiry, the pulse in the cycle before that visit
        expiry = expiry_visit(tb, expiry + VISIT_CYCLES + 1, fixed(drain))
        pulse = expiry - VISIT_CYCLES - 1
        await tb.apb.write_accepted_in(pulse - 1, DVFS_FAULT_ADDR, 1 << cluster)
        cleared, _ = await tb.apb.read_accepted_in(pulse + 3, DVFS_STATE_ADDR)
        again, _ = await tb.apb.read_accepted_in(expiry + 2, DVFS_STATE_ADDR)
        if cleared & (fault_bit | stuck_bit):
            errors.append(f"DVFS_STATE 0x{cleared:08x} in cycle {pulse + 2}, cleared at the visit "
                          f"in cycle {pulse + 1}")
        if again & (fault_bit | stuck_bit | STATE_FAULT_RISE) != fault_bit | stuck_bit | STATE_FAULT_RISE:
            errors.append(f"DVFS_STATE 0x{again:08x} in cycle {expiry + 1}, after the stuck expiry "
                          f"in cycle {expiry} that follows a clear")

        # Clear at the expiry visit, the pulse in the cycle before it
        expiry = expiry_visit(tb, expiry + VISIT_CYCLES + 1, fixed(drain))
        await tb.apb.write_accepted_in(expiry - 2, DVFS_FAULT_ADDR, 1 << cluster)
        during, _ = await tb.apb.read_accepted_in(expiry + 2, DVFS_STATE_ADDR)
        if during & (fault_bit | stuck_bit) != fault_bit | stuck_bit:
            errors.append(f"DVFS_STATE 0x{during:08x} in cycle {expiry + 1}, a clear taken by the "
                          f"expiry visit {expiry} is undone by the expiry")
        if during & STATE_FAULT_RISE:
            errors.append(f"DVFS_STATE 0x{during:08x} in cycle {expiry + 1}: FAULT_RISE with a fault "
                          f"flag that stayed high over the edge ending cycle {expiry}")
        model = tb.dvfs.status_at(expiry + 1)["DVFS_STATE"]
        if model != during:
            errors.append(f"DVFS_STATE 0x{during:08x} in cycle {expiry + 1}, model 0x{model:08x}")

        status = await tb.read("IRQ_STATUS")
        if status >> IRQ_DVFS_FAULT & 1 != 1:
            errors.append(f"IRQ_STATUS 0x{status:04x}, the earlier stuck faults set DVFS_FAULT")
        errors.extend(await tb.compare_status(DVFS_STATUS))

        tb.plls.release_stuck(cluster)
        await tb.cycles(4 * VISIT_CYCLES)
        await tb.write("DVFS_FAULT", 1 << cluster)
        await wait_quiet(tb, errors)
        finish(self, tb, errors)


# ============================================================================
# Acknowledges high through reset
# ============================================================================
@test()
class AcknowledgeThroughReset(ChbTest):
    """Acknowledges held high through reset start drain waits at the first visits.

    Cluster 2 is visited first in cycle 2 and cluster 7 in cycle 7. With the
    tick phase at 0 after reset, both drains expire as stuck at known visits.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        hooks = CycleHooks(tb)
        hooks.at(tb.cycle + 2, spurious(tb.regulators, 2))
        hooks.at(tb.cycle + 2, spurious(tb.plls, 7))
        await tb.cycles(37)
        release = await tb.reset()

        # Busy from the first visit, no request
        early, _ = await tb.apb.read_accepted_in(release + 4, DVFS_STATE_ADDR)
        later, _ = await tb.apb.read_accepted_in(release + 10, DVFS_STATE_ADDR)
        if early & 0xFFFFFF != 1 << 2 or later & 0xFFFFFF != (1 << 2) | (1 << 7):
            errors.append(f"DVFS_STATE 0x{early:08x} in cycle 3 and 0x{later:08x} in cycle 9 after "
                          f"reset, expected busy from the first visits of clusters 2 and 7")
        await tb.write("DVFS_DRAIN", 20)
        await tb.commit_and_wait()
        active = tb.cycle
        bound = stepped([(0, 1024), (active, 20)])
        for cluster, stuck_bit in ((2, 1 << 18), (7, 1 << 23)):
            expiry = expiry_visit(tb, release + cluster + 1, bound)
            before, _ = await tb.apb.read_accepted_in(expiry, DVFS_STATE_ADDR)
            after, _ = await tb.apb.read_accepted_in(expiry + 2, DVFS_STATE_ADDR)
            if before & stuck_bit or not after & stuck_bit or not after & STATE_FAULT_RISE:
                errors.append(f"cluster {cluster}: DVFS_STATE 0x{before:08x} in cycle "
                              f"{local(tb, expiry) - 1} and 0x{after:08x} in cycle "
                              f"{local(tb, expiry) + 1} after reset, drain expiry due at {local(tb, expiry)}")
        quiet = [shake.req_cycle for responders in (tb.regulators, tb.plls) for cluster in (2, 7)
                 for shake in requests_since(responders, cluster, release)]
        if quiet:
            errors.append(f"requests of clusters 2 and 7 in cycles {quiet} under a high acknowledge")

        tb.regulators.release_stuck(2)
        tb.plls.release_stuck(7)
        await tb.cycles(4 * VISIT_CYCLES)
        await tb.write("DVFS_FAULT", 0xFF)
        await wait_quiet(tb, errors)
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Activity windows at the top level
# ============================================================================
ACT_EXPONENT  = -4
ACT_INCREMENT = 7
WINDOW_EPOCHS = 8
BOOT_VCODE    = 64


def event_words(tb):
    """Packed increments of ACT_INCREMENT on event 0 of one core, for every core."""
    words = []
    for core in range(NUM_CORES):
        increments = [[0] * NUM_EVENTS for _ in range(NUM_CORES)]
        increments[core][0] = ACT_INCREMENT
        words.append(tb.cores.pack_events(increments))
    return words


def activity_settings(mantissa):
    """Event 0 weighted by `mantissa`, one volt and unit capacitance, no leakage."""
    return PowerSettings(mantissa=[mantissa] + [0] * (NUM_EVENTS - 1), shift=[0] * NUM_EVENTS,
                         act_exponent=ACT_EXPONENT, volt_exponent=-6, volt_offset=0,
                         log_c=Lns.from_log2(0.0), leak_a=Lns.unpack(ZERO_BIT))


async def check_windows(tb, errors, first_window, events_of, settings_of, epochs=WINDOW_EPOCHS):
    """Compare the cluster powers of each window from `first_window` with the power model.

    `events_of(window)` gives the event 0 count of every core in the window and
    `settings_of(window)` the settings active in its epoch.
    """
    checked = 0
    for _ in range(epochs):
        await tb.until(tb.clock.cycle_of(tb.epoch() + 1, 8))
        window = tb.epoch() - 2
        words = [await tb.read(f"CLUSTER_POWER{cluster}") for cluster in range(NUM_CLUSTERS)]
        if window < first_window:
            continue
        settings = settings_of(window)
        counts = [[events] + [0] * (NUM_EVENTS - 1) for events in events_of(window)]
        model = power_model.power(power_model.activity(counts, settings), [BOOT_VCODE] * NUM_CLUSTERS,
                                  [0] * NUM_CLUSTERS, settings)
        for cluster, word in enumerate(words):
            checked += 1
            if power_model.ulp_error(word, model.cluster[cluster]) > model.cluster_bound[cluster]:
                errors.append(f"window {window} CLUSTER_POWER{cluster} 0x{word:05x}, model "
                              f"{model.cluster[cluster]:.4f} W")
    return checked


def finish_activity(test, tb, errors, checked, least):
    for line in errors[:30]:
        test.logger.error(line)
    test.logger.info(f"{checked} cluster powers checked")
    assert checked >= least, f"only {checked} cluster powers checked"
    tb.fast_path.check()
    assert not errors, f"{len(errors)} errors"


@test()
class ActivityWindowEdges(ChbTest):
    """Increments at the last and first cycle of a window land in the right window.

    Core c presents 7 events in epoch cycle 288 + c of even epochs, the first
    cycle of the next window, and in 287 + c of odd epochs, the last cycle of
    the current one. Windows of odd epochs hold 14 events per core and those
    of even epochs none, which the published cluster powers show.
    """

    async def body(self, tb):
        errors = []
        tb.fast_path.start()
        tb.release.start()
        words = event_words(tb)

        def source(cycle):
            clock = tb.clock
            if clock.in_reset or clock.release_cycle is None or cycle < clock.release_cycle:
                return 0
            epoch, epoch_cycle = clock.epoch(cycle), clock.epoch_cycle(cycle)
            core = epoch_cycle - (288 if epoch % 2 == 0 else 287)
            return words[core] if 0 <= core < NUM_CORES else 0

        tb.cores.set_event_source(source)
        settings = activity_settings(1)
        for name, value in settings.registers().items():
            await tb.write(name, value)
        await tb.commit_and_wait()
        checked = await check_windows(tb, errors, tb.epoch(),
                                      lambda window: [2 * ACT_INCREMENT * (window % 2)] * NUM_CORES,
                                      lambda window: settings)
        finish_activity(self, tb, errors, checked, NUM_CLUSTERS * (WINDOW_EPOCHS - 3))


@test()
class ActivityWeightsAtBoundary(ChbTest):
    """The last visit of every window uses the weights of its own epoch.

    Core c presents 7 events in epoch cycle 286 + c, which only its closing
    visit at 288 + c reads. For cores 29 to 31 that visit ends within three
    cycles of the boundary at which new weights are committed.
    """

    async def body(self, tb):
        errors = []
        tb.fast_path.start()
        tb.release.start()
        words = event_words(tb)

        def source(cycle):
            clock = tb.clock
            if clock.in_reset or clock.release_cycle is None or cycle < clock.release_cycle:
                return 0
            core = clock.epoch_cycle(cycle) - 286
            return words[core] if 0 <= core < NUM_CORES else 0

        tb.cores.set_event_source(source)
        before, after = activity_settings(1), activity_settings(3)
        for name, value in before.registers().items():
            await tb.write(name, value)
        await tb.commit_and_wait()
        first = tb.epoch()
        await tb.epochs(2)
        await tb.write("ACT_MANTISSA", after.act_mantissa_word())
        await tb.commit_and_wait()
        changed = tb.epoch()
        checked = await check_windows(tb, errors, first, lambda window: [ACT_INCREMENT] * NUM_CORES,
                                      lambda window: after if window >= changed else before,
                                      epochs=changed - first + 4)
        finish_activity(self, tb, errors, checked, NUM_CLUSTERS * (changed - first + 1))


# ============================================================================
# Retry payload across a slew commit
# ============================================================================
SLEW_CLUSTER = 1


@test()
class RetryKeepsSlew(ChbTest):
    """VOLT_SLEW committed while a raise waits: the retry keeps slew 0 and its bound.

    The retry is bounded by VOLT_TIMEOUT + (255 << volt_slew) with the slew
    of its own payload. The next new request carries the new slew.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        volt_timeout = 40
        await program_dvfs(tb, ratios, volt_timeout=volt_timeout, slew=0)
        await wait_quiet(tb, errors)
        settings = table_settings(TABLE)

        tb.regulators.set_mode(SLEW_CLUSTER, NEVER)
        since = tb.cycle
        ratios[SLEW_CLUSTER] = 24
        await set_manual_ratios(tb, ratios)
        first = await wait_request(tb, tb.regulators, SLEW_CLUSTER, since=since)
        await commit_field(tb, "DVFS_CTRL", "VOLT_SLEW", 3)
        expiry = expiry_visit(tb, first.req_cycle, fixed(volt_timeout + need(settings, 24) - need(settings, 16)))
        if tb.cycle >= expiry:
            errors.append(f"slew active from cycle {tb.cycle}, after the first expiry {expiry}")
        retry = await wait_request(tb, tb.regulators, SLEW_CLUSTER, since=first.req_cycle + 1)
        fall = await wait_fall(tb, retry)
        expected = expiry_visit(tb, retry.req_cycle, fixed(volt_timeout + 255)) + 1
        if retry.payload != first.payload or first.payload != (need(settings, 24), 0):
            errors.append(f"payloads {first.payload} and {retry.payload}, the retry keeps (60, 0)")
        if fall != expected:
            errors.append(f"retry from cycle {retry.req_cycle} fell in cycle {fall}, its slew of 0 "
                          f"bounds it to cycle {expected}")

        # Faulted, repaired and cleared, a new request takes slew 3
        await wait_quiet(tb, errors)
        tb.regulators.set_mode(SLEW_CLUSTER, NORMAL)
        since = tb.cycle
        await tb.write("DVFS_FAULT", 1 << SLEW_CLUSTER)
        await wait_quiet(tb, errors)
        payloads = [shake.payload for shake in requests_since(tb.regulators, SLEW_CLUSTER, since)]
        if payloads != [(need(settings, 24), 3)]:
            errors.append(f"regulator payloads {payloads} after the clear, expected (60, 3)")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Every cluster times out in one round
# ============================================================================
@test()
class AllClustersTimeOut(ChbTest):
    """Eight voltage raises time out at consecutive visits, twice, and fault every cluster.

    DVFS_TIMEOUT_COUNT counts each of the back-to-back pulses.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        volt_timeout = 40
        await program_dvfs(tb, [16] * NUM_CLUSTERS, volt_timeout=volt_timeout)
        await wait_quiet(tb, errors)
        settings = table_settings(TABLE)
        count = await tb.read("DVFS_TIMEOUT_COUNT")
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.set_mode(cluster, NEVER)
        since = tb.cycle
        await set_manual_ratios(tb, [24] * NUM_CLUSTERS)

        for attempt, bound in ((1, volt_timeout + need(settings, 24) - need(settings, 16)),
                               (2, volt_timeout + 255)):
            shakes = [await wait_request(tb, tb.regulators, cluster, since=since)
                      for cluster in range(NUM_CLUSTERS)]
            expiries = sorted(expiry_visit(tb, shake.req_cycle, fixed(bound)) for shake in shakes)
            if expiries != list(range(expiries[0], expiries[0] + NUM_CLUSTERS)):
                errors.append(f"attempt {attempt}: expiry visits {expiries} are not consecutive")
            middle = expiries[0] + 4
            state, _ = await tb.apb.read_accepted_in(middle + 1, DVFS_STATE_ADDR)
            if not state & STATE_TIMEOUT:
                errors.append(f"attempt {attempt}: DVFS_STATE 0x{state:08x} in cycle {middle}, inside "
                              f"the run of timeout pulses")
            await tb.until(expiries[-1] + 2)
            seen = await tb.read("DVFS_TIMEOUT_COUNT") - count
            if seen != attempt * NUM_CLUSTERS:
                errors.append(f"attempt {attempt}: DVFS_TIMEOUT_COUNT rose by {seen}, expected "
                              f"{attempt * NUM_CLUSTERS}")
            since = max(shake.req_cycle for shake in shakes) + 1

        faulted = await tb.read("DVFS_FAULT")
        status = await tb.read("IRQ_STATUS")
        mask = (1 << IRQ_DVFS_TIMEOUT) | (1 << IRQ_DVFS_FAULT)
        if faulted != 0xFF or status & mask != mask:
            errors.append(f"DVFS_FAULT 0x{faulted:02x} and IRQ_STATUS 0x{status:04x} after two "
                          f"timeouts of every cluster")
        await wait_quiet(tb, errors)
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.set_mode(cluster, NORMAL)
        await tb.write("DVFS_FAULT", 0xFF)
        await wait_quiet(tb, errors)
        applied = await read_bytes(tb, "DVFS_RATIO")
        if applied != [24] * NUM_CLUSTERS:
            errors.append(f"ratios {applied} after repair and clear, expected 24 everywhere")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Uncertain rail at the target ratio
# ============================================================================
UNCERTAIN_CLUSTER = 3


@test()
class UncertainRailSettles(ChbTest):
    """A rail left uncertain by two timeouts is requested at its need once the fault clears.

    The faulted cluster raises no voltage request although U is set. After
    the clear, T equals R and VL equals V, so U alone calls for the request.
    """

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        await program_dvfs(tb, ratios, volt_timeout=8, safe=16)
        await wait_quiet(tb, errors)
        settings = table_settings(TABLE)
        cluster = UNCERTAIN_CLUSTER

        tb.regulators.set_mode(cluster, NEVER)
        ratios[cluster] = 24
        await set_manual_ratios(tb, ratios)
        for _ in range(40):
            await tb.cycles(TICK_CYCLES // 2)
            if (await tb.read("DVFS_FAULT")) >> cluster & 1:
                break
        await wait_quiet(tb, errors)
        tb.regulators.set_mode(cluster, NORMAL)
        ratios[cluster] = 16
        await set_manual_ratios(tb, ratios, commit=False)
        await tb.commit_and_wait()
        since = tb.cycle
        await tb.cycles(4 * TICK_CYCLES)
        faulted = (await tb.read("DVFS_FAULT")) >> cluster & 1
        vcode = (await read_bytes(tb, "DVFS_VCODE"))[cluster]
        if not faulted or vcode != need(settings, 16) or requests_since(tb.regulators, cluster, since):
            errors.append(f"fault {faulted}, code {vcode} and regulator requests "
                          f"{[h.payload for h in requests_since(tb.regulators, cluster, since)]} "
                          f"before the clear, expected a quiet faulted cluster on {need(settings, 16)}")

        await tb.write("DVFS_FAULT", 1 << cluster)
        pulse = tb.apb.last.cycle + 1
        await wait_quiet(tb, errors)
        shakes = requests_since(tb.regulators, cluster, since)
        if ([h.payload[0] for h in shakes] != [need(settings, 16)]
                or shakes[0].req_cycle != next_visit(tb, cluster, pulse + 1) + 1):
            errors.append(f"regulator requests {[(h.req_cycle, h.payload) for h in shakes]} after the "
                          f"clear in cycle {pulse}, expected {need(settings, 16)} from the next visit")
        if requests_since(tb.plls, cluster, since):
            errors.append("PLL request at the target ratio")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)
