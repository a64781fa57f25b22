# ============================================================================
# test_dvfs.py : DVFS ordering, timeouts, faults and caps at the top level
# ============================================================================

import random

from model.dvfs import TICK_SHIFT, dvfs_settings_from, need
from model.regs import IRQ_DVFS_FAULT, IRQ_DVFS_TIMEOUT
from tb import (AFTER_RESET, DOUBLE, LATE, NEVER, NORMAL, NUM_CLUSTERS, NUM_SENSORS, STUCK, ChbTest,
                test)

SEED_MANUAL_TARGETS = 0x5EED_0501
SEED_TABLE_REWRITE  = 0x5EED_0502
SEED_DVFS_STRESS    = 0x5EED_0503
SEED_ACK_PHASE      = 0x5EED_0504

VISIT_CYCLES = 8
TICK_CYCLES  = VISIT_CYCLES << TICK_SHIFT
DVFS_STATUS  = ["DVFS_STATE", "DVFS_RATIO_LO", "DVFS_RATIO_HI", "DVFS_VCODE_LO", "DVFS_VCODE_HI",
               "IRQ_STATUS", "DVFS_TIMEOUT_COUNT"]

# Operating points: ratio 8 + 4 i at code 40 + 5 i
TABLE = [(8 + 4 * index, 40 + 5 * index) for index in range(16)]


async def program_dvfs(tb, manual=True, ratios=None, table=TABLE, volt_timeout=40, pll_timeout=30,
                       drain=20, slew=0, safe=12, hot=30, ext=24):
    for index, (ratio, vcode) in enumerate(table):
        await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)
    await tb.write("DVFS_TIMEOUT", (pll_timeout << 16) | volt_timeout)
    await tb.write("DVFS_DRAIN", drain)
    await tb.write("DVFS_CAP_RATIO", (ext << 16) | (hot << 8) | safe)
    if ratios is not None:
        await set_manual_ratios(tb, ratios, commit=False)
    await tb.write("DVFS_CTRL", (slew << 4) | int(manual))
    await tb.commit_and_wait()


async def set_manual_ratios(tb, ratios, commit=True):
    low = sum(ratio << (8 * n) for n, ratio in enumerate(ratios[:4]))
    high = sum(ratio << (8 * n) for n, ratio in enumerate(ratios[4:]))
    await tb.write("MANUAL_RATIO_LO", low)
    await tb.write("MANUAL_RATIO_HI", high)
    if commit:
        await tb.commit()


def start_checkers(tb):
    tb.fast_path.start()
    tb.release.start()
    tb.dvfs.start()


def finish(test, tb, errors):
    for line in errors[:30]:
        test.logger.error(line)
    tb.dvfs.check()
    tb.fast_path.check()
    tb.release.check()
    tb.irq.check()
    test.logger.info(f"{tb.dvfs.ordering.checked} requests checked for ordering, "
                     f"{len(tb.regulators.log)} regulator and {len(tb.plls.log)} PLL handshakes")
    assert not errors, f"{len(errors)} DVFS errors"


async def wait_quiet(tb, errors, limit=20000):
    """Wait until no request is high and the model has had nothing pending for four visits."""
    quiet = 0
    for _ in range(limit // VISIT_CYCLES):
        model = tb.dvfs.model
        busy = any(state.busy or state.retry
                   for state in model.clusters)
        dut = tb.dut
        busy = busy or int(dut.volt_req.value) or int(dut.freq_req.value) or int(dut.core_vreq.value)
        quiet = 0 if busy else quiet + 1
        if quiet >= 4:
            return
        await tb.cycles(VISIT_CYCLES)
    states = [(n, state.ratio, state.vlow, state.volt_req, state.freq_req, state.drain, state.fault)
              for n, state in enumerate(tb.dvfs.model.clusters)]
    requests = f"volt_req 0x{int(tb.dut.volt_req.value):02x} freq_req 0x{int(tb.dut.freq_req.value):02x}"
    errors.append(f"DVFS did not settle: model (cluster, R, VL, vreq, freq, drain, fault) {states}, "
                  f"{requests}")


def core_steps(tb, cluster, since):
    """(cycle, "core", code) of every core step of the cluster raised after cycle `since`.

    The code is a tuple by core, None for a core that takes no part, unless
    every core steps to one code.
    """
    groups = {}
    for index in range(4):
        for shake in tb.core_regulators.handshakes(4 * cluster + index):
            if shake.req_cycle is not None and shake.req_cycle > since:
                groups.setdefault(shake.req_cycle, [None] * 4)[index] = shake.payload[0]
    return [(cycle, "core", payloads[0] if len(set(payloads)) == 1 else tuple(payloads))
            for cycle, payloads in groups.items()]


async def applied_ratios(tb):
    low = await tb.read("DVFS_RATIO_LO")
    high = await tb.read("DVFS_RATIO_HI")
    word = low | (high << 32)
    return [(word >> (8 * n)) & 0xFF for n in range(NUM_CLUSTERS)]


# ============================================================================
# Ordering
# ============================================================================
@test()
class ManualRandomTargets(ChbTest):
    """Random manual targets: ordering on the ports and the model cycle by cycle."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_MANUAL_TARGETS)
        start_checkers(tb)
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.delay[cluster] = rng.randrange(2, 30)
            tb.plls.delay[cluster] = rng.randrange(2, 30)
        await program_dvfs(tb, ratios=[16] * NUM_CLUSTERS, slew=1)
        for _ in range(14):
            ratios = [rng.choice(TABLE)[0] if rng.random() < 0.7 else rng.randrange(8, 69)
                      for _ in range(NUM_CLUSTERS)]
            await set_manual_ratios(tb, ratios)
            await tb.cycles(rng.randrange(100, 700))
            errors.extend(await tb.compare_status(DVFS_STATUS))
        await wait_quiet(tb, errors)
        final = await applied_ratios(tb)
        if final != ratios:
            errors.append(f"applied ratios {final}, manual targets {ratios}")
        finish(self, tb, errors)


@test()
class OpTableRewrittenMidTransaction(ChbTest):
    """DR-09: the table raises a code while a raise to that ratio is in flight."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_TABLE_REWRITE)
        start_checkers(tb)
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.delay[cluster] = 200
        await program_dvfs(tb, ratios=[16] * NUM_CLUSTERS, volt_timeout=80)
        for _ in range(4):
            ratios = [rng.choice(TABLE[4:])[0] for _ in range(NUM_CLUSTERS)]
            await set_manual_ratios(tb, ratios)
            await tb.until_epoch_cycle(60)
            table = [(ratio, vcode + rng.randrange(0, 12)) for ratio, vcode in TABLE]
            for index in range(1, 16):
                table[index] = (table[index][0], max(table[index][1], table[index - 1][1]))
            for index, (ratio, vcode) in enumerate(table):
                await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)
            await tb.commit()
            await tb.epochs(3)
        await wait_quiet(tb, errors)

        # Each cluster runs on a rail code the last table allows, as completed on the pins
        settings = tb.dvfs.previous_settings
        for cluster in range(NUM_CLUSTERS):
            ratio, code = tb.plls.ratio[cluster], tb.regulators.vcode[cluster]
            if code < need(settings, ratio):
                errors.append(f"cluster {cluster}: PLL at ratio {ratio} on rail code {code}, "
                              f"the table needs {need(settings, ratio)}")
        finish(self, tb, errors)


# ============================================================================
# Timeouts, retry, faults
# ============================================================================
@test()
class TimeoutRetryFault(ChbTest):
    """A regulator that never answers: timeout, retry, fault, safe ratio, clear."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        tb.regulators.set_mode(2, NEVER)
        await tb.write("IRQ_ENABLE", (1 << IRQ_DVFS_FAULT) | (1 << IRQ_DVFS_TIMEOUT))
        await tb.write("THERMAL_CTRL", (4 << 16) | (0x8 << 8) | 3)
        await program_dvfs(tb, ratios=[16, 16, 40, 16, 16, 16, 16, 16], volt_timeout=10, drain=6)
        # The retry waits 255 << slew more visits, since the rail is uncertain after a timeout
        for _ in range(16):
            await tb.cycles(TICK_CYCLES)
            errors.extend(await tb.compare_status(DVFS_STATUS))
        state = await tb.read("DVFS_STATE")
        if not state >> 8 & (1 << 2):
            errors.append(f"cluster 2 not faulted, DVFS_STATE 0x{state:08x}")
        count = await tb.read("DVFS_TIMEOUT_COUNT")
        if count != 2:
            errors.append(f"DVFS_TIMEOUT_COUNT {count}, expected 2")
        status = await tb.read("IRQ_STATUS")
        if status & 0x300 != 0x300 or not tb.ports.irq:
            errors.append(f"IRQ_STATUS 0x{status:03x}, irq {tb.ports.irq}")
        if not tb.ports.ext_out:
            errors.append("ext_throttle_out low with a faulted cluster and EXT_OUT_FAULT selected")
        shakes = tb.regulators.handshakes(2)
        if len(shakes) != 2 or shakes[0].payload != shakes[1].payload:
            errors.append(f"cluster 2 regulator requests {[(h.req_cycle, h.payload) for h in shakes]}")

        # Repaired and cleared: the raise completes
        tb.regulators.set_mode(2, NORMAL)
        await tb.write("DVFS_FAULT", 1 << 2)
        await wait_quiet(tb, errors)
        state = await tb.read("DVFS_STATE")
        if state & 0xFFFF00:
            errors.append(f"DVFS_STATE 0x{state:08x} after the clear")
        ratios = await applied_ratios(tb)
        if ratios[2] != 40:
            errors.append(f"cluster 2 at ratio {ratios[2]} after recovery, expected 40")
        finish(self, tb, errors)


@test()
class PllTimeoutFault(ChbTest):
    """A PLL that never locks: the rail is taken at the higher ratio, then the fault holds."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        tb.plls.set_mode(6, NEVER)
        await program_dvfs(tb, ratios=[16] * 6 + [12, 16], pll_timeout=8, drain=4, safe=8)
        await tb.cycles(TICK_CYCLES * 6)
        state = await tb.read("DVFS_STATE")
        if not state >> 8 & (1 << 6):
            errors.append(f"cluster 6 not faulted, DVFS_STATE 0x{state:08x}")
        tb.plls.set_mode(6, NORMAL)
        await tb.write("DVFS_FAULT", 1 << 6)
        await wait_quiet(tb, errors)
        finish(self, tb, errors)


@test()
class StuckAcknowledge(ChbTest):
    """Review rule 5: a done stuck high faults the cluster and throttles it at level 7."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        await tb.write("DROOP_TIMING", (1 << 16) | 1)
        await tb.write("DROOP_SLOT", 1)
        tb.regulators.set_mode(5, STUCK)
        await program_dvfs(tb, ratios=[16] * 5 + [40, 16, 16], drain=10)
        for _ in range(4):
            await tb.cycles(TICK_CYCLES)
            errors.extend(await tb.compare_status(DVFS_STATUS))
        state = await tb.read("DVFS_STATE")
        if not state >> 16 & (1 << 5):
            errors.append(f"cluster 5 not stuck, DVFS_STATE 0x{state:08x}")
        if tb.ports.cluster_throttle(5) != [7] * 4:
            errors.append(f"stuck cluster 5 throttle {tb.ports.cluster_throttle(5)}")

        # Clear while still stuck: found again after the drain time
        await tb.write("DVFS_FAULT", 1 << 5)
        await tb.cycles(TICK_CYCLES * 3)
        state = await tb.read("DVFS_STATE")
        if not state >> 16 & (1 << 5):
            errors.append(f"stuck not found again, DVFS_STATE 0x{state:08x}")

        # Repaired, cleared, released
        tb.regulators.release_stuck(5)
        await tb.cycles(VISIT_CYCLES * 4)
        await tb.write("DVFS_FAULT", 1 << 5)
        await wait_quiet(tb, errors)
        await tb.cycles(400)
        if tb.ports.cluster_throttle(5) != [0] * 4:
            errors.append(f"cluster 5 throttle {tb.ports.cluster_throttle(5)} after the clear")
        finish(self, tb, errors)


@test()
class RegulatorLateDoubleAfterReset(ChbTest):
    """DR-08: answers late, twice, and after a reset never complete a later request."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        tb.regulators.set_mode(0, LATE, delay=140)
        tb.regulators.set_mode(1, DOUBLE)
        tb.plls.set_mode(3, LATE, delay=100)
        tb.plls.set_mode(4, DOUBLE)
        await program_dvfs(tb, ratios=[40, 44, 16, 24, 28, 16, 16, 16], volt_timeout=12,
                           pll_timeout=10, drain=30)
        for ratios in ([20, 20, 16, 40, 12, 16, 16, 16], [48, 52, 16, 16, 36, 16, 16, 16]):
            await tb.epochs(3)
            await set_manual_ratios(tb, ratios)
        await tb.epochs(3)

        # A regulator answer started before a reset arrives after it
        tb.regulators.set_mode(7, AFTER_RESET, delay=30)
        await set_manual_ratios(tb, [16] * 7 + [60])
        await tb.epochs(1)
        await tb.until_epoch_cycle(12)
        if not int(tb.dut.volt_req.value) >> 7 & 1:
            errors.append("cluster 7 raise not pending before the reset")
        await tb.reset(4)
        await program_dvfs(tb, ratios=[16] * 7 + [60], drain=30)
        await tb.epochs(2)
        await wait_quiet(tb, errors)
        finish(self, tb, errors)


# ============================================================================
# Caps and mode changes
# ============================================================================
@test()
class ManualSwitchedMidTransaction(ChbTest):
    """Manual mode turned on and off while transactions are in flight."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.delay[cluster] = 120
        await program_dvfs(tb, manual=False, ratios=[48] * NUM_CLUSTERS, volt_timeout=60)
        for manual in (1, 0, 1, 0):
            await tb.write_field("DVFS_CTRL", "MANUAL_ENABLE", manual)
            await tb.commit()
            await tb.epochs(1)
            await tb.until_epoch_cycle(40)
        await wait_quiet(tb, errors)
        finish(self, tb, errors)


@test()
class CriticalCapsTarget(ChbTest):
    """DR-07: the ratio never rises while critical, in automatic and manual mode."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        await tb.write("THERMAL_CRIT", (600 << 16) | 650)
        await tb.write("THERMAL_CTRL", (4 << 16) | 0)
        tb.sensors.set_all(500)
        for manual in (False, True):
            await program_dvfs(tb, manual=manual, ratios=[40] * NUM_CLUSTERS, safe=10)
            await tb.until_epoch_cycle(150)
            tb.sensors.set_code(2, 700)
            tb.sensors.set_code(5, 700)
            critical_from = tb.cycle
            await tb.epochs(2)
            for shake in tb.plls.log:
                if shake.req_cycle > critical_from + 16 and shake.cluster in (2, 5) and shake.payload[0] > 10:
                    errors.append(f"cluster {shake.cluster} PLL request {shake.payload[0]} "
                                  f"while critical (cycle {shake.req_cycle})")
            ratios = await applied_ratios(tb)
            if ratios[2] > 10 or ratios[5] > 10:
                errors.append(f"critical clusters at ratios {ratios[2]}, {ratios[5]}")
            tb.sensors.set_code(2, 500)
            tb.sensors.set_code(5, 500)
            await wait_quiet(tb, errors)
        finish(self, tb, errors)


@test()
class HotAndExternalCaps(ChbTest):
    """Hot and external caps apply at the next visit and restore the target when they clear."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        await tb.write("THERMAL_HOT", (550 << 16) | 600)
        await tb.write("THERMAL_CTRL", (4 << 16) | (1 << 4) | 0)
        await tb.write("DROOP_LEVEL", 2 << 8)
        tb.sensors.set_all(500)
        await program_dvfs(tb, ratios=[48] * NUM_CLUSTERS, hot=28, ext=20)
        await wait_quiet(tb, errors)
        tb.sensors.set_code(1, 640)
        await tb.cycles(600)
        tb.sensors.set_ext_throttle(1)
        await tb.cycles(600)
        tb.sensors.set_code(1, 500)
        await tb.cycles(600)
        tb.sensors.set_ext_throttle(0)
        await wait_quiet(tb, errors)
        finish(self, tb, errors)


# ============================================================================
# Random traffic
# ============================================================================
@test()
class DvfsRandomStress(ChbTest):
    """Random targets, responder behaviours, caps, table rewrites and fault clears."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_DVFS_STRESS)
        start_checkers(tb)
        await tb.write("THERMAL_HOT", (560 << 16) | 580)
        await tb.write("THERMAL_CRIT", (640 << 16) | 660)
        await tb.write("THERMAL_CTRL", (4 << 16) | (1 << 4) | 0)
        tb.sensors.set_all(500)
        await program_dvfs(tb, ratios=[16] * NUM_CLUSTERS, volt_timeout=20, pll_timeout=16, drain=12,
                           slew=1)
        behaviours = [NORMAL] * 6 + [LATE, NEVER, DOUBLE, STUCK]
        for _ in range(24):
            for responders in (tb.regulators, tb.plls):
                for cluster in range(NUM_CLUSTERS):
                    if responders.mode[cluster] == STUCK and rng.random() < 0.5:
                        responders.release_stuck(cluster)
                    elif rng.random() < 0.25:
                        responders.set_mode(cluster, rng.choice(behaviours))
                        responders.delay[cluster] = rng.randrange(2, 60)
                        responders.late_delay[cluster] = rng.randrange(150, 400)
            choice = rng.random()
            if choice < 0.6:
                await set_manual_ratios(tb, [rng.randrange(8, 69) for _ in range(NUM_CLUSTERS)])
            elif choice < 0.75:
                table = sorted((rng.randrange(8, 69), rng.randrange(40, 120)) for _ in range(16))
                vcodes = sorted(vcode for _, vcode in table)
                for index, ((ratio, _), vcode) in enumerate(zip(table, vcodes)):
                    await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)
                await tb.commit()
            elif choice < 0.9:
                tb.sensors.set_code(rng.randrange(NUM_SENSORS), rng.choice([500, 600, 700]))
                tb.sensors.set_ext_throttle(rng.randrange(2))
            else:
                await tb.write("DVFS_FAULT", rng.getrandbits(8))
            await tb.cycles(rng.randrange(200, 900))
            errors.extend(await tb.compare_status(DVFS_STATUS))
        faults = len(tb.dvfs.model.faults)
        timeouts = len(tb.dvfs.model.timeouts)
        self.logger.info(f"{timeouts} timeouts and {faults} faults in the model")
        finish(self, tb, errors)


@test()
class AsyncAcknowledgePhase(ChbTest):
    """Acknowledges change at a random point inside the clock period."""

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_ACK_PHASE)
        start_checkers(tb)
        tb.regulators.phase_rng = random.Random(SEED_ACK_PHASE + 1)
        tb.plls.phase_rng = random.Random(SEED_ACK_PHASE + 2)
        for cluster in range(NUM_CLUSTERS):
            tb.regulators.delay[cluster] = rng.randrange(2, 20)
            tb.plls.delay[cluster] = rng.randrange(2, 20)
            tb.regulators.fall_delay[cluster] = rng.randrange(1, 4)
            tb.plls.fall_delay[cluster] = rng.randrange(1, 4)
        await program_dvfs(tb, ratios=[16] * NUM_CLUSTERS, slew=1)
        for _ in range(12):
            await set_manual_ratios(tb, [rng.randrange(8, 69) for _ in range(NUM_CLUSTERS)])
            await tb.cycles(rng.randrange(200, 600))
            errors.extend(await tb.compare_status(DVFS_STATUS))
        await wait_quiet(tb, errors)
        finish(self, tb, errors)


# ============================================================================
# Table commit during a voltage lower
# ============================================================================
# Ratio 16 + 2 i at code 72 + 4 i, so ratio 30 needs 100 and ratio 40 needs 120.
# The raised table asks 110 for ratios 30 to 34.
LOWER_TABLE  = [(16 + 2 * index, 72 + 4 * index) for index in range(16)]
RAISED_TABLE = [(ratio, max(vcode, 110)) if ratio >= 30 else (ratio, vcode)
                for ratio, vcode in LOWER_TABLE]
LOWER_CLUSTER  = 2
HOT_CLUSTER    = 5
SLOW_STEP      = 30
POLL_CYCLES    = 16


async def read_table_pending(tb):
    return await tb.read_field("CTRL", "TABLE")


@test()
class OpTableCommitDuringLower(ChbTest):
    """DR-19: a commit waits for a voltage lower in flight and blocks a new one."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        await tb.write("THERMAL_HOT", (580 << 16) | 600)
        await tb.write("THERMAL_CTRL", (4 << 16) | 0)
        tb.sensors.set_all(500)
        ratios = [16] * NUM_CLUSTERS
        ratios[LOWER_CLUSTER] = ratios[HOT_CLUSTER] = 40
        await program_dvfs(tb, ratios=ratios, table=LOWER_TABLE, volt_timeout=600, hot=30)
        await wait_quiet(tb, errors)

        # Cluster 2 lowers from 120 to 100 over about 600 cycles
        tb.regulators.step_cycles = SLOW_STEP
        ratios[LOWER_CLUSTER] = 30
        await set_manual_ratios(tb, ratios)
        lower = None
        for _ in range(4000):
            await tb.cycles(1)
            lower = next((shake for shake in tb.regulators.handshakes(LOWER_CLUSTER)
                          if shake.payload[0] == 100), None)
            if lower is not None:
                break
        assert lower is not None, "cluster 2 never lowered its rail to 100"

        # The raised table is committed while the lower is in flight
        for index, (ratio, vcode) in enumerate(RAISED_TABLE):
            await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)
        await tb.commit()
        committed_from = tb.apb.last.cycle

        # Cluster 5 goes hot, locks at ratio 30 and must not lower while the commit waits
        tb.sensors.set_code(HOT_CLUSTER, 640)
        last_pending = tb.cycle
        while await read_table_pending(tb):
            last_pending = tb.apb.last.cycle - 1
            await tb.cycles(POLL_CYCLES)
        first_clear = tb.apb.last.cycle - 1
        boundaries = [cycle for cycle in range(last_pending, first_clear)
                      if tb.epoch_cycle(cycle) == 319]
        if len(boundaries) != 1:
            errors.append(f"TABLE read 1 in cycle {last_pending} and 0 in cycle {first_clear}")
        commit_cycle = boundaries[0] if boundaries else first_clear

        if lower.req_fall_cycle is None or lower.req_fall_cycle > commit_cycle:
            errors.append(f"table committed at the boundary ending cycle {commit_cycle} while the "
                          f"lower of cluster 2 raised in cycle {lower.req_cycle} was in flight "
                          f"(request fell in cycle {lower.req_fall_cycle})")
        else:
            expected = lower.req_fall_cycle
            while tb.epoch_cycle(expected) != 319:
                expected += 1
            if commit_cycle != expected:
                errors.append(f"commit at the boundary ending cycle {commit_cycle}, the first "
                              f"boundary after the lower is the one ending cycle {expected}")
        early = [shake.req_cycle for shake in tb.regulators.handshakes(HOT_CLUSTER)
                 if committed_from < shake.req_cycle <= commit_cycle]
        if early:
            errors.append(f"cluster 5 raised voltage requests in cycles {early} while the commit "
                          f"was pending")

        # No lower below the new need of ratio 30 is in flight once the table is active
        new_need = need({"op_ratio": [r for r, _ in RAISED_TABLE],
                         "op_vcode": [v for _, v in RAISED_TABLE]}, 30)
        for cluster in (LOWER_CLUSTER, HOT_CLUSTER):
            for shake in tb.regulators.handshakes(cluster):
                fall = shake.req_fall_cycle if shake.req_fall_cycle is not None else tb.cycle
                if shake.payload[0] < new_need and fall > commit_cycle + 1:
                    errors.append(f"cluster {cluster} request to {shake.payload[0]} high from "
                                  f"cycle {shake.req_cycle} to {fall}, after the table asking "
                                  f"{new_need} became active in cycle {commit_cycle + 1}")

        # Both rails end at the new need of ratio 30
        await wait_quiet(tb, errors)
        vcodes = await tb.read("DVFS_VCODE_LO") | (await tb.read("DVFS_VCODE_HI") << 32)
        for cluster in (LOWER_CLUSTER, HOT_CLUSTER):
            vcode = vcodes >> (8 * cluster) & 0xFF
            if vcode != 110:
                errors.append(f"cluster {cluster} at code {vcode}, the raised table needs 110")
        codes = [shake.payload[0] for shake in tb.regulators.handshakes(HOT_CLUSTER)
                 if shake.req_cycle > committed_from]
        self.logger.info(f"lower of cluster 2 from cycle {lower.req_cycle} to "
                         f"{lower.req_fall_cycle}, commit written in cycle {committed_from}, "
                         f"made at the boundary ending cycle {commit_cycle}, cluster 5 requests "
                         f"{codes}")
        finish(self, tb, errors)


# ============================================================================
# Table commit during a frequency raise
# ============================================================================
# Ratios 16 to 24 run at code 100. The raised table asks 110 from ratio 22 on.
RAISE_TABLE = [(16 + 2 * index, 100 + 4 * max(index - 4, 0)) for index in range(16)]
RAISED_RAISE_TABLE = [(ratio, max(vcode, 110)) if ratio >= 22 else (ratio, vcode)
                      for ratio, vcode in RAISE_TABLE]
RAISE_CLUSTER   = 2
WAITING_CLUSTER = 5
SLOW_LOCK       = 700


def table_settings(table):
    return {"op_ratio": [ratio for ratio, _ in table], "op_vcode": [vcode for _, vcode in table]}


async def write_table(tb, table):
    for index, (ratio, vcode) in enumerate(table):
        await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)


async def wait_request(tb, responders, cluster, payload, limit=4000, since=0):
    """First handshake of the cluster from cycle `since` with `payload` as its code or ratio."""
    for _ in range(limit):
        shake = next((shake for shake in responders.handshakes(cluster)
                      if shake.payload[0] == payload and (shake.req_cycle or 0) >= since), None)
        if shake is not None:
            return shake
        await tb.cycles(1)
    raise AssertionError(f"cluster {cluster} requested no {payload} in {limit} cycles")


async def pending_boundaries(tb, errors, what):
    """Poll CTRL until both bits read 0. Returns the boundary cycle that cleared COMMIT and TABLE.

    A bit that never read 1 gives None.
    """
    last_set = {"COMMIT": None, "TABLE": None}
    first_clear = {}
    register = tb.regs.lookup("CTRL")
    while len(first_clear) < 2:
        word = await tb.read("CTRL")
        setup = tb.apb.last.cycle - 1
        for name in last_set:
            if name in first_clear:
                continue
            if register.get_field(word, name):
                last_set[name] = setup
            else:
                first_clear[name] = setup
        await tb.cycles(POLL_CYCLES)
    cleared = {}
    for name, last in last_set.items():
        if last is None:
            cleared[name] = None
            continue
        boundaries = [cycle for cycle in range(last, first_clear[name])
                      if tb.epoch_cycle(cycle) == 319]
        if len(boundaries) != 1:
            errors.append(f"{what}: {name} read 1 in cycle {last} and 0 in cycle {first_clear[name]}")
        cleared[name] = boundaries[0] if boundaries else first_clear[name]
    return cleared["COMMIT"], cleared["TABLE"]


def boundary_after(tb, cycle):
    """First boundary cycle (epoch cycle 319) at or after `cycle`."""
    while tb.epoch_cycle(cycle) != 319:
        cycle += 1
    return cycle


class RunningPointWatch:
    """The ratio a cluster runs at never needs more than its completed code.

    Ratio and code are taken from completed handshakes on the pins, and the
    need from the table the register model has active. A table commit that
    raises the need of the running ratio opens an exception for the voltage
    raise it causes, which closes when the rail completes at that need.
    """

    def __init__(self, tb):
        self.tb = tb
        self.errors = []
        self.excused = {}
        self.table_commits = tb.regs.table_commits
        self.table = dvfs_settings_from(tb.regs)
        tb.clock.checkers.append(self._check)

    def _check(self, cycle):
        tb = self.tb
        if tb.clock.in_reset:
            return
        if tb.regs.table_commits != self.table_commits:
            self.table_commits = tb.regs.table_commits
            self.table = dvfs_settings_from(tb.regs)
            for cluster in range(NUM_CLUSTERS):
                needed = need(self.table, tb.plls.ratio[cluster])
                if needed > tb.regulators.vcode[cluster]:
                    self.excused[cluster] = needed
        for cluster in range(NUM_CLUSTERS):
            needed = need(self.table, tb.plls.ratio[cluster])
            code = tb.regulators.vcode[cluster]
            if cluster in self.excused and code >= self.excused[cluster]:
                del self.excused[cluster]
            if needed > code and cluster not in self.excused and len(self.errors) < 20:
                self.errors.append(f"cycle {cycle}: cluster {cluster} runs at ratio "
                                   f"{tb.plls.ratio[cluster]}, which needs {needed}, on code {code}")


@test()
class OpTableCommitDuringRaise(ChbTest):
    """RV-9: a table commit waits for a frequency raise in flight and blocks new raises."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        ratios[RAISE_CLUSTER] = 20
        await program_dvfs(tb, ratios=ratios, table=RAISE_TABLE, pll_timeout=200)
        await wait_quiet(tb, errors)
        watch = RunningPointWatch(tb)

        # Cluster 2 raises its frequency from 20 to 24 on code 100, locking slowly
        tb.plls.delay[RAISE_CLUSTER] = SLOW_LOCK
        ratios[RAISE_CLUSTER] = 24
        await set_manual_ratios(tb, ratios)
        raise_shake = await wait_request(tb, tb.plls, RAISE_CLUSTER, 24)

        # Table raising ratio 24 to 110, cluster 2 on to 26 and cluster 5 to 20, during the raise
        await write_table(tb, RAISED_RAISE_TABLE)
        ratios[RAISE_CLUSTER] = 26
        ratios[WAITING_CLUSTER] = 20
        await set_manual_ratios(tb, ratios)
        committed_from = tb.apb.last.cycle
        if raise_shake.req_fall_cycle is not None:
            errors.append(f"the raise of cluster 2 ended in cycle {raise_shake.req_fall_cycle}, "
                          f"before the commit in cycle {committed_from}")
        main_boundary, commit_cycle = await pending_boundaries(tb, errors, "table commit during a raise")
        if commit_cycle is None:
            errors.append("TABLE never read 1 after the OP_POINT writes and COMMIT")
            commit_cycle = tb.cycle
        if main_boundary != tb.boundary_cycle(tb.epoch(committed_from)):
            errors.append(f"COMMIT cleared at the boundary ending cycle {main_boundary}, written "
                          f"in cycle {committed_from}")

        # The table commit is the first boundary after the lock
        fall = raise_shake.req_fall_cycle
        if fall is None or fall > commit_cycle:
            errors.append(f"table committed at the boundary ending cycle {commit_cycle} while the "
                          f"raise of cluster 2 to 24 was in flight (request fell in cycle {fall})")
        elif commit_cycle != boundary_after(tb, fall):
            errors.append(f"table committed at the boundary ending cycle {commit_cycle}, the first "
                          f"after the lock is the one ending cycle {boundary_after(tb, fall)}")

        # No frequency raise starts while the table commit is pending
        applied = {}
        for shake in sorted(tb.plls.log, key=lambda shake: shake.req_cycle or 0):
            if shake.req_cycle is None:
                continue
            before = applied.get(shake.cluster, 16)
            if committed_from < shake.req_cycle <= commit_cycle + 1 and shake.payload[0] > before:
                errors.append(f"cluster {shake.cluster} raised its frequency to {shake.payload[0]} "
                              f"in cycle {shake.req_cycle} while the table commit was pending")
            if shake.ack_cycle is not None:
                applied[shake.cluster] = shake.payload[0]
        waiting = [shake for shake in tb.plls.handshakes(WAITING_CLUSTER)
                   if shake.req_cycle > committed_from]
        if not waiting or waiting[0].payload != (20,):
            errors.append(f"cluster 5 PLL requests after the commit {[(h.req_cycle, h.payload) for h in waiting]}")

        # Cluster 2 raises its rail to 110 before its next frequency raise
        await wait_quiet(tb, errors)
        after = sorted([(shake.req_cycle, "volt", shake.payload[0])
                        for shake in tb.regulators.handshakes(RAISE_CLUSTER)
                        if shake.req_cycle > commit_cycle]
                       + [(shake.req_cycle, "freq", shake.payload[0])
                          for shake in tb.plls.handshakes(RAISE_CLUSTER)
                          if shake.req_cycle > commit_cycle]
                       + core_steps(tb, RAISE_CLUSTER, commit_cycle))
        if [(rail, value) for _, rail, value in after] != [("volt", 110), ("core", 110), ("freq", 26)]:
            errors.append(f"cluster 2 after the table commit: {after}, expected the rail to 110, "
                          f"the cores to 110 and then ratio 26")
        final = await applied_ratios(tb)
        if final != ratios:
            errors.append(f"applied ratios {final}, manual targets {ratios}")
        errors.extend(watch.errors)
        self.logger.info(f"raise of cluster 2 from cycle {raise_shake.req_cycle} to {fall}, commit "
                         f"written in cycle {committed_from}, table made at the boundary ending "
                         f"cycle {commit_cycle}, cluster 2 then {after}")
        finish(self, tb, errors)


@test()
class SettingsCommitWithoutTable(ChbTest):
    """RV-13: a commit without an OP_POINT write lands at once and holds back no raise."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        ratios[LOWER_CLUSTER] = 40
        await program_dvfs(tb, ratios=ratios, table=RAISE_TABLE, volt_timeout=600)
        await wait_quiet(tb, errors)
        settings = table_settings(RAISE_TABLE)

        # Cluster 2 lowers slowly from the need of 40 to that of 30
        tb.regulators.step_cycles = SLOW_STEP
        ratios[LOWER_CLUSTER] = 30
        await set_manual_ratios(tb, ratios)
        lower = await wait_request(tb, tb.regulators, LOWER_CLUSTER, need(settings, 30))

        # Manual ratios alone during the lower, so cluster 0 raises at the next boundary
        ratios[0] = 20
        await set_manual_ratios(tb, ratios)
        committed_from = tb.apb.last.cycle
        boundary = tb.boundary_cycle(tb.epoch(committed_from))
        cleared, table = await pending_boundaries(tb, errors, "commit without a table")
        if cleared != boundary or table is not None:
            errors.append(f"COMMIT cleared at the boundary ending cycle {cleared}, expected "
                          f"{boundary}, TABLE cleared at {table}, expected never set")
        if lower.req_fall_cycle is not None and lower.req_fall_cycle <= boundary:
            errors.append(f"the lower ended in cycle {lower.req_fall_cycle}, before the boundary "
                          f"{boundary}, so it held nothing")
        raised = await wait_request(tb, tb.plls, 0, 20, limit=2000)
        if raised.req_cycle > boundary + 2 * VISIT_CYCLES:
            errors.append(f"cluster 0 raised to 20 in cycle {raised.req_cycle}, the commit was "
                          f"made at the boundary ending cycle {boundary}")
        await wait_quiet(tb, errors)
        finish(self, tb, errors)


@test()
class MainCommitWhileTableHeld(ChbTest):
    """RV-13: settings commit at the next boundary while a lower holds the table commit."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        ratios[LOWER_CLUSTER] = ratios[HOT_CLUSTER] = 40
        await program_dvfs(tb, ratios=ratios, table=LOWER_TABLE, volt_timeout=600)
        await wait_quiet(tb, errors)

        # Cluster 2 lowers slowly from 120 to 100
        tb.regulators.step_cycles = SLOW_STEP
        ratios[LOWER_CLUSTER] = 30
        await set_manual_ratios(tb, ratios)
        lower = await wait_request(tb, tb.regulators, LOWER_CLUSTER, 100)

        # Raised table and a lower target for cluster 5 in one commit
        await write_table(tb, RAISED_TABLE)
        ratios[HOT_CLUSTER] = 24
        await set_manual_ratios(tb, ratios)
        committed_from = tb.apb.last.cycle
        main_boundary = tb.boundary_cycle(tb.epoch(committed_from))
        cleared, table_boundary = await pending_boundaries(tb, errors, "table held by a lower")
        if table_boundary is None:
            errors.append("TABLE never read 1 after the OP_POINT writes and COMMIT")
            table_boundary = tb.cycle
        if cleared != main_boundary:
            errors.append(f"COMMIT cleared at the boundary ending cycle {cleared}, the main commit "
                          f"is due at {main_boundary}")

        fall = lower.req_fall_cycle
        if fall is None or fall > table_boundary:
            errors.append(f"table committed at the boundary ending cycle {table_boundary} while "
                          f"the lower was in flight (request fell in cycle {fall})")
        elif table_boundary != boundary_after(tb, fall):
            errors.append(f"table committed at the boundary ending cycle {table_boundary}, the "
                          f"first after the lower is the one ending cycle {boundary_after(tb, fall)}")
        if table_boundary <= main_boundary:
            errors.append(f"table committed at the boundary ending cycle {table_boundary}, the "
                          f"lower did not hold it past {main_boundary}")

        # Cluster 5 took its new target at the first boundary
        lowered = [shake for shake in tb.plls.handshakes(HOT_CLUSTER)
                   if shake.req_cycle > committed_from]
        if not lowered or lowered[0].payload != (24,):
            errors.append(f"cluster 5 PLL requests after the commit "
                          f"{[(h.req_cycle, h.payload) for h in lowered]}, expected 24")
        elif not main_boundary < lowered[0].req_cycle <= main_boundary + 2 * VISIT_CYCLES:
            errors.append(f"cluster 5 lowered to 24 in cycle {lowered[0].req_cycle}, the main "
                          f"commit was made at the boundary ending cycle {main_boundary}")
        await wait_quiet(tb, errors)
        vcodes = await tb.read("DVFS_VCODE_LO")
        if vcodes >> (8 * LOWER_CLUSTER) & 0xFF != 110:
            errors.append(f"cluster 2 at code {vcodes >> (8 * LOWER_CLUSTER) & 0xFF}, the raised "
                          f"table needs 110")
        self.logger.info(f"lower of cluster 2 from cycle {lower.req_cycle} to {fall}, commit "
                         f"written in cycle {committed_from}, main bank at the boundary ending "
                         f"cycle {main_boundary}, table bank at {table_boundary}")
        finish(self, tb, errors)


# ============================================================================
# Rail lowered after a cap cuts a raise short
# ============================================================================
CAPPED_CLUSTER = 1


@test()
class HotCapCutsRaise(ChbTest):
    """RV-10: a hot cap stops a raise at 24, and the rail comes down to the need of 24."""

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        await tb.write("THERMAL_HOT", (550 << 16) | 600)
        await tb.write("THERMAL_CTRL", (4 << 16) | 0)
        tb.sensors.set_all(500)
        await program_dvfs(tb, ratios=[16] * NUM_CLUSTERS, volt_timeout=600, hot=24)
        await wait_quiet(tb, errors)
        settings = table_settings(TABLE)

        # Raise to 40, and go hot while the rail climbs to the need of 40
        tb.regulators.step_cycles = SLOW_STEP
        ratios = [16] * NUM_CLUSTERS
        ratios[CAPPED_CLUSTER] = 40
        await set_manual_ratios(tb, ratios)
        raise_shake = await wait_request(tb, tb.regulators, CAPPED_CLUSTER, need(settings, 40))
        await tb.cycles(100)
        tb.sensors.set_code(CAPPED_CLUSTER, 640)
        await tb.cycles(100)
        if raise_shake.ack_cycle is not None:
            errors.append(f"the rail reached {need(settings, 40)} in cycle {raise_shake.ack_cycle}, "
                          f"before the cap")
        await wait_quiet(tb, errors)

        # Rail to 80, frequency to 24, rail down to the need of 24
        since = raise_shake.req_cycle
        seen = sorted([(shake.req_cycle, "volt", shake.payload[0])
                       for shake in tb.regulators.handshakes(CAPPED_CLUSTER) if shake.req_cycle >= since]
                      + [(shake.req_cycle, "freq", shake.payload[0])
                         for shake in tb.plls.handshakes(CAPPED_CLUSTER) if shake.req_cycle >= since]
                      + core_steps(tb, CAPPED_CLUSTER, since - 1))
        steps = [(rail, value) for _, rail, value in sorted(seen)]
        expected = [("volt", need(settings, 40)), ("core", need(settings, 24)), ("freq", 24),
                    ("volt", need(settings, 24))]
        if steps != expected:
            errors.append(f"cluster 1 requests {steps}, expected {expected}")
        vcodes = await tb.read("DVFS_VCODE_LO")
        if vcodes >> (8 * CAPPED_CLUSTER) & 0xFF != need(settings, 24):
            errors.append(f"cluster 1 at code {vcodes >> (8 * CAPPED_CLUSTER) & 0xFF}, ratio 24 "
                          f"needs {need(settings, 24)}")
        errors.extend(await tb.compare_status(DVFS_STATUS))
        finish(self, tb, errors)


# ============================================================================
# Timeout setting committed while a request waits
# ============================================================================
TICK_VISITS = 1 << TICK_SHIFT


def expected_fall(tb, cluster, req_cycle, bounds):
    """Cycle in which a request that is never answered falls.

    `bounds` lists (first active cycle, PLL_TIMEOUT) in order. Every tick
    visit checks the elapsed ticks E against the bound active in the cycle
    before it.
    """
    release = tb.clock.release_cycle
    visit = req_cycle - 1 - release
    elapsed = 0
    while True:
        visit += VISIT_CYCLES
        if (visit // VISIT_CYCLES) % TICK_VISITS:
            continue
        bound = [value for start, value in bounds if start <= visit + release - 1][-1]
        if elapsed * TICK_VISITS >= bound:
            return visit + release + 1
        elapsed += 1


@test()
class TimeoutChangedMidRequest(ChbTest):
    """RV-11: PLL_TIMEOUT committed up and down while a PLL request waits."""

    CASES = [(3, 96, 320, 0), (6, 480, 64, 5)]

    async def body(self, tb):
        errors = []
        start_checkers(tb)
        ratios = [16] * NUM_CLUSTERS
        await program_dvfs(tb, ratios=ratios, pll_timeout=self.CASES[0][1], drain=20)
        await wait_quiet(tb, errors)
        for cluster, first, second, ticks in self.CASES:
            bounds = [(tb.cycle, first)]
            if tb.regs.active_field("DVFS_TIMEOUT", "PLL") != first:
                await tb.write_field("DVFS_TIMEOUT", "PLL", first)
                await tb.commit_and_wait()
                bounds = [(tb.cycle, first)]

            # The PLL never locks, and the setting changes after `ticks` ticks
            tb.plls.set_mode(cluster, NEVER)
            ratios[cluster] = 20
            await set_manual_ratios(tb, ratios)
            shake = await wait_request(tb, tb.plls, cluster, 20)
            await tb.cycles(ticks * TICK_CYCLES)
            await tb.write_field("DVFS_TIMEOUT", "PLL", second)
            await tb.commit_and_wait()
            bounds.append((tb.cycle, second))
            while shake.req_fall_cycle is None:
                await tb.cycles(1)
            expected = expected_fall(tb, cluster, shake.req_cycle, bounds)
            length = shake.req_fall_cycle - shake.req_cycle
            smallest, largest = (min(first, second) + TICK_VISITS - 1) // TICK_VISITS, \
                (max(first, second) + TICK_VISITS - 1) // TICK_VISITS
            if shake.req_fall_cycle != expected:
                errors.append(f"cluster {cluster}: PLL_TIMEOUT {first} then {second}, request "
                              f"from cycle {shake.req_cycle} fell in cycle {shake.req_fall_cycle}, "
                              f"expected {expected}")
            if not smallest * TICK_CYCLES < length <= (largest + 1) * TICK_CYCLES:
                errors.append(f"cluster {cluster}: request high {length} cycles, limits "
                              f"{smallest * TICK_CYCLES} to {(largest + 1) * TICK_CYCLES}")
            self.logger.info(f"cluster {cluster}: PLL_TIMEOUT {first} then {second} at cycle "
                             f"{bounds[-1][0]}, request from {shake.req_cycle} to "
                             f"{shake.req_fall_cycle}, expected fall {expected}")

            # The retry locks
            tb.plls.set_mode(cluster, NORMAL)
            await wait_quiet(tb, errors)
        finish(self, tb, errors)
