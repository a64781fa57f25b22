# ============================================================================
# test_dvfs_commit.py : DVFS ordering under random table commits
# ============================================================================

import random

import cocotb

from model.plant import Plant, PlantConfig
from power_bench import PlantDriver, loop_settings, plant_settings, program
from tb import LATE, NEVER, NORMAL, NUM_CLUSTERS, ChbTest, test
from tb.ordering import (COMMIT_BITS, FREQ_NEED, NUM_OP_POINTS, PENDING_START, RAIL_DROPOUT,
                         STALE_VISIT, VOLT_NEED, OrderingProbe, replay)

SEED_COMMIT_MANUAL = 0x5EED_0505
SEED_COMMIT_LIMIT  = 0x5EED_0506

MANUAL_EPOCHS      = 1100
LIMIT_EPOCHS       = 900
COMMIT_POLL_CYCLES = 24
COMMIT_WAIT_EPOCHS = 120
REPORT_LINES       = 20

VOLT_TIMEOUT  = 40
PLL_TIMEOUT   = 30
DRAIN_TIME    = 20
SAFE_RATIO    = 10
NORMAL_CODE   = 500
HOT_CODE      = 640
HOT_THRESHOLD = (550 << 16) | 600
EXT_INPUT     = (4 << 16) | (1 << 4)

MANUAL_RATIOS = (8, 72)
LIMIT_RATIOS  = (8, 44)
VCODES        = (40, 160)


# ============================================================================
# Firmware
# ============================================================================
def random_table(rng, ratios):
    """Random operating points with both columns in non-descending order."""
    ratio_list = sorted(rng.randrange(ratios[0], ratios[1] + 1) for _ in range(NUM_OP_POINTS))
    vcode_list = sorted(rng.randrange(VCODES[0], VCODES[1] + 1) for _ in range(NUM_OP_POINTS))
    return list(zip(ratio_list, vcode_list))


def raised_table(rng, table, ratio):
    """Raise the codes from the entry that serves `ratio` upward, so a running ratio needs more."""
    first = next((index for index, (op_ratio, _) in enumerate(table[:-1]) if op_ratio >= ratio),
                 NUM_OP_POINTS - 1)
    step = rng.randrange(4, 30)
    return [(op_ratio, min(vcode + step, 255)) if index >= first else (op_ratio, vcode)
            for index, (op_ratio, vcode) in enumerate(table)]


def ratio_words(ratios):
    low = sum(ratio << (8 * n) for n, ratio in enumerate(ratios[:4]))
    high = sum(ratio << (8 * n) for n, ratio in enumerate(ratios[4:]))
    return {"MANUAL_RATIO_LO": low, "MANUAL_RATIO_HI": high}


class Firmware:
    """Settings groups written the way firmware must, one commit at a time."""

    def __init__(self, tb, rng, ratios, errors):
        self.tb = tb
        self.rng = rng
        self.ratios = ratios
        self.errors = errors
        self.table = random_table(rng, ratios)
        self.commits = 0

    async def commit(self):
        tb = self.tb
        await tb.write("CTRL", 1)
        written = tb.cycle
        limit = written + COMMIT_WAIT_EPOCHS * 320
        while await tb.read("CTRL") & COMMIT_BITS:
            if tb.cycle > limit:
                self.errors.append(f"commit written in cycle {written} still pending after "
                                   f"{COMMIT_WAIT_EPOCHS} epochs")
                return
            await tb.cycles(COMMIT_POLL_CYCLES)
        self.commits += 1

    async def write_table(self, table):
        self.table = table
        await program(self.tb, {f"OP_POINT{index}": (vcode << 8) | ratio
                                for index, (ratio, vcode) in enumerate(table)})
        await self.commit()

    async def new_table(self):
        rng = self.rng
        if rng.random() < 0.5:
            running = self.tb.plls.ratio[rng.randrange(NUM_CLUSTERS)]
            await self.write_table(raised_table(rng, self.table, running))
        else:
            await self.write_table(random_table(rng, self.ratios))

    async def manual_targets(self):
        ratios = [self.rng.randrange(self.ratios[0], self.ratios[1] + 1) for _ in range(NUM_CLUSTERS)]
        await program(self.tb, ratio_words(ratios))
        await self.commit()

    async def dvfs_settings(self, manual):
        await program(self.tb, {
            "DVFS_TIMEOUT": (PLL_TIMEOUT << 16) | VOLT_TIMEOUT,
            "DVFS_DRAIN": DRAIN_TIME,
            "DVFS_CAP_RATIO": self.cap_word(),
            "DVFS_CTRL": (self.rng.randrange(2) << 4) | int(manual),
        })

    def cap_word(self):
        hot = self.rng.randrange(12, 31)
        ext = self.rng.randrange(12, 31)
        return (ext << 16) | (hot << 8) | SAFE_RATIO

    async def caps(self):
        await program(self.tb, {"DVFS_CAP_RATIO": self.cap_word()})
        await self.commit()


class PlantTiming:
    """Random answer delays and the occasional regulator or PLL that stops answering."""

    def __init__(self, tb, rng):
        self.tb = tb
        self.rng = rng
        self.restore = {}
        regulators = tb.regulators
        regulators.answer_delay = lambda cluster, payload: (
            4 + ((abs(payload[0] - regulators.vcode[cluster]) * rng.randrange(1, 5)) >> payload[1]))
        tb.plls.answer_delay = lambda cluster, payload: rng.randrange(2, 80)

    def step(self, epoch):
        rng = self.rng
        for key, until in list(self.restore.items()):
            if epoch >= until:
                responders, cluster = key
                responders.set_mode(cluster, NORMAL)
                del self.restore[key]
        if rng.random() < 0.15:
            responders = rng.choice((self.tb.regulators, self.tb.plls))
            cluster = rng.randrange(NUM_CLUSTERS)
            if rng.random() < 0.5:
                responders.set_mode(cluster, NEVER)
            else:
                responders.set_mode(cluster, LATE, delay=rng.randrange(300, 1500))
            self.restore[(responders, cluster)] = epoch + rng.randrange(2, 8)


# ============================================================================
# Monitor hookup and result
# ============================================================================
async def start_monitor(tb):
    """Attach the ordering monitor and reset, so it follows the design from reset."""
    for board in (tb.fast_path, tb.release, tb.dvfs, tb.telemetry, tb.irq):
        board.enabled = False

    # Unhook the port log, which only feeds the scoreboards switched off above and
    # costs a third of the run time.
    tb.clock.samplers.remove(tb.ports._sample)

    probe = OrderingProbe(tb.dut)
    probe.attach(tb.clock)
    await tb.reset()
    return probe.monitor


def finish(test, monitor, errors, firmware):
    test.logger.info(f"{monitor.requests} requests, {monitor.timeouts} timeouts, "
                     f"{firmware.commits} commits, {monitor.table_commits} table commits made, "
                     f"{monitor.held_boundaries} boundaries held by a request in flight, "
                     f"{monitor.commit_reads} CTRL reads checked")
    for violation in monitor.violations[:REPORT_LINES]:
        test.logger.error(str(violation))
    for line in errors[:REPORT_LINES]:
        test.logger.error(line)
    assert not monitor.violations, f"{len(monitor.violations)} ordering violations"
    assert not errors, f"{len(errors)} errors"
    assert monitor.requests > 1000, f"only {monitor.requests} requests"
    assert monitor.table_commits > 50, f"only {monitor.table_commits} table commits"
    assert monitor.timeouts > 0, "no request timed out"
    assert monitor.held_boundaries > 0, "no table commit met a lower or frequency raise in flight"


async def run_firmware(tb, firmware, timing, epochs, actions):
    rng = firmware.rng
    end = tb.epoch() + epochs
    while tb.epoch() < end:
        timing.step(tb.epoch())
        choice = rng.random()
        for weight, action in actions:
            if choice < weight:
                await action()
                break
            choice -= weight
        await tb.cycles(rng.randrange(40, 400))


# ============================================================================
# Random commits
# ============================================================================
@test()
class CommitUnderManualTargets(ChbTest):
    """Manual targets, caps, plant delays and timeouts with frequent table commits."""

    WATCHDOG_CYCLES = (MANUAL_EPOCHS + 200) * 320

    async def body(self, tb):
        rng = random.Random(SEED_COMMIT_MANUAL)
        errors = []
        monitor = await start_monitor(tb)
        firmware = Firmware(tb, rng, MANUAL_RATIOS, errors)
        timing = PlantTiming(tb, rng)
        await tb.write("THERMAL_HOT", HOT_THRESHOLD)
        await tb.write("THERMAL_CTRL", EXT_INPUT)
        tb.sensors.set_all(NORMAL_CODE)
        await firmware.dvfs_settings(manual=True)
        await firmware.write_table(firmware.table)

        async def hot_or_ext():
            if rng.random() < 0.7:
                tb.sensors.set_code(rng.randrange(NUM_CLUSTERS), rng.choice((NORMAL_CODE, HOT_CODE)))
            else:
                tb.sensors.set_ext_throttle(rng.randrange(2))

        async def clear_faults():
            await tb.write("DVFS_FAULT", 0xFF)

        await run_firmware(tb, firmware, timing, MANUAL_EPOCHS, (
            (0.40, firmware.new_table),
            (0.30, firmware.manual_targets),
            (0.15, hot_or_ext),
            (0.05, firmware.caps),
            (0.10, clear_faults),
        ))
        finish(self, monitor, errors, firmware)


class CappedPlantDriver(PlantDriver):
    """The closed-loop plant, with chosen clusters read as hot by their sensors."""

    def __init__(self, tb, plant):
        self.hot = set()
        super().__init__(tb, plant)

    def _plant_epoch(self, epoch):
        counts = super()._plant_epoch(epoch)
        for cluster in self.hot:
            self.tb.sensors.set_code(cluster, HOT_CODE)
        return counts


@test()
class CommitUnderPowerLimit(ChbTest):
    """Targets from the power limit against the plant, with frequent table commits."""

    WATCHDOG_CYCLES = (LIMIT_EPOCHS + 200) * 320

    async def body(self, tb):
        rng = random.Random(SEED_COMMIT_LIMIT)
        errors = []
        monitor = await start_monitor(tb)
        plant_model = Plant(PlantConfig(), seed=SEED_COMMIT_LIMIT)
        plant_model.freeze_thermal = True
        plant_model.activity[:] = 0.6
        driver = CappedPlantDriver(tb, plant_model)
        firmware = Firmware(tb, rng, LIMIT_RATIOS, errors)
        timing = PlantTiming(tb, rng)
        await tb.write("THERMAL_HOT", HOT_THRESHOLD)
        await tb.write("THERMAL_CTRL", EXT_INPUT)
        await program(tb, plant_settings(plant_model.config).registers())
        await program(tb, loop_settings(limit=(70.0, 66.0)).registers())
        await firmware.dvfs_settings(manual=False)
        await firmware.write_table(firmware.table)

        async def activity():
            for cluster in range(NUM_CLUSTERS):
                plant_model.activity[4 * cluster:4 * cluster + 4] = rng.uniform(0.1, 1.0)

        async def limits():
            long = rng.uniform(30.0, 110.0)
            await program(tb, loop_settings(limit=(long * 1.05, long)).registers())
            await firmware.commit()

        async def hot_or_ext():
            if rng.random() < 0.7:
                driver.hot ^= {rng.randrange(NUM_CLUSTERS)}
            else:
                tb.sensors.set_ext_throttle(rng.randrange(2))

        async def clear_faults():
            await tb.write("DVFS_FAULT", 0xFF)

        await run_firmware(tb, firmware, timing, LIMIT_EPOCHS, (
            (0.40, firmware.new_table),
            (0.15, activity),
            (0.15, limits),
            (0.15, hot_or_ext),
            (0.05, firmware.caps),
            (0.10, clear_faults),
        ))
        finish(self, monitor, errors, firmware)


# ============================================================================
# Monitor on recorded traces
# ============================================================================
# Each row holds the pins that change in that cycle, with the acknowledges as
# driven in the cycle before. Cycle 5 is the first out of reset, so cluster 2
# is visited in cycles 7, 15, 23 and on, cluster 3 in cycles 8, 16, 24 and on,
# and the first boundary ends cycle 324.
RESET_ROWS = [
    (0, {"rst_n": 0}),
    (4, {"rst_n": 1}),
    (7, {"pready": 1}),
]

# OP_POINT0 rewritten, COMMIT written in cycle 31, CTRL read 0 after the boundary
TABLE_COMMIT_ROWS = [
    (20,  {"psel": 1, "pwrite": 1, "paddr": 0x540, "pwdata": 0x40FF, "pstrb": 0xF}),
    (21,  {"penable": 1}),
    (22,  {"psel": 0, "penable": 0}),
    (30,  {"psel": 1, "pwrite": 1, "paddr": 0x004, "pwdata": 0x1, "pstrb": 0xF}),
    (31,  {"penable": 1}),
    (32,  {"psel": 0, "penable": 0}),
    (329, {"psel": 1, "pwrite": 0, "paddr": 0x004}),
    (330, {"penable": 1, "prdata": 0}),
    (331, {"psel": 0, "penable": 0}),
]

# Cluster 3 raises its frequency from 16 to 20 at the visit in cycle 40
RAISE_UNDER_COMMIT = [
    (41, {"freq_req": 0x08, "freq_ratio": 20 << 24}),
    (60, {"freq_lock": 0x08}),
    (65, {"freq_req": 0x00}),
    (68, {"freq_lock": 0x00}),
]

# The same raise at the visit in cycle 328, after the table commit
RAISE_AFTER_COMMIT = [
    (329, {"freq_req": 0x08, "freq_ratio": 20 << 24}),
    (340, {"freq_lock": 0x08}),
    (345, {"freq_req": 0x00}),
    (348, {"freq_lock": 0x00}),
]


def stale_rows(visit):
    """Cluster 0 raises its rail to 72 at the visit in cycle `visit`."""
    return [
        (visit + 1,  {"volt_req": 0x01, "volt_target": 72}),
        (visit + 12, {"volt_done": 0x01}),
        (visit + 17, {"volt_req": 0x00}),
        (visit + 20, {"volt_done": 0x00}),
    ]


def lower_rows(vcode):
    """Cluster 2 raises its rail to 96, runs at ratio 30, returns to ratio 16 and lowers to `vcode`."""
    return [
        (16,  {"volt_req": 0x04, "volt_target": 96 << 16}),
        (30,  {"volt_done": 0x04}),
        (32,  {"volt_req": 0x00}),
        (35,  {"volt_done": 0x00}),
        (48,  {"freq_req": 0x04, "freq_ratio": 30 << 16}),
        (60,  {"freq_lock": 0x04}),
        (64,  {"freq_req": 0x00}),
        (67,  {"freq_lock": 0x00}),
        (80,  {"freq_req": 0x04, "freq_ratio": 16 << 16}),
        (90,  {"freq_lock": 0x04}),
        (96,  {"freq_req": 0x00}),
        (99,  {"freq_lock": 0x00}),
        (112, {"volt_req": 0x04, "volt_target": vcode << 16}),
        (120, {"volt_done": 0x04}),
        (128, {"volt_req": 0x00}),
        (131, {"volt_done": 0x00}),
    ]


def found(monitor):
    return [(violation.cycle, violation.cluster, violation.rule) for violation in monitor.violations]


@cocotb.test()
async def monitor_reports_raise_under_commit(dut):
    """A frequency raise that starts while a table commit is pending is reported."""
    clean = replay(RESET_ROWS + TABLE_COMMIT_ROWS + RAISE_AFTER_COMMIT)
    assert clean.requests == 1 and not clean.violations, [str(item) for item in clean.violations]
    faulty = replay(RESET_ROWS + TABLE_COMMIT_ROWS + RAISE_UNDER_COMMIT)
    assert found(faulty) == [(41, 3, PENDING_START)], [str(item) for item in faulty.violations]


@cocotb.test()
async def monitor_reports_lower_below_need(dut):
    """A voltage lower below the need of the applied ratio is reported."""
    clean = replay(RESET_ROWS + lower_rows(64))
    assert clean.requests == 4 and not clean.violations, [str(item) for item in clean.violations]
    faulty = replay(RESET_ROWS + lower_rows(56))
    # Code 56 is also below the boot core code plus the dropout of 0
    assert found(faulty) == [(112, 2, VOLT_NEED), (112, 2, RAIL_DROPOUT)], [
        str(item) for item in faulty.violations]
    assert not any(rule == FREQ_NEED for _, _, rule in found(faulty))


@cocotb.test()
async def monitor_reports_raise_at_stale_visit(dut):
    """A request raised at the visit in cycle 325, which still reads the bank replaced on the
    edge before it, is reported, and the same request one round later is not."""
    clean = replay(RESET_ROWS + TABLE_COMMIT_ROWS + stale_rows(333))
    assert clean.requests == 1 and not clean.violations, [str(item) for item in clean.violations]
    faulty = replay(RESET_ROWS + TABLE_COMMIT_ROWS + stale_rows(325))
    assert found(faulty) == [(326, 0, STALE_VISIT)], [str(item) for item in faulty.violations]
