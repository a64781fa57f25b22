# ============================================================================
# test_storage.py : droop log, energy, settings and reset around storage
# ============================================================================

import cocotb
import numpy as np

from model import power as power_model
from model.lns import LOG_MASK, ZERO_BIT, Lns
from model.power import power_settings_from
from model.regs import RegisterMap
from model.telemetry import LOG_DEPTH, UPDATE_DELAY, UPDATE_PERIOD, DroopLog, antilog_results
from power_bench import EventDriver
from tb import EPOCH_CYCLES, ChbTest, test
from tb.storage import (NUM_CLUSTERS, LimitRuns, PowerHistory, RecordWatch, cluster_counts,
                        droops_ending, exact_run, program_margins, reset_then_access,
                        start_scoreboards)

HAND_OVER_GAP = 24
LEAD_CYCLES   = 14
RECORD_DELAY  = 2
BOUNDARY      = 319

POP_ADDR   = 0xC40


def report(test, errors):
    for line in errors[:30]:
        test.logger.error(line)
    assert not errors, f"{len(errors)} errors"


async def expect(tb, errors, name, expected, what=""):
    value = await tb.read(name)
    if value != expected:
        errors.append(f"{name}{what}: read 0x{value:08x}, expected 0x{expected:08x}")
    return value


# ============================================================================
# Energy counters
# ============================================================================
# With LOG_C at its reset value (zero) and B_COEF 64, cluster c at temperature
# code 16 k draws LEAK_A x 2^k, so every counter step is an exact power of two.
# Counter 6 steps by 2^31 and carries into its high word every second epoch.
ENERGY_STEPS    = (3, 1, 5, 2, 4, 1, 6, 2)
ENERGY_CODE     = 16
ENERGY_B_COEF   = 64
ENERGY_LEAK_LOG = 25 - 16
SWEEP_COUNTER   = 6
SWEEP_SETUPS    = range(0, 16)
LATE_HIGH_CYCLE = 60
SETTLED_CYCLE   = 20


class EnergyReference:
    """Counter values from the specification, with the first added epoch known."""

    def __init__(self):
        self.first = None
        self.steps = []
        for k in ENERGY_STEPS:
            results = antilog_results(self.word(k))
            assert len(results) == 1, f"step {k} has no exact antilog"
            self.steps.append(results[0])

    @staticmethod
    def word(k):
        return Lns(False, 0, (ENERGY_LEAK_LOG + k) << 10).pack()

    def published(self, cluster, epoch):
        if self.first is None or epoch < self.first:
            return ZERO_BIT
        return self.word(ENERGY_STEPS[cluster])

    def counter(self, cluster, through):
        if self.first is None or through < self.first:
            return 0
        return (through - self.first + 1) * self.steps[cluster]

    def seen(self, cluster, epoch, setup_cycle):
        """Counter as a low-word read with its setup phase in this epoch cycle returns it."""
        return self.counter(cluster, epoch if setup_cycle >= UPDATE_PERIOD * cluster + UPDATE_DELAY
                            else epoch - 1)


async def read_pair(tb, cluster):
    low = await tb.read(f"ENERGY_LO{cluster}")
    high = await tb.read(f"ENERGY_HI{cluster}")
    return (high << 32) | low


async def check_counters(tb, errors, reference, what):
    """Every counter and published power, read after the updates of this epoch."""
    epoch = tb.epoch()
    assert tb.epoch_cycle() >= SETTLED_CYCLE, "counters read before their updates"
    for cluster in range(NUM_CLUSTERS):
        word = await tb.read(f"CLUSTER_POWER{cluster}")
        if word != reference.published(cluster, epoch):
            errors.append(f"{what}: CLUSTER_POWER{cluster} 0x{word:05x}, "
                          f"expected 0x{reference.published(cluster, epoch):05x}")
        value = await read_pair(tb, cluster)
        if value != reference.counter(cluster, epoch):
            errors.append(f"{what}: ENERGY{cluster} 0x{value:016x}, "
                          f"expected 0x{reference.counter(cluster, epoch):016x}")
    assert tb.epoch() == epoch, "counter readout crossed a boundary"


@test()
class EnergyFirstReadsAndUpdates(ChbTest):
    """Energy words read in the first cycle out of reset, after the first update and across it (DR-22)."""

    async def body(self, tb):
        errors = []
        start_scoreboards(tb)
        codes = [ENERGY_CODE * k for k in ENERGY_STEPS]
        for sensor, code in enumerate(codes):
            tb.sensors.set_code(sensor, code)

        # Each word of each counter in the first cycle out of reset
        for cluster in range(NUM_CLUSTERS):
            for first, second in (("LO", "HI"), ("HI", "LO")):
                value = await reset_then_access(tb, f"ENERGY_{first}{cluster}")
                if value:
                    errors.append(f"ENERGY_{first}{cluster} read 0x{value:08x} in the first cycle "
                                  f"out of reset")
                await expect(tb, errors, f"ENERGY_{second}{cluster}", 0, " after a first-cycle read")
                await expect(tb, errors, f"ENERGY_HI{cluster}", 0, " after a first-cycle read")

        # Updates of zero power in epoch 1
        reference = EnergyReference()
        await tb.until(tb.clock.cycle_of(1, SETTLED_CYCLE))
        await check_counters(tb, errors, reference, "epoch 1")

        # Leakage committed once the filtered temperatures hold the codes
        for _ in range(8):
            filtered = [(await tb.read(f"THERMAL_TEMP{c}")) & 0x3FF for c in range(NUM_CLUSTERS)]
            if filtered == codes:
                break
            await tb.epochs(1)
        assert filtered == codes, f"filtered temperatures {filtered}, driven {codes}"
        await tb.write("POWER_LEAK", ENERGY_B_COEF)
        await tb.write("POWER_LEAK_A", Lns(False, 0, ENERGY_LEAK_LOG << 10).pack())
        await tb.commit_and_wait()
        reference.first = tb.epoch() + 1
        await tb.until(tb.clock.cycle_of(tb.epoch(), SETTLED_CYCLE))
        await check_counters(tb, errors, reference, "epoch before the first step")
        await tb.until(tb.clock.cycle_of(reference.first, SETTLED_CYCLE))
        await check_counters(tb, errors, reference, "epoch of the first step")

        # Low word set up in every cycle across the update of one counter
        low_addr = tb.regs.lookup(f"ENERGY_LO{SWEEP_COUNTER}").address
        carries = 0
        for setup in SWEEP_SETUPS:
            epoch = tb.epoch() + 1
            low, error = await tb.apb.read_accepted_in(tb.clock.cycle_of(epoch, setup) + 1, low_addr)
            high = await tb.read(f"ENERGY_HI{SWEEP_COUNTER}")
            await tb.until(tb.clock.cycle_of(epoch, LATE_HIGH_CYCLE))
            late = await tb.read(f"ENERGY_HI{SWEEP_COUNTER}")
            expected = reference.seen(SWEEP_COUNTER, epoch, setup)
            if error or (high << 32) | low != expected or late != high:
                errors.append(f"epoch {epoch}: ENERGY{SWEEP_COUNTER} low set up in cycle {setup} "
                              f"read 0x{high:08x}_{low:08x}, high again 0x{late:08x}, "
                              f"expected 0x{expected:016x}")
            before, after = (reference.seen(SWEEP_COUNTER, epoch, cycle) for cycle in (0, BOUNDARY))
            carries += before >> 32 != after >> 32
            await check_counters(tb, errors, reference, f"epoch {epoch}")
        if carries < 4:
            errors.append(f"only {carries} carries into the high word during the sweep")
        report(self, errors)
        tb.telemetry.check()


# ============================================================================
# Settings in register files
# ============================================================================
# Cluster c counts event c, weighted 8 << c, so each of its cores closes a
# window of 2^(13 + c). With ACT_EXPONENT -13 and V' of exactly 1 V a core
# draws LOG_C x 2^c and every conversion and cluster sum is exact.
SETTINGS_COUNT   = 1024
EVENT_MANTISSA   = 8
ACT_EXPONENT     = -13
VOLT_EXPONENT    = -7
VOLT_OFFSET      = 64
POWER_READ_CYCLE = 4
ACTION_CYCLE     = 60
SENSOR_CODE      = 300


def lns_word(log2):
    return Lns(False, 0, log2 << 10).pack()


def activity_words():
    shifts = sum(e << (4 * e) for e in range(8))
    mantissas = sum(EVENT_MANTISSA << (4 * e) for e in range(8))
    scale = (ACT_EXPONENT & 0x3F) | ((VOLT_EXPONENT & 0x3F) << 8) | (VOLT_OFFSET << 16)
    return {"ACT_MANTISSA": mantissas, "ACT_SHIFT": shifts, "POWER_SCALE": scale}


def start_activity(tb):
    counts = cluster_counts(SETTINGS_COUNT, list(range(NUM_CLUSTERS)))
    EventDriver(tb, lambda epoch: counts)
    return counts


async def write_checked(tb, errors, name, value):
    """Write a setting and read it straight back."""
    error = await tb.write(name, value)
    written = tb.apb.last
    readback = await tb.read(name)
    expected = value & tb.regs.lookup(name).mask
    if error or readback != expected:
        errors.append(f"{name}: wrote 0x{value:05x}, read 0x{readback:05x} (PSLVERR {error})")
    if tb.apb.last.setup != written.cycle + 1:
        errors.append(f"{name}: read back set up in cycle {tb.apb.last.setup}, write accepted in "
                      f"{written.cycle}")


async def write_in(tb, name, value, cycle):
    """Write with the access phase in `cycle`, updating the register model."""
    address = tb.regs.lookup(name).address
    error = await tb.apb.write_accepted_in(cycle, address, value)
    tb.regs.apb_write(address, value, 0xF, cycle)
    assert not error, f"PSLVERR writing {name} in cycle {cycle}"


async def read_in(tb, errors, name, access):
    """Read with the access phase in `access`, expecting the programming copy."""
    address = tb.regs.lookup(name).address
    value, error = await tb.apb.read_accepted_in(access, address)
    expected = tb.regs.program[address]
    epoch_cycle = tb.epoch_cycle(access - 1)
    if error or value != expected:
        errors.append(f"{name} set up in epoch cycle {epoch_cycle}: read 0x{value:05x}, "
                      f"programmed 0x{expected:05x}")


async def boundary_reads(tb, errors, name, setup_in_boundary=False):
    """Reads of a setting around the boundary of this epoch."""
    boundary = tb.boundary_cycle()
    if setup_in_boundary:
        await read_in(tb, errors, name, boundary + 1)
    else:
        await read_in(tb, errors, name, boundary)
        await read_in(tb, errors, name, boundary + 2)


async def powered_block(tb, errors):
    """Activity and LOG_C committed, and the model's powers published for three epochs."""
    counts = start_activity(tb)
    expectation = PowerExpectation(tb, counts)
    for name, value in activity_words().items():
        await tb.write(name, value)
    await tb.write("POWER_LOG_C", lns_word(-4))
    await tb.commit_and_wait()
    await tb.epochs(3)
    cluster, die = await expectation.check(errors)
    assert not die & ZERO_BIT, "die power not published"
    return expectation, cluster, die


async def never_written(tb, errors, names):
    for name in names:
        await expect(tb, errors, name, tb.regs.lookup(name).reset, " before any write")


class PowerExpectation:
    """Published words by the epoch in which they are read, from the settings history."""

    def __init__(self, tb, counts):
        self.tb = tb
        self.counts = counts
        self.history = PowerHistory(tb)
        self.exact = 0
        self.loose = 0

    def settings(self, epoch):
        if epoch in self.history.settings:
            return self.history.settings[epoch]
        return power_settings_from(RegisterMap())

    def words(self, epoch):
        """Cluster words, die word and the ulp slack of each, for reads in `epoch`.

        A word whose exact value is a representable power is compared
        exactly, and any other within the one ulp of each sum behind it.
        """
        if epoch < 2:
            return [ZERO_BIT] * NUM_CLUSTERS, ZERO_BIT, [0] * (NUM_CLUSTERS + 1)
        window = self.settings(epoch - 2)
        run_settings = self.settings(epoch - 1)
        sums = power_model.activity(self.counts, window)
        vcode = self.history.vcode.get(epoch - 1, [64] * NUM_CLUSTERS)
        temperature = [SENSOR_CODE] * NUM_CLUSTERS
        run = exact_run(sums, vcode, temperature, run_settings, window)
        ideal = power_model.power(sums, vcode, temperature, run_settings, window)
        slack = [0 if representable(value) else 1 for value in ideal.cluster]
        slack.append(0 if representable(ideal.die) else 3)
        return [word.pack() for word in run.cluster], run.die.pack(), slack

    async def check(self, errors):
        tb = self.tb
        epoch = tb.epoch()
        await tb.until(tb.clock.cycle_of(epoch, POWER_READ_CYCLE))
        cluster = [await tb.read(f"CLUSTER_POWER{c}") for c in range(NUM_CLUSTERS)]
        die = await tb.read("DIE_POWER")
        expected, expected_die, slack = self.words(epoch)
        for c in range(NUM_CLUSTERS):
            if not words_match(cluster[c], expected[c], slack[c]):
                errors.append(f"epoch {epoch}: CLUSTER_POWER{c} 0x{cluster[c]:05x}, "
                              f"model 0x{expected[c]:05x}")
        if not words_match(die, expected_die, slack[-1]):
            errors.append(f"epoch {epoch}: DIE_POWER 0x{die:05x}, model 0x{expected_die:05x}")
        self.exact += slack.count(0)
        self.loose += len(slack) - slack.count(0)
        return cluster, die


def representable(value):
    if value == 0.0:
        return True
    log = np.log2(value) * 1024
    return abs(log - round(log)) < 1e-9


def words_match(seen, expected, slack):
    if seen == expected or (seen | expected) & ZERO_BIT or not slack:
        return seen == expected
    difference = (seen & LOG_MASK) - (expected & LOG_MASK)
    return (seen >> 15) == (expected >> 15) and abs(difference) <= slack


async def run_epochs(tb, errors, expectation, actions, epochs):
    """Check the published powers of every epoch, then run that epoch's action."""
    first = tb.epoch() + 1
    for index in range(epochs):
        await tb.until(tb.clock.cycle_of(first + index, 0))
        await expectation.check(errors)
        action = actions.get(index)
        if action is not None:
            await tb.until(tb.clock.cycle_of(first + index, ACTION_CYCLE))
            await action()


@test()
class PowerSettingsFromFiles(ChbTest):
    """LOG_C and LEAK_A reach the published powers exactly from the epoch after their commit.

    Covers a word never written since reset, a read back, reads around the
    boundary, two writes before a commit, a commit without a write, and
    writes in cycle 319 with and without a pending commit.
    """

    async def body(self, tb):
        errors = []
        counts = start_activity(tb)
        expectation = PowerExpectation(tb, counts)
        await never_written(tb, errors, ("POWER_LOG_C", "POWER_LEAK_A"))
        for name, value in activity_words().items():
            await tb.write(name, value)
        await tb.commit_and_wait()

        async def leak_only():
            await write_checked(tb, errors, "POWER_LEAK_A", lns_word(-1))
            await tb.commit()
            await boundary_reads(tb, errors, "POWER_LEAK_A")

        async def two_writes():
            await write_checked(tb, errors, "POWER_LOG_C", lns_word(-3))
            await write_checked(tb, errors, "POWER_LOG_C", lns_word(-4))
            await write_checked(tb, errors, "POWER_LEAK_A", ZERO_BIT)
            await tb.commit()
            await boundary_reads(tb, errors, "POWER_LOG_C", setup_in_boundary=True)

        async def empty_commit():
            await tb.commit()
            await boundary_reads(tb, errors, "POWER_LEAK_A")

        async def boundary_write():
            await write_checked(tb, errors, "POWER_LOG_C", lns_word(-5))
            await tb.commit()
            await write_in(tb, "POWER_LOG_C", lns_word(-6), tb.boundary_cycle())
            await read_in(tb, errors, "POWER_LOG_C", tb.cycle + 3)

        async def lone_boundary_write():
            await write_in(tb, "POWER_LEAK_A", lns_word(-3), tb.boundary_cycle())
            await read_in(tb, errors, "POWER_LEAK_A", tb.cycle + 3)

        actions = {3: leak_only, 6: two_writes, 9: empty_commit, 12: boundary_write,
                   13: lone_boundary_write, 14: tb.commit}
        await run_epochs(tb, errors, expectation, actions, 18)

        # Each committed LOG_C was active in some epoch, also after the writes in cycle 319
        seen = {expectation.settings(epoch).log_c.pack() for epoch in expectation.history.settings}
        for log2 in (-4, -5, -6):
            if lns_word(log2) not in seen:
                errors.append(f"LOG_C of 2^{log2} was never active")
        self.logger.info(f"{expectation.exact} published words checked exactly and "
                         f"{expectation.loose} within the sum tolerance")
        report(self, errors)


# Every limit run is predicted from the status before it. The words below keep
# each sum of the run exact (a zero operand or two equal ones), except where
# the last phase makes one cluster current-limited.
LIMIT_WORDS = ("LIMIT_SHORT", "LIMIT_LONG", "ALPHA_SHORT", "ALPHA_LONG", "KEEP_SHORT", "KEEP_LONG",
               "CURRENT_MAX", "LIMIT_GAIN", *[f"WEIGHT{c}" for c in range(NUM_CLUSTERS)])
LOG_F_FLOOR = 3 << 10
GAIN_FINAL  = 1 | (6 << 8)
GAIN_FIRST  = 5


def relative(die, steps):
    """The die power word times 2^steps."""
    value = Lns.unpack(die)
    return Lns(False, 0, value.log + steps * 1024).pack()


@test()
class LimitSettingsFromFiles(ChbTest):
    """Limit words take effect in the limit run of the epoch after their commit.

    Covers words never written since reset, two writes before a commit, a
    multi-word commit, a commit without a write, and writes in cycle 319.
    """

    async def body(self, tb):
        errors = []
        expectation, cluster, die = await powered_block(tb, errors)
        runs = LimitRuns(tb)
        power_settings = expectation.settings(tb.epoch())
        await never_written(tb, errors, LIMIT_WORDS)

        async def enable():
            await tb.write("LOG_F_MIN", LOG_F_FLOOR)
            await tb.write("LIMIT_CTRL", 1)
            await tb.commit()

        async def limits():
            await write_checked(tb, errors, "CURRENT_MAX", lns_word(8))
            await write_checked(tb, errors, "LIMIT_SHORT", relative(die, 1))
            await write_checked(tb, errors, "LIMIT_LONG", die)
            await write_checked(tb, errors, "LIMIT_GAIN", GAIN_FIRST)
            await write_checked(tb, errors, "LIMIT_GAIN", GAIN_FINAL)
            await tb.commit()

        async def weights():
            await write_checked(tb, errors, "WEIGHT3", lns_word(-1))
            await write_checked(tb, errors, "WEIGHT5", lns_word(1))
            await tb.commit()

        async def short_window():
            await write_checked(tb, errors, "ALPHA_SHORT", lns_word(-2))
            await write_checked(tb, errors, "KEEP_SHORT", ZERO_BIT)
            await write_checked(tb, errors, "LIMIT_SHORT", relative(die, -1))
            await tb.commit()

        async def long_window():
            await write_checked(tb, errors, "KEEP_LONG", lns_word(-1))
            await write_checked(tb, errors, "ALPHA_LONG", lns_word(-1))
            await tb.commit()

        async def early_write():
            await write_checked(tb, errors, "LIMIT_LONG", relative(die, 1))
            await tb.commit()

        async def boundary_write():
            await write_in(tb, "LIMIT_LONG", relative(die, -1), tb.boundary_cycle())
            await read_in(tb, errors, "LIMIT_LONG", tb.cycle + 3)

        async def lone_boundary_write():
            await write_in(tb, "WEIGHT0", lns_word(-1), tb.boundary_cycle())
            await read_in(tb, errors, "WEIGHT0", tb.cycle + 3)

        async def current_limit():
            await write_checked(tb, errors, "CURRENT_MAX", lns_word(4))
            await tb.commit()

        def reads(name, setup_in_boundary=False):
            return lambda: boundary_reads(tb, errors, name, setup_in_boundary)

        async def check_run():
            run_errors, result = await runs.finish(power_settings)
            errors.extend(run_errors)
            if result is not None:
                changes.append(runs.last.settings.registers())

        # Status of the run before, then early actions, then late ones on the boundary
        early = {0: enable, 3: limits, 6: weights, 9: short_window, 12: long_window, 15: tb.commit,
                 17: early_write, 19: tb.commit, 22: current_limit}
        late = {3: reads("LIMIT_GAIN"), 6: reads("WEIGHT3", True), 9: reads("KEEP_SHORT"),
                12: reads("ALPHA_LONG", True), 17: boundary_write, 18: lone_boundary_write,
                22: reads("CURRENT_MAX")}
        first = tb.epoch() + 1
        changes = []
        for index in range(26):
            await tb.until(tb.clock.cycle_of(first + index, 0))
            await runs.begin()
            if index:
                await check_run()
            if index in early:
                await tb.until(tb.clock.cycle_of(first + index, ACTION_CYCLE))
                await early[index]()
            if index in late:
                await late[index]()
        await tb.until(tb.clock.cycle_of(first + 26, 0))
        await check_run()

        # Every group of words made a difference to the runs
        distinct = {tuple(sorted(words.items())) for words in changes}
        if len(distinct) < 8:
            errors.append(f"only {len(distinct)} different limit settings were active in the runs")
        self.logger.info(f"limit runs checked: {runs.exact} exact, {runs.loose} with an inexact sum")
        if runs.exact < 15:
            errors.append(f"only {runs.exact} limit runs were predicted exactly")
        report(self, errors)


# Writes meeting the reads of the units: one write per epoch, each in a later
# cycle, with a commit behind it, so every cycle of the sweep carries a write
# that the next run must use
POWER_SWEEP_CYCLES = range(30, 72)
LIMIT_SWEEP_STEP   = 8
LIMIT_SWEEP_LAST   = 264
LIMIT_COMMIT_CYCLE = 306
SWEEP_GAINS        = (1 | (6 << 8), 1 | (7 << 8))

# A burst from this cycle on leaves room for the status read of the run
# before it, and an earlier burst goes first and the status read after it
STATUS_AHEAD_START = 32


@test()
class PowerWritesMeetReads(ChbTest):
    """LOG_C and LEAK_A written in every cycle around the run's reads of them take effect at the commit."""

    async def body(self, tb):
        errors = []
        counts = start_activity(tb)
        expectation = PowerExpectation(tb, counts)
        for name, value in {**activity_words(), "POWER_LOG_C": lns_word(-4)}.items():
            await tb.write(name, value)
        await tb.commit_and_wait()

        first = tb.epoch() + 1
        plan = [(cycle, name) for cycle in POWER_SWEEP_CYCLES for name in ("POWER_LOG_C", "POWER_LEAK_A")]
        for index, (cycle, name) in enumerate(plan + [(None, None)] * 2):
            epoch = first + index
            await tb.until(tb.clock.cycle_of(epoch, 0))
            await expectation.check(errors)
            if name is None:
                continue
            step = (index // 2 + 1) % 2
            value = lns_word(-4 - step) if name == "POWER_LOG_C" else (lns_word(-2) if step else ZERO_BIT)
            await write_in(tb, name, value, tb.clock.cycle_of(epoch, cycle))
            await tb.commit()
        self.logger.info(f"{len(plan)} writes swept over cycles {POWER_SWEEP_CYCLES.start} to "
                         f"{POWER_SWEEP_CYCLES.stop - 1}, {expectation.exact} words exact")
        report(self, errors)


@test()
class LimitWritesMeetReads(ChbTest):
    """Bursts of limit words written across the run take effect exactly at the next commit."""

    async def body(self, tb):
        errors = []
        expectation, cluster, die = await powered_block(tb, errors)
        power_settings = expectation.settings(tb.epoch())

        # Short window at a quarter of the die power, long window held at the die power
        base = {"LOG_F_MIN": LOG_F_FLOOR, "LIMIT_CTRL": 1, "CURRENT_MAX": lns_word(8),
                "KEEP_SHORT": ZERO_BIT, "ALPHA_SHORT": lns_word(-2), "LIMIT_SHORT": relative(die, -1),
                "LIMIT_LONG": die, "LIMIT_GAIN": SWEEP_GAINS[0]}
        runs = LimitRuns(tb)
        runs.powers = (die, cluster)

        async def check_run():
            run_errors, _ = await runs.finish(power_settings)
            errors.extend(run_errors)

        # The first epoch commits the base words, and every later one a burst
        first = tb.epoch() + 1
        starts = list(range(0, LIMIT_SWEEP_LAST + 1, LIMIT_SWEEP_STEP))
        plan = [None] + starts + [None] * 2
        for index, start in enumerate(plan):
            epoch = first + index
            await tb.until(tb.clock.cycle_of(epoch, 0))
            await runs.begin()
            ahead = start is None or start >= STATUS_AHEAD_START
            if index and ahead:
                await check_run()
            if index == 0:
                for name, value in base.items():
                    await tb.write(name, value)
            elif start is not None:
                step = index % 2
                burst = [("ALPHA_SHORT", lns_word(-1 - step)), ("LIMIT_SHORT", relative(die, -step)),
                         (f"WEIGHT{index % NUM_CLUSTERS}", lns_word(-(index // NUM_CLUSTERS % 2))),
                         ("LIMIT_GAIN", SWEEP_GAINS[step])]
                rotation = index % len(burst)
                burst = burst[rotation:] + burst[:rotation]
                await write_in(tb, burst[0][0], burst[0][1], tb.clock.cycle_of(epoch, start) + 2)
                for name, value in burst[1:]:
                    await tb.write(name, value)
            if index and not ahead:
                await check_run()
            if index == 0 or start is not None:
                await tb.until(tb.clock.cycle_of(epoch, LIMIT_COMMIT_CYCLE))
                await tb.commit()
        await tb.until(tb.clock.cycle_of(first + len(plan), 0))
        await check_run()

        # The powers held through the sweep
        if await expectation.check(errors) != (cluster, die):
            errors.append("published powers moved during the sweep")
        self.logger.info(f"{len(starts)} bursts from cycle 2 to {LIMIT_SWEEP_LAST + 2}, limit runs "
                         f"{runs.exact} exact and {runs.loose} with an inexact sum")
        if runs.loose or runs.exact < len(starts):
            errors.append(f"{runs.exact} exact and {runs.loose} inexact runs for {len(starts)} bursts")
        report(self, errors)


# ============================================================================
# Reset
# ============================================================================
# Settings written before each reset, all different from the reset values
STALE_WORDS = {
    "POWER_LOG_C": lns_word(-2), "POWER_LEAK_A": lns_word(-3), "LIMIT_SHORT": lns_word(7),
    "LIMIT_LONG": lns_word(6), "ALPHA_SHORT": lns_word(-2), "ALPHA_LONG": lns_word(-5),
    "KEEP_SHORT": lns_word(-1), "KEEP_LONG": lns_word(-1), "CURRENT_MAX": lns_word(3),
    "LIMIT_GAIN": 0x31F, **{f"WEIGHT{c}": lns_word(-3 + c % 3) for c in range(NUM_CLUSTERS)},
}
FIRST_ACCESSES = ("CLUSTER_POWER0", "DIE_POWER", "ENERGY_LO3", "ENERGY_HI3", "DROOP_LOG_POP",
                  "DROOP_LOG_COUNT", *STALE_WORDS)
RESET_OFFSETS_PS = (400, 1300, 2500)
TRAFFIC_CYCLES   = 40
RESET_STEP       = 53
FIRST_EPOCHS     = 7
POWER_AFTER      = {"POWER_LOG_C": lns_word(-4)}


def first_read_value(tb, name):
    """Value a read returns in the first cycle out of reset."""
    register = tb.regs.lookup(name)
    if name.startswith(("ENERGY", "DROOP_LOG")):
        return 0
    return register.reset


async def apb_traffic(tb, names):
    """Reads and writes of the stale words with gaps, until cancelled."""
    index = 0
    while True:
        name = names[index % len(names)]
        if index % 3 and name in STALE_WORDS:
            await tb.write(name, STALE_WORDS[name])
        else:
            await tb.apb.read(tb.regs.lookup(name).address)
        await tb.cycles(1 + index % 2)
        index += 1


async def stale_state(tb):
    """Program every settings word away from its reset value and let the stages use them."""
    # The DVFS model cannot follow the targets of the limit stage, so only ordering is checked
    tb.dvfs.start(compare_model=False)
    for name, value in {**activity_words(), **STALE_WORDS, "LIMIT_CTRL": 1}.items():
        await tb.write(name, value)
    await tb.commit_and_wait()
    await tb.epochs(2)


async def reset_in_traffic(tb, names, offset_ps, index, droops=False):
    """Assert reset in the middle of APB, activity and optionally droop traffic.

    The reset lands in a different part of the epoch for each index.
    """
    start = (index * RESET_STEP) % (EPOCH_CYCLES - TRAFFIC_CYCLES - 2 * LEAD_CYCLES)
    await tb.until_epoch_cycle(start)
    if droops:
        end = tb.cycle + LEAD_CYCLES
        droops_ending(tb, range(NUM_CLUSTERS), end)
        await tb.until(end + 3)
    stream = cocotb.start_soon(apb_traffic(tb, list(names)))
    await tb.cycles(TRAFFIC_CYCLES)
    stream.cancel()
    await tb.assert_reset_async(offset_ps)


async def first_access(tb, errors, name):
    """Release reset and read `name` with its setup phase in the first cycle out."""
    value = await reset_then_access(tb, name, reset_cycles=3, asserted=True)
    expected = first_read_value(tb, name)
    if value != expected:
        errors.append(f"{name} read in the first cycle out of reset: 0x{value:08x}, "
                      f"expected 0x{expected:08x}")


async def reset_values(tb, errors, names):
    for name in names:
        await expect(tb, errors, name, first_read_value(tb, name), " after reset")


@test()
class ResetFirstAccessEveryFile(ChbTest):
    """A reset in APB and activity traffic, then a first-cycle access to every register-file user.

    Every user is read in the first cycle out of a reset, and every settings
    word is also written in it. The files hold the settings and sums of
    before the reset. The first epochs after the last reset must publish the
    powers of the model, with the first window weighted by the reset weights,
    and the limit stage must run on the reset values of every word that was
    not written again.
    """

    async def body(self, tb):
        errors = []
        start_scoreboards(tb)
        counts = start_activity(tb)
        for index, name in enumerate(FIRST_ACCESSES):
            await stale_state(tb)
            offset_ps = RESET_OFFSETS_PS[index % len(RESET_OFFSETS_PS)]
            await reset_in_traffic(tb, STALE_WORDS, offset_ps, index)
            await first_access(tb, errors, name)
            await reset_values(tb, errors, STALE_WORDS)

        # A write as the first access, and a neighbour that keeps its reset value
        names = list(STALE_WORDS)
        for index, name in enumerate(names):
            await reset_in_traffic(tb, STALE_WORDS, RESET_OFFSETS_PS[index % len(RESET_OFFSETS_PS)], index)
            value = 0x204 if name == "LIMIT_GAIN" else lns_word(1)
            await reset_then_access(tb, name, value, reset_cycles=3, asserted=True)
            await expect(tb, errors, name, value, " written in the first cycle out of reset")
            neighbour = names[(index + 1) % len(names)]
            await expect(tb, errors, neighbour, first_read_value(tb, neighbour),
                         f" after a first-cycle write of {name}")

        # First epochs after the last reset, every stage from reset values
        await stale_state(tb)
        await reset_in_traffic(tb, STALE_WORDS, RESET_OFFSETS_PS[0], len(FIRST_ACCESSES))
        await first_access(tb, errors, "CLUSTER_POWER0")
        expectation = PowerExpectation(tb, counts)
        runs = LimitRuns(tb)
        for name, value in {**activity_words(), **POWER_AFTER, "LIMIT_CTRL": 1}.items():
            await tb.write(name, value)
        await tb.commit()
        for name in STALE_WORDS:
            await expect(tb, errors, name, tb.regs.program[tb.regs.lookup(name).address],
                         " written after reset or never")
        assert tb.epoch() == 0, "settings after reset not committed in epoch 0"
        published = 0
        for epoch in range(1, FIRST_EPOCHS):
            await tb.until(tb.clock.cycle_of(epoch, 0))
            await runs.begin()
            if epoch > 1:
                run_errors, _ = await runs.finish(expectation.settings(epoch - 1))
                errors += run_errors
            _, die = await expectation.check(errors)
            published += not die & ZERO_BIT
            for cluster in range(NUM_CLUSTERS):
                await tb.read(f"ENERGY_LO{cluster}")
                await tb.read(f"ENERGY_HI{cluster}")
        await tb.until(tb.clock.cycle_of(FIRST_EPOCHS, 0))
        run_errors, _ = await runs.finish(expectation.settings(FIRST_EPOCHS - 1))
        errors += run_errors
        if published < 3 or runs.exact + runs.loose < 3:
            errors.append(f"{published} epochs published non-zero powers and "
                          f"{runs.exact + runs.loose} limit runs were checked after reset")
        self.logger.info(f"after reset: {expectation.exact} power words exact, "
                         f"{expectation.loose} within tolerance, {runs.exact} exact limit runs")
        report(self, errors)
        tb.telemetry.check()


@test()
class ResetInDroopTraffic(ChbTest):
    """A reset among droop records, pops and energy reads, then a first-cycle access to the log."""

    async def body(self, tb):
        errors = []
        start_scoreboards(tb)
        await program_margins(tb)
        start_activity(tb)
        names = ("DROOP_LOG_POP", "DROOP_LOG_COUNT", "DROOP_LOG_DROPS", "ENERGY_LO5", "ENERGY_HI5",
                 "POWER_LEAK_A", "WEIGHT7")
        for index, name in enumerate(names):
            await stale_state(tb)
            await program_margins(tb)
            await reset_in_traffic(tb, ("DROOP_LOG_POP", "ENERGY_LO5", "DROOP_LOG_COUNT", "WEIGHT7"),
                                   RESET_OFFSETS_PS[index % len(RESET_OFFSETS_PS)], index, droops=True)
            await first_access(tb, errors, name)
            await reset_values(tb, errors, ("DROOP_LOG_COUNT", "DROOP_LOG_DROPS", "DROOP_LOG_POP"))

            # The log works from the new release
            await program_margins(tb)
            end = tb.cycle + LEAD_CYCLES
            expected = droops_ending(tb, (index % NUM_CLUSTERS, 7 - index % NUM_CLUSTERS), end)
            await tb.until(end + HAND_OVER_GAP)
            popped = []
            for _ in expected:
                await tb.read("DROOP_LOG_COUNT")
                popped.append(await tb.read("DROOP_LOG_POP"))
            if popped != expected:
                errors.append(f"after reset {index}: popped {[f'{value:08x}' for value in popped]}, "
                              f"expected {[f'{value:08x}' for value in expected]}")
        report(self, errors)
        tb.telemetry.check()


# ============================================================================
# Droop log
# ============================================================================
class LogLedger:
    """Entries the log should hold by the specification, and the drops read so far."""

    def __init__(self, test, tb):
        self.test = test
        self.tb = tb
        self.held = []
        self.drops = 0
        self.salt = 0
        self.watch = RecordWatch(tb)

    async def fill(self, depth):
        """Add rounds of simultaneous ends until the log holds `depth` entries."""
        while len(self.held) < depth:
            clusters = range(min(NUM_CLUSTERS, depth - len(self.held)))
            end = self.tb.cycle + LEAD_CYCLES
            self.held += droops_ending(self.tb, clusters, end, self.salt)
            self.salt += 1
            await self.tb.until(end + HAND_OVER_GAP)

    async def drain(self, errors, what):
        """Pop every entry and compare the whole log with the ledger."""
        popped = []
        for _ in range(LOG_DEPTH + 1):
            if not await self.tb.read("DROOP_LOG_COUNT"):
                break
            popped.append(await self.tb.read("DROOP_LOG_POP"))
        if popped != self.held:
            errors.append(f"{what}: popped {[f'{value:08x}' for value in popped]}, "
                          f"expected {[f'{value:08x}' for value in self.held]}")
        self.held = []
        self.drops += await self.tb.read("DROOP_LOG_DROPS")
        await self.tb.write("DROOP_LOG_DROPS", 0)

    async def pop_meets_record(self, errors, depth, phase, cluster):
        """One pop whose setup or access phase falls in the cycle a record is written."""
        tb = self.tb
        await self.fill(depth)
        what = f"{phase} phase of a pop, log of {depth}"
        end = tb.cycle + LEAD_CYCLES
        record = droops_ending(tb, (cluster,), end, self.salt)[0]
        self.salt += 1
        written = end + RECORD_DELAY
        access = written if phase == "access" else written + 1
        value, error = await tb.apb.read_accepted_in(access, POP_ADDR)
        if not self.watch.taken_in(written):
            errors.append(f"{what}: no record was written in cycle {written}, records in "
                          f"{self.watch.cycles[-3:]}")

        # Pop of an empty setup phase returns 0 and removes nothing
        expected = self.held[0] if self.held else 0
        if error or value != expected:
            errors.append(f"{what}: pop returned 0x{value:08x}, expected 0x{expected:08x}")
        full_at_setup = depth == LOG_DEPTH and phase == "setup"
        if self.held:
            self.held.pop(0)
        dropped = int(full_at_setup)
        if not full_at_setup:
            self.held.append(record)
        await expect(tb, errors, "DROOP_LOG_COUNT", len(self.held), f" after the {what}")
        await expect(tb, errors, "DROOP_LOG_DROPS", dropped, f" after the {what}")

    async def pops_in_stream(self, errors, depth, first_access, pops):
        """Back-to-back pops while eight records arrive in consecutive cycles."""
        tb = self.tb
        await self.fill(depth)
        what = f"pops in a record burst, log of {depth}"
        end = tb.cycle + LEAD_CYCLES
        arriving = droops_ending(tb, range(NUM_CLUSTERS), end, self.salt)
        self.salt += 1
        transfers = []
        await tb.apb.read_accepted_in(end + first_access, POP_ADDR)
        transfers.append(tb.apb.last)
        for _ in range(pops - 1):
            await tb.apb.read(POP_ADDR)
            transfers.append(tb.apb.last)
        await tb.cycles(4)
        gaps = sorted({b.setup - a.cycle for a, b in zip(transfers, transfers[1:])})
        if gaps != [1]:
            errors.append(f"{what}: pops not back to back, gaps {gaps}")
        written = list(range(end + RECORD_DELAY, end + RECORD_DELAY + NUM_CLUSTERS))
        taken = [cycle for cycle in self.watch.cycles if end < cycle <= end + 3 * NUM_CLUSTERS]
        if taken != written:
            errors.append(f"{what}: records taken in cycles {taken}, expected {written}")

        # Replay of the log rules with the entries the droops must give
        log = DroopLog()
        log.entries.extend(self.held)
        records = dict(zip(written, arriving))
        accesses = {transfer.cycle: transfer for transfer in transfers}
        head_before, count_before = log.head, log.count
        expected = []
        lost = 0
        for cycle in range(end, transfers[-1].cycle + 4):
            transfer = accesses.get(cycle)
            pop = transfer is not None and count_before > 0
            if transfer is not None:
                expected.append(head_before)
            head_before = log.head
            count_before = log.count
            _, dropped = log.step(cycle in records, records.get(cycle, 0), pop, 0)
            lost += dropped
        seen = [transfer.rdata for transfer in transfers]
        if seen != expected:
            errors.append(f"{what}: popped {[f'{value:08x}' for value in seen]}, "
                          f"expected {[f'{value:08x}' for value in expected]}")
        self.held = list(log.entries)
        await expect(tb, errors, "DROOP_LOG_COUNT", len(self.held), f" after {what}")
        await expect(tb, errors, "DROOP_LOG_DROPS", lost, f" after {what}")


@test()
class LogPopMeetsRecord(ChbTest):
    """Pops meeting record writes on an empty, one-entry, nearly full and full log (DR-24).

    The empty case runs once at every log position in both phases, so the
    pointers take every word. Entries plus drops must equal ended events.
    """

    async def body(self, tb):
        errors = []
        start_scoreboards(tb)
        await program_margins(tb)
        ledger = LogLedger(self, tb)

        # Empty log at every position
        for position in range(2 * LOG_DEPTH):
            phase = ("setup", "access")[position // LOG_DEPTH]
            await ledger.pop_meets_record(errors, 0, phase, position % NUM_CLUSTERS)
            await ledger.drain(errors, f"empty log at position {position}")

        # One, two, 31 and 32 entries
        for depth in (1, 2, LOG_DEPTH - 1, LOG_DEPTH):
            for phase in ("setup", "access"):
                await ledger.pop_meets_record(errors, depth, phase, (depth + 3) % NUM_CLUSTERS)
                await ledger.drain(errors, f"{phase} phase, log of {depth}")

        # Back-to-back pops through a burst of records
        for depth, first_access in ((0, 1), (1, 2), (1, 3), (LOG_DEPTH - 2, 2), (LOG_DEPTH, 1),
                                    (LOG_DEPTH, 4)):
            await ledger.pops_in_stream(errors, depth, first_access, 6)
            await ledger.drain(errors, f"burst after a log of {depth}")

        # Every ended event gave one entry or one drop
        model = tb.telemetry.model
        popped = sum(1 for _, _, count in tb.telemetry.pops if count > 0)
        self.logger.info(f"{model.ended} events ended: {popped} entries popped, "
                         f"{ledger.drops} drops read, {len(tb.telemetry.pops)} pops")
        if popped + ledger.drops != model.ended or model.logged + model.lost != model.ended:
            errors.append(f"{model.ended} ended events against {popped} entries and "
                          f"{ledger.drops} drops (model {model.logged} logged, {model.lost} lost)")
        if ledger.drops == 0:
            errors.append("no record was dropped, so the full-log cases did not happen")
        report(self, errors)
        tb.telemetry.check()
        tb.fast_path.check()
