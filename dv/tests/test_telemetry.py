# ============================================================================
# test_telemetry.py : energy counters, droop log and log interrupts
# ============================================================================

import random

import cocotb
import numpy as np

from model import lns
from model import power as power_model
from model.lns import ZERO_BIT, Lns
from model.power import NUM_CORES, PowerSettings
from model.regs import IRQ_ALL, IRQ_LOG_DROP, IRQ_LOG_LEVEL
from model.telemetry import (LEVEL_RESET, LOG_DEPTH, TIMESTAMP_MASK, UPDATE_DELAY,
                             UPDATE_DONE_CYCLE, UPDATE_PERIOD, antilog_results, pack_record)
from tb import NUM_CLUSTERS, NUM_SENSORS, ChbTest, test

SEED_LOG_TRAFFIC = 0x5EED_C001

EMERG_THRESHOLD  = 10
IDLE_CODE        = 63
EVENT_CYCLES     = 3
HAND_OVER_GAP    = 24
RESTART_GAP      = 12
TRAFFIC_CYCLES   = 4000
READ_CYCLE       = 40
SWEEP_CYCLES     = 34
SWEEP_CLUSTERS   = (0, 3, 7)
CROSSING_EPOCHS  = 8
CROSSING_CARRIES = 2
PHASE_EPOCHS     = 10

IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
ENERGY_LO  = 0xC00
POP        = 0xC40
COUNT      = 0xC44
DROPS      = 0xC48
LEVEL      = 0xC4C

# Leakage settings per phase: LEAK_A word, B_COEF and B_SHIFT. With LOG_C at
# the zero word a cluster's power is LEAK_A x 2^(B_COEF x T / 2^(B_SHIFT + 10)).
POWER_PHASES = (
    ("one watt", 0x00000, 4, 0),
    ("hundred watts", 6656, 1, 0),
    ("milliwatts", (-5427) & 0x7FFF, 0xFC, 0),
    ("kilowatts", 12544, 1, 0),
    ("zero", ZERO_BIT, 0, 0),
)
SENSOR_CODES = [100 + 100 * sensor for sensor in range(NUM_SENSORS)]

# About 2^15.1 to 2^15.8 W adds 2.3e9 to 3.7e9 per epoch, so the low word
# carries in most epochs and the counters of the clusters differ
CARRY_POWER = 15360


# ============================================================================
# Stimulus
# ============================================================================
def droop(tb, cluster, start, end, code):
    """Emergency on one core of the cluster from input-register cycle start to end - 1."""
    core = 4 * cluster + cluster % 4
    assert start - 1 > tb.cycle, "droop scheduled in the past"
    tb.cores.schedule_margin(start - 1, core, code)
    tb.cores.schedule_margin(end - 1, core, IDLE_CODE)


def entry(tb, cluster, start, code):
    return pack_record(cluster, ((start - tb.clock.release_cycle) >> 3) & TIMESTAMP_MASK, code)


def droop_round(tb, clusters, end, round_index=0, length=EVENT_CYCLES):
    """Droops on the clusters that all end in cycle end. Returns their log entries in order."""
    entries = []
    for cluster in sorted(clusters):
        code = 1 + (cluster + round_index) % EMERG_THRESHOLD
        start = end - length - cluster % 3
        droop(tb, cluster, start, end, code)
        entries.append(entry(tb, cluster, start, code))
    return entries


async def program_margins(tb):
    for cluster in range(NUM_CLUSTERS):
        await tb.write(f"MARGIN_THRESHOLD{cluster}", EMERG_THRESHOLD << 8)


async def fill(tb, rounds, first_round=0):
    """Rounds of eight simultaneous ends. Returns the entries they give."""
    entries = []
    for index in range(rounds):
        end = tb.cycle + 12
        entries += droop_round(tb, range(NUM_CLUSTERS), end, first_round + index)
        await tb.until(end + HAND_OVER_GAP)
    return entries


async def pop_all(tb, limit=LOG_DEPTH + 1):
    values = []
    for _ in range(limit):
        if not await tb.read("DROOP_LOG_COUNT"):
            break
        values.append(await tb.read("DROOP_LOG_POP"))
    return values


async def start(tb):
    tb.fast_path.start()
    tb.release.start()
    tb.telemetry.start()
    tb.irq.start()
    await program_margins(tb)


def finish(test, tb, errors):
    for line in errors[:30]:
        test.logger.error(line)
    tb.telemetry.check()
    tb.fast_path.check()
    tb.release.check()
    tb.irq.check()
    assert not errors, f"{len(errors)} telemetry errors"


def compare_entries(errors, what, seen, expected):
    if seen != expected:
        errors.append(f"{what}: popped {[f'{value:08x}' for value in seen]}, "
                      f"expected {[f'{value:08x}' for value in expected]}")


async def expect(tb, errors, name, expected, what=""):
    value = await tb.read(name)
    if value != expected:
        errors.append(f"{name}{what}: read {value}, expected {expected}")
    return value


# ============================================================================
# Energy counters
# ============================================================================
async def program_power(tb, leak_a, b_coef, b_shift):
    await tb.write("POWER_LEAK_A", leak_a)
    await tb.write("POWER_LEAK", (b_shift << 8) | (b_coef & 0xFF))
    await tb.commit_and_wait()


async def read_powers(tb):
    return [await tb.read(f"CLUSTER_POWER{cluster}") for cluster in range(NUM_CLUSTERS)]


async def read_energy(tb, cluster):
    low = await tb.read(f"ENERGY_LO{cluster}")
    high = await tb.read(f"ENERGY_HI{cluster}")
    return (high << 32) | low


async def read_epoch(tb):
    """Published powers and every counter, read after the updates of this epoch."""
    epoch = tb.epoch()
    if tb.epoch_cycle() < READ_CYCLE:
        await tb.until(tb.clock.cycle_of(epoch, READ_CYCLE))
    words = await read_powers(tb)
    values = [await read_energy(tb, cluster) for cluster in range(NUM_CLUSTERS)]
    assert tb.epoch() == epoch, "energy readout crossed a boundary"
    return epoch, words, values


def increment_errors(previous, current, errors):
    """Every counter advanced by one antilog result of its published power."""
    epoch, words, values = current
    last_epoch, _, last_values = previous
    if epoch != last_epoch + 1:
        errors.append(f"energy readouts in epochs {last_epoch} and {epoch} are not adjacent")
        return 0
    for cluster in range(NUM_CLUSTERS):
        step = (values[cluster] - last_values[cluster]) % (1 << 64)
        allowed = antilog_results(words[cluster])
        if step not in allowed:
            errors.append(f"epoch {epoch} cluster {cluster}: power 0x{words[cluster]:05x} added "
                          f"{step}, antilog allows {allowed}")
    return NUM_CLUSTERS


@test()
class EnergyAtSeveralPowers(ChbTest):
    """Every counter advances once per epoch by the antilog of its published power."""

    async def body(self, tb):
        errors = []
        await start(tb)
        for sensor, code in enumerate(SENSOR_CODES):
            tb.sensors.set_code(sensor, code)
        await tb.epochs(2)

        checked = 0
        zero_seen = [0] * NUM_CLUSTERS
        nonzero_seen = [0] * NUM_CLUSTERS
        previous = await read_epoch(tb)
        phases = (("reset", None, None, None),) + POWER_PHASES
        for name, leak_a, b_coef, b_shift in phases:
            if leak_a is not None:
                await program_power(tb, leak_a, b_coef, b_shift)
            for _ in range(PHASE_EPOCHS):
                if tb.epoch() == previous[0]:
                    await tb.epochs(1)
                current = await read_epoch(tb)
                checked += increment_errors(previous, current, errors)
                for cluster, word in enumerate(current[1]):
                    if word & ZERO_BIT:
                        zero_seen[cluster] += 1
                    else:
                        nonzero_seen[cluster] += 1
                previous = current
            self.logger.info(f"{name}: powers {[f'{word:05x}' for word in previous[1]]}")

        for cluster in range(NUM_CLUSTERS):
            if zero_seen[cluster] < PHASE_EPOCHS or nonzero_seen[cluster] < 3 * PHASE_EPOCHS:
                errors.append(f"cluster {cluster}: {zero_seen[cluster]} zero and "
                              f"{nonzero_seen[cluster]} non-zero epochs")
        self.logger.info(f"{checked} epoch increments checked against the antilog tolerance")
        finish(self, tb, errors)


@test()
class EnergyCarryAndUpdateCycle(ChbTest):
    """A low-then-high pair is one counter value across a carry and in the update cycle."""

    async def body(self, tb):
        errors = []
        await start(tb)
        for sensor, code in enumerate(SENSOR_CODES):
            tb.sensors.set_code(sensor, code)
        await program_power(tb, CARRY_POWER, 1, 0)
        checks = tb.telemetry.energy_checks

        # Wait for publication, reading the powers of every epoch
        for _ in range(4):
            await tb.epochs(1)
            _, words, _ = await read_epoch(tb)
        if any(word & ZERO_BIT for word in words):
            errors.append(f"powers not published: {[f'{word:05x}' for word in words]}")

        # Low word read before the update, high word after it
        for cluster in range(NUM_CLUSTERS):
            carries = 0
            for _ in range(CROSSING_EPOCHS):
                epoch = tb.epoch() + 1
                await tb.apb.read_accepted_in(tb.clock.cycle_of(epoch, 1), ENERGY_LO + 8 * cluster)
                await read_powers(tb)
                await tb.until(tb.clock.cycle_of(epoch, UPDATE_DONE_CYCLE))
                await tb.read(f"ENERGY_HI{cluster}")
                before = checks[-1]
                after = await read_energy(tb, cluster)
                if before.through != (epoch - 1,):
                    errors.append(f"cluster {cluster} epoch {epoch}: pair read across the update "
                                  f"matched epochs {before.through}")
                if after >> 32 != before.value >> 32:
                    carries += 1
                if carries >= CROSSING_CARRIES:
                    break
            if carries < CROSSING_CARRIES:
                errors.append(f"cluster {cluster}: {carries} carries in {CROSSING_EPOCHS} epochs")

        # Another low word between the pair replaces the holding register
        epoch = tb.epoch() + 1
        await tb.apb.read_accepted_in(tb.clock.cycle_of(epoch, 1), ENERGY_LO)
        await tb.read("ENERGY_LO5")
        await read_powers(tb)
        await tb.until(tb.clock.cycle_of(epoch, READ_CYCLE))
        count = len(checks)
        await tb.read("ENERGY_HI0")
        if len(checks) != count + 1 or checks[-1].cluster != 5:
            errors.append("ENERGY_HI0 after ENERGY_LO5 was not checked against counter 5")
        await tb.epochs(1)
        await read_epoch(tb)

        # Low word read in every cycle around the updates
        for cluster in SWEEP_CLUSTERS:
            outcome = {}
            for cycle in range(SWEEP_CYCLES):
                epoch = tb.epoch() + 1
                await tb.apb.read_accepted_in(tb.clock.cycle_of(epoch, cycle) + 1, ENERGY_LO + 8 * cluster)
                await read_powers(tb)
                await tb.read(f"ENERGY_HI{cluster}")
                through = checks[-1].through
                outcome[cycle] = "new" if through == (epoch,) else "old" if through == (epoch - 1,) else through
            old = [cycle for cycle, seen in outcome.items() if seen == "old"]
            new = [cycle for cycle, seen in outcome.items() if seen == "new"]
            if (len(old) + len(new) != SWEEP_CYCLES or not old or not new or max(old) > min(new)
                    or min(new) != UPDATE_PERIOD * cluster + UPDATE_DELAY):
                errors.append(f"cluster {cluster}: reads by setup cycle {outcome}")
            else:
                self.logger.info(f"cluster {cluster}: counter seen updated from setup cycle {min(new)}")
        finish(self, tb, errors)


# ============================================================================
# Energy ring select
# ============================================================================
# With LOG_C at the zero word and B_COEF 64, B_SHIFT 0, a cluster at temperature
# code 16 k draws LEAK_A x 2^k, so every power is a power of two and its antilog
# is exact. Neighbouring clusters differ by several powers of two, and a slot
# read without its inversion gives the complement, so either error shows.
RING_B_COEF      = 64
RING_CODE_STEP   = 16
RING_SMALL_BASE  = 0
RING_SMALL_STEPS = (12, 1, 9, 3, 14, 2, 7, 5)
RING_LARGE_BASE  = 18
RING_LARGE_STEPS = (13, 1, 11, 4, 12, 2, 9, 6)
RING_EPOCHS      = 12
RING_SWEEP_FIRST = 1
RING_SWEEP_LAST  = 10
COUNTER_UNIT_LOG = -16
RING_VOLT_EXPONENT = -6


def ring_settings(base):
    """Leakage that makes a counter advance by 2^(base + k) at code 16 k. V' of the boot code
    is 1, so the leakage current equals the power and stays clear of underflow."""
    return PowerSettings(leak_b_coef=RING_B_COEF, leak_b_shift=0, log_c=lns.ZERO,
                         volt_exponent=RING_VOLT_EXPONENT,
                         leak_a=Lns(False, 0, (COUNTER_UNIT_LOG + base) * 1024))


class RingReference:
    """Exact counters from the power model, with every published power a power of two."""

    def __init__(self, tb, settings, codes):
        model = power_model.power(np.zeros(NUM_CORES), list(tb.regulators.vcode), codes, settings)
        self.words = [Lns.from_value(float(value)).pack() for value in model.cluster]
        self.steps = []
        for word in self.words:
            results = antilog_results(word)
            assert len(results) == 1, f"power 0x{word:05x} has no exact antilog"
            self.steps.append(results[0])
        self.first_epoch = None

    def published(self, epoch, cluster):
        if self.first_epoch is None or epoch < self.first_epoch:
            return ZERO_BIT
        return self.words[cluster]

    def counter(self, cluster, through):
        """Counter after the updates of epochs up to `through`."""
        if self.first_epoch is None or through < self.first_epoch:
            return 0
        return (through - self.first_epoch + 1) * self.steps[cluster]

    def seen(self, cluster, epoch, setup_cycle):
        """Value a low-word read sees in its setup cycle, the converter free of the limit stage."""
        through = epoch if setup_cycle >= UPDATE_PERIOD * cluster + UPDATE_DELAY else epoch - 1
        return self.counter(cluster, through)


async def ring_start(tb, base, steps):
    """Settle the sensors, then commit the leakage. Returns the reference."""
    codes = [RING_CODE_STEP * step for step in steps]
    for sensor, code in enumerate(codes):
        tb.sensors.set_code(sensor, code)
    for _ in range(6):
        filtered = [(await tb.read(f"THERMAL_TEMP{c}")) & 0x3FF for c in range(NUM_CLUSTERS)]
        if filtered == codes:
            break
        await tb.epochs(1)
    assert filtered == codes, f"filtered temperatures {filtered}, driven {codes}"

    settings = ring_settings(base)
    reference = RingReference(tb, settings, codes)
    await tb.write("POWER_LEAK_A", settings.leak_a.pack())
    await tb.write("POWER_LEAK", settings.leak_word())
    await tb.write("POWER_SCALE", settings.scale_word())
    await tb.commit_and_wait()

    # The run of the commit epoch publishes at its end, and the next epoch adds
    reference.first_epoch = tb.epoch() + 1
    return reference


def ring_errors(reference, epoch, words, values):
    errors = []
    for cluster in range(NUM_CLUSTERS):
        word = reference.published(epoch, cluster)
        if words[cluster] != word:
            errors.append(f"epoch {epoch}: CLUSTER_POWER{cluster} 0x{words[cluster]:05x}, "
                          f"model 0x{word:05x}")
        expected = reference.counter(cluster, epoch)
        if values[cluster] != expected:
            errors.append(f"epoch {epoch}: ENERGY{cluster} {values[cluster]}, model {expected}")
    return errors


@test()
class EnergyRingDifferentPowers(ChbTest):
    """Back-to-back responses of clusters with different powers add to their own counters."""

    async def body(self, tb):
        errors = []
        await start(tb)
        reference = await ring_start(tb, RING_SMALL_BASE, RING_SMALL_STEPS)
        self.logger.info(f"counter steps per epoch {reference.steps} from epoch "
                         f"{reference.first_epoch}")
        for _ in range(RING_EPOCHS):
            epoch, words, values = await read_epoch(tb)
            errors += ring_errors(reference, epoch, words, values)
            await tb.epochs(1)
        if not any(reference.counter(c, epoch) != reference.counter(c + 1, epoch)
                   for c in range(NUM_CLUSTERS - 1)):
            errors.append("the counters never differed between neighbours")
        finish(self, tb, errors)


@test()
class EnergyRingReadSweep(ChbTest):
    """Every counter read as a pair in cycles 1 to 12, while the ring moves through its slots."""

    async def body(self, tb):
        errors = []
        await start(tb)
        reference = await ring_start(tb, RING_LARGE_BASE, RING_LARGE_STEPS)
        await tb.epochs(2)

        seen = set()
        for cluster in range(NUM_CLUSTERS):
            for setup in range(RING_SWEEP_FIRST, RING_SWEEP_LAST + 1):
                epoch = tb.epoch() + 1
                low_setup = tb.clock.cycle_of(epoch, setup)
                low, _ = await tb.apb.read_accepted_in(low_setup + 1, ENERGY_LO + 8 * cluster)
                high, _ = await tb.apb.read_accepted_in(low_setup + 3, ENERGY_LO + 8 * cluster + 4)
                expected = reference.seen(cluster, epoch, setup)
                if (high << 32) | low != expected:
                    errors.append(f"epoch {epoch} cluster {cluster}: pair with setup in cycles "
                                  f"{setup} and {setup + 2} read 0x{high:08x}_{low:08x}, model "
                                  f"0x{expected:016x}")
                seen.add(("low", cluster, setup))
                seen.add(("high", cluster, setup + 2))
                _, words, values = await read_epoch(tb)
                errors += ring_errors(reference, epoch, words, values)

        # Both words of every counter, read in every cycle from 3 to 10
        for word in ("low", "high"):
            for cluster in range(NUM_CLUSTERS):
                missing = [cycle for cycle in range(3, 11) if (word, cluster, cycle) not in seen]
                if missing:
                    errors.append(f"{word} word of counter {cluster} not read in cycles {missing}")
        finish(self, tb, errors)


# ============================================================================
# Droop log
# ============================================================================
@test()
class LogEightEndsAtOnce(ChbTest):
    """Eight clusters ending in one cycle give eight entries, lowest cluster first."""

    async def body(self, tb):
        errors = []
        await start(tb)
        for round_index, clusters in enumerate((range(NUM_CLUSTERS), range(NUM_CLUSTERS), (1, 4, 6),
                                                (7, 0))):
            end = tb.cycle + 12
            expected = droop_round(tb, clusters, end, round_index, length=2 + round_index)
            await tb.until(end + HAND_OVER_GAP)
            await expect(tb, errors, "DROOP_LOG_COUNT", len(expected), f" after round {round_index}")
            await expect(tb, errors, "DROOP_LOG_DROPS", 0)
            compare_entries(errors, f"round {round_index}", await pop_all(tb), expected)
        finish(self, tb, errors)


@test()
class LogFullDrops(ChbTest):
    """A full log counts every further record as a drop and keeps its entries."""

    async def body(self, tb):
        errors = []
        await start(tb)
        kept = await fill(tb, 4)
        await expect(tb, errors, "DROOP_LOG_COUNT", LOG_DEPTH, " when full")
        await expect(tb, errors, "DROOP_LOG_DROPS", 0, " when full")
        await fill(tb, 2, first_round=4)
        await expect(tb, errors, "DROOP_LOG_COUNT", LOG_DEPTH, " after 16 more")
        await expect(tb, errors, "DROOP_LOG_DROPS", 16, " after 16 more")
        if not await tb.write("DROOP_LOG_DROPS", 0, strb=0x3):
            errors.append("partial-strobe clear of DROOP_LOG_DROPS without PSLVERR")
        await expect(tb, errors, "DROOP_LOG_DROPS", 16, " after a partial-strobe clear")
        compare_entries(errors, "full log", await pop_all(tb), kept)

        # Entries plus drops equal the events that ended
        drops = await tb.read("DROOP_LOG_DROPS")
        if len(kept) + drops != tb.telemetry.model.ended:
            errors.append(f"{len(kept)} entries and {drops} drops for {tb.telemetry.model.ended} events")

        # The log works again after being emptied, and the drop count clears
        await tb.write("DROOP_LOG_DROPS", 0)
        await expect(tb, errors, "DROOP_LOG_DROPS", 0, " after the clear")
        end = tb.cycle + 12
        expected = droop_round(tb, (2, 5), end, 9)
        await tb.until(end + HAND_OVER_GAP)
        compare_entries(errors, "after emptying", await pop_all(tb), expected)
        finish(self, tb, errors)


@test()
class LogPopMeetsWrite(ChbTest):
    """A pop and a record write in one cycle on an empty, partly full and full log.

    On a full log the record meets the access phase of one pop and the setup
    phase of another.
    """

    async def body(self, tb):
        errors = []
        await start(tb)

        # Empty: the pop returns 0 and the record is written
        for offset in (2, 3):
            end = tb.cycle + 12
            expected = droop_round(tb, (3,), end)
            value, error = await tb.apb.read_accepted_in(end + offset, POP)
            if value != 0 or error:
                errors.append(f"pop of an empty log meeting a write (access at end + {offset}) "
                              f"returned 0x{value:08x}")
            await expect(tb, errors, "DROOP_LOG_COUNT", 1, f" after a pop at end + {offset}")
            compare_entries(errors, f"empty log, pop at end + {offset}", await pop_all(tb), expected)

        # Partly full: both take effect and the count holds
        kept = await fill(tb, 1)
        end = tb.cycle + 12
        late = droop_round(tb, (6,), end, 3)
        value, _ = await tb.apb.read_accepted_in(end + 2, POP)
        if value != kept[0]:
            errors.append(f"pop meeting a write returned 0x{value:08x}, expected 0x{kept[0]:08x}")
        await tb.apb.read_accepted_in(end + 4, COUNT)
        await expect(tb, errors, "DROOP_LOG_COUNT", len(kept), " after a pop meeting a write")
        compare_entries(errors, "partly full", await pop_all(tb), kept[1:] + late)

        # Full: nothing is dropped
        kept = await fill(tb, 4)
        end = tb.cycle + 12
        late = droop_round(tb, (1,), end, 5)
        value, _ = await tb.apb.read_accepted_in(end + 2, POP)
        if value != kept[0]:
            errors.append(f"pop of a full log returned 0x{value:08x}, expected 0x{kept[0]:08x}")
        await tb.apb.read_accepted_in(end + 4, COUNT)
        await expect(tb, errors, "DROOP_LOG_COUNT", LOG_DEPTH, " after a pop meeting a write when full")
        await expect(tb, errors, "DROOP_LOG_DROPS", 0, " after a pop meeting a write when full")
        compare_entries(errors, "full log", await pop_all(tb), kept[1:] + late)

        # Full, record in the setup phase of the pop: the record is dropped
        kept = await fill(tb, 4)
        end = tb.cycle + 12
        droop_round(tb, (4,), end, 6)
        value, _ = await tb.apb.read_accepted_in(end + 3, POP)
        if value != kept[0]:
            errors.append(f"pop of a full log met in its setup phase returned 0x{value:08x}, "
                          f"expected 0x{kept[0]:08x}")
        setup_state, access_state = tb.telemetry.state_at(end + 2), tb.telemetry.state_at(end + 3)
        if setup_state.count != LOG_DEPTH or access_state.drops != setup_state.drops + 1:
            errors.append("model does not place the record in the setup phase of the pop")
        await expect(tb, errors, "DROOP_LOG_COUNT", LOG_DEPTH - 1, " after a record met the setup phase")
        await expect(tb, errors, "DROOP_LOG_DROPS", 1, " after a record met the setup phase")
        compare_entries(errors, "full log, record in the setup phase", await pop_all(tb), kept[1:])
        finish(self, tb, errors)


@test()
class LogEmptyPops(ChbTest):
    """Pops of an empty log return 0 and leave the count at 0; writes to it fail."""

    async def body(self, tb):
        errors = []
        await start(tb)
        for _ in range(4):
            await expect(tb, errors, "DROOP_LOG_POP", 0, " when empty")
        await expect(tb, errors, "DROOP_LOG_COUNT", 0, " after empty pops")

        end = tb.cycle + 12
        expected = droop_round(tb, (4,), end)
        await tb.until(end + HAND_OVER_GAP)
        for name in ("DROOP_LOG_POP", "DROOP_LOG_COUNT", "ENERGY_LO2", "ENERGY_HI2"):
            if not await tb.write(name, 0xFFFF_FFFF):
                errors.append(f"write to {name} without PSLVERR")
        await expect(tb, errors, "DROOP_LOG_COUNT", 1, " after writes to read-only registers")
        await expect(tb, errors, "DROOP_LOG_POP", expected[0])
        for _ in range(3):
            await expect(tb, errors, "DROOP_LOG_POP", 0, " after the last entry")
        await expect(tb, errors, "DROOP_LOG_COUNT", 0)
        finish(self, tb, errors)


async def restart_round(tb, delay, round_index):
    """Eight ends in one cycle, all restarting `delay` cycles later. Returns the entries kept."""
    end = tb.cycle + 12
    first = droop_round(tb, range(NUM_CLUSTERS), end, round_index)
    restart = end + delay
    second = []
    for cluster in range(NUM_CLUSTERS):
        code = 1 + (cluster + round_index + 1) % EMERG_THRESHOLD
        droop(tb, cluster, restart, restart + EVENT_CYCLES, code)
        second.append(entry(tb, cluster, restart, code))
    await tb.until(restart + EVENT_CYCLES + HAND_OVER_GAP)
    return first[:delay] + second


@test()
class LogRestartInHandOver(ChbTest):
    """Eight ends restarting within the hand-over wait: entries plus drops equal ends (DR-17)."""

    async def body(self, tb):
        errors = []
        await start(tb)

        # Empty log, every restart delay from 1 to 9 cycles
        for delay in range(1, NUM_CLUSTERS + 2):
            ended = tb.telemetry.model.ended
            expected = await restart_round(tb, delay, delay)
            ended = tb.telemetry.model.ended - ended
            drops = await tb.read("DROOP_LOG_DROPS")
            popped = await pop_all(tb)
            compare_entries(errors, f"restart after {delay}", popped, expected)
            if drops != max(0, NUM_CLUSTERS - delay):
                errors.append(f"restart after {delay}: {drops} drops, expected {max(0, NUM_CLUSTERS - delay)}")
            if len(popped) + drops != ended or ended != 2 * NUM_CLUSTERS:
                errors.append(f"restart after {delay}: {len(popped)} entries and {drops} drops "
                              f"for {ended} ended events")
            await tb.write("DROOP_LOG_DROPS", 0)

        # Full log: every record of both rounds is lost
        kept = await fill(tb, 4)
        await restart_round(tb, 4, 11)
        await expect(tb, errors, "DROOP_LOG_DROPS", 2 * NUM_CLUSTERS, " on a full log")
        compare_entries(errors, "full log", await pop_all(tb), kept)
        finish(self, tb, errors)


@test()
class LogRandomTraffic(ChbTest):
    """Droops on random clusters against random pops, clears, levels and enables.

    A cluster restarts no sooner than 12 cycles after its end, so its record
    always leaves before the restart and every loss is a full-log drop.
    """

    async def body(self, tb):
        errors = []
        rng = random.Random(SEED_LOG_TRAFFIC)
        await start(tb)

        # Droop schedule
        begin = tb.cycle + 20
        stop = begin + TRAFFIC_CYCLES
        for cluster in range(NUM_CLUSTERS):
            cycle = begin + rng.randrange(40)
            while True:
                length = rng.randrange(1, 7)
                if cycle + length + 2 >= stop:
                    break
                droop(tb, cluster, cycle, cycle + length, rng.randrange(1, EMERG_THRESHOLD + 1))
                cycle += length + RESTART_GAP + rng.randrange(60)

        # Firmware traffic until the schedule ends
        choices = [POP] * 6 + [COUNT] * 2 + [DROPS, LEVEL, IRQ_STATUS, IRQ_ENABLE]
        while tb.cycle < stop:
            address = rng.choice(choices)
            if address in (POP, COUNT) or rng.random() < 0.5:
                await tb.apb.read(address)
            elif address == DROPS:
                await tb.write("DROOP_LOG_DROPS", 0)
            elif address == LEVEL:
                await tb.write("DROOP_LOG_LEVEL", rng.choice((0, 1, 4, 16, 31, 32, 33)))
            elif address == IRQ_STATUS:
                await tb.write("IRQ_STATUS", rng.choice((1 << IRQ_LOG_LEVEL, 1 << IRQ_LOG_DROP, IRQ_ALL)))
            else:
                await tb.write("IRQ_ENABLE", rng.randrange(4) << IRQ_LOG_LEVEL)
            await tb.cycles(rng.randrange(12))
        await tb.cycles(HAND_OVER_GAP)

        # Every ended event is logged or counted once
        model = tb.telemetry.model
        if model.lost > 0xFFFF or model.logged + model.lost != model.ended:
            errors.append(f"model: {model.ended} ended, {model.logged} logged, {model.lost} lost")
        await tb.write("IRQ_ENABLE", 0)
        # Entries are counted from the popped words, since no record reads as zero here
        popped = len([value for _, value, _ in tb.telemetry.pops if value])
        held = await tb.read("DROOP_LOG_COUNT")
        self.logger.info(f"{model.ended} events: {popped} popped, {held} held, {model.lost} lost, "
                         f"{len(tb.telemetry.pops) - popped} empty pops")
        if popped + held + model.lost != model.ended or model.lost == 0 or popped < LOG_DEPTH:
            errors.append(f"{model.ended} ended events against {popped} popped, {held} held and "
                          f"{model.lost} lost")
        finish(self, tb, errors)


# ============================================================================
# Reset
# ============================================================================
@test()
class TelemetryResetInTraffic(ChbTest):
    """Reset in mid-traffic clears counters, log and drops, and refuses a read set up in reset."""

    async def body(self, tb):
        errors = []
        await start(tb)
        await program_power(tb, 6656, 0, 0)
        await tb.write("DROOP_LOG_LEVEL", 5)
        await fill(tb, 5)
        await tb.epochs(2)

        for offset_ps, first_access in ((900, POP), (2200, COUNT)):
            # Droops, pops and energy reads in flight
            end = tb.cycle + 12
            droop_round(tb, range(NUM_CLUSTERS), end)
            await tb.until(end + 3)
            reader = cocotb.start_soon(self.read_stream(tb))
            await tb.cycles(5)
            reader.cancel()
            await tb.assert_reset_async(offset_ps)
            tb.cores.margin_schedule.clear()
            tb.cores.set_all_margin(IDLE_CODE)
            await tb.cycles(6)

            # Setup phase in the last reset cycle, held until the second cycle out
            release = tb.clock.release()
            transfer = cocotb.start_soon(tb.apb.read(first_access))
            await tb.until(release)
            _, error = await transfer
            done = tb.apb.last
            expected_error = tb.regs.read_error(first_access, spans_reset=done.spans_reset)
            if done.cycle != release + 1 or not done.spans_reset or error != expected_error:
                errors.append(f"read of 0x{first_access:03x} set up in reset: completed in "
                              f"{done.cycle} (release {release}), spans reset {done.spans_reset}, "
                              f"PSLVERR {error}, expected {expected_error}")

            for name, expected in (("DROOP_LOG_COUNT", 0), ("DROOP_LOG_DROPS", 0),
                                   ("DROOP_LOG_LEVEL", LEVEL_RESET), ("DROOP_LOG_POP", 0),
                                   ("ENERGY_HI3", 0)):
                await expect(tb, errors, name, expected, " after reset")
            if (await tb.read("IRQ_STATUS")) & IRQ_ALL:
                errors.append("IRQ_STATUS not clear after reset")
            for cluster in range(NUM_CLUSTERS):
                if await read_energy(tb, cluster):
                    errors.append(f"ENERGY{cluster} not 0 after reset")

            # The log works after reset with timestamps from the new release
            await program_margins(tb)
            end = tb.cycle + 12
            expected = droop_round(tb, (0, 7), end)
            await tb.until(end + HAND_OVER_GAP)
            compare_entries(errors, "after reset", await pop_all(tb), expected)
            await program_power(tb, 6656, 0, 0)
            await tb.write("DROOP_LOG_LEVEL", 5)
            await fill(tb, 1)
        finish(self, tb, errors)

    async def read_stream(self, tb):
        while True:
            await tb.apb.read(POP)
            await tb.apb.read(ENERGY_LO + 8 * (tb.cycle % NUM_CLUSTERS))
            await tb.apb.read(DROPS)


# ============================================================================
# Interrupts
# ============================================================================
@test()
class LogLevelInterrupt(ChbTest):
    """LOG_LEVEL is set at the level, enabled, masked and cleared, and sets again while held."""

    async def body(self, tb):
        errors = []
        await start(tb)
        level_bit = 1 << IRQ_LOG_LEVEL
        await tb.write("DROOP_LOG_LEVEL", 3)

        # Two entries: below the level
        end = tb.cycle + 12
        droop_round(tb, (0, 1), end)
        await tb.until(end + HAND_OVER_GAP)
        if await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL set below the level")

        # The third entry sets it, with a W1C in the first cycle of the source
        end = tb.cycle + 12
        droop_round(tb, (2,), end)
        await tb.apb.write_accepted_in(end + 3, IRQ_STATUS, level_bit)
        status, _ = await tb.apb.read_accepted_in(end + 5, IRQ_STATUS)
        if not status & level_bit:
            errors.append("LOG_LEVEL cleared by a W1C in its source cycle")
        if tb.ports.irq:
            errors.append("irq high with LOG_LEVEL disabled")

        # Enabled, masked, and cleared while the log still holds the level
        await tb.write("IRQ_ENABLE", level_bit)
        await tb.cycles(3)
        if not tb.ports.irq:
            errors.append("irq low with LOG_LEVEL enabled")
        await tb.write("IRQ_ENABLE", 0)
        await tb.cycles(3)
        if tb.ports.irq:
            errors.append("irq high with LOG_LEVEL masked")
        await tb.write("IRQ_STATUS", level_bit)
        if not await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL did not set again while the log holds the level")

        # Below the level a clear holds
        await tb.read("DROOP_LOG_POP")
        await tb.write("IRQ_STATUS", level_bit)
        await tb.cycles(4)
        if await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL set again below the level")

        # Lowering the level to the count raises it
        await tb.write("IRQ_ENABLE", level_bit)
        await tb.write("DROOP_LOG_LEVEL", 2)
        await tb.cycles(3)
        if not tb.ports.irq:
            errors.append("irq low after lowering the level to the count")
        await tb.write("DROOP_LOG_LEVEL", 3)
        await tb.write("IRQ_STATUS", level_bit)
        await tb.cycles(3)
        if tb.ports.irq:
            errors.append("irq high after raising the level above the count")

        # A level written with a record applies from the next cycle
        end = tb.cycle + 12
        droop_round(tb, (5,), end)
        await tb.apb.write_accepted_in(end + 2, LEVEL, 4)
        await tb.until(end + 8)
        if await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL set at the old level after a level write met a record")

        # Level 0 disables the source
        await tb.write("DROOP_LOG_LEVEL", 0)
        await tb.cycles(4)
        if await tb.read("IRQ_STATUS") & level_bit:
            errors.append("LOG_LEVEL set with DROOP_LOG_LEVEL at 0")
        await tb.write("IRQ_ENABLE", 0)
        finish(self, tb, errors)


@test()
class LogDropInterrupt(ChbTest):
    """LOG_DROP from a full log and from lost records, with clears meeting their sources."""

    async def body(self, tb):
        errors = []
        await start(tb)
        drop_bit = 1 << IRQ_LOG_DROP
        await tb.write("DROOP_LOG_LEVEL", 0)
        await fill(tb, 4)
        if await tb.read("IRQ_STATUS") & drop_bit:
            errors.append("LOG_DROP set before any loss")

        # A drop sets the bit, and the pin follows the enable
        await tb.write("IRQ_ENABLE", drop_bit)
        end = tb.cycle + 12
        droop_round(tb, (3,), end)
        await tb.until(end + 6)
        if not tb.ports.irq:
            errors.append("irq low after a drop with LOG_DROP enabled")
        await tb.write("IRQ_ENABLE", 0)
        await tb.cycles(3)
        if tb.ports.irq:
            errors.append("irq high with LOG_DROP masked")
        await tb.write("IRQ_STATUS", drop_bit)
        await tb.cycles(2)
        if await tb.read("IRQ_STATUS") & drop_bit:
            errors.append("LOG_DROP not cleared by W1C")

        # W1C in the cycle of a drop: set wins
        end = tb.cycle + 12
        droop_round(tb, (6,), end)
        await tb.apb.write_accepted_in(end + 2, IRQ_STATUS, drop_bit)
        if not await tb.read("IRQ_STATUS") & drop_bit:
            errors.append("LOG_DROP cleared by a W1C in its source cycle")

        # Clear of the drop counter in the cycle of a drop leaves that drop
        end = tb.cycle + 12
        droop_round(tb, (2,), end)
        await tb.apb.write_accepted_in(end + 2, DROPS, 0)
        await expect(tb, errors, "DROOP_LOG_DROPS", 1, " after a clear meeting a drop")

        # Lost records in the hand-over also raise it
        await pop_all(tb)
        await tb.write("DROOP_LOG_DROPS", 0)
        await tb.write("IRQ_STATUS", drop_bit)
        await restart_round(tb, 4, 0)
        if not await tb.read("IRQ_STATUS") & drop_bit:
            errors.append("LOG_DROP not set by records lost in the hand-over")
        await expect(tb, errors, "DROOP_LOG_DROPS", 4, " after lost records")
        finish(self, tb, errors)
