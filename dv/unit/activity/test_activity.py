# ============================================================================
# test_activity.py : activity windows, weights and saturation
# ============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from activity_model import (EPOCH_CYCLES, NUM_CORES, NUM_EVENTS, READ_AHEAD, ROUND, SUM_MAX,
                            WRITE_BEHIND, expected_partials, expected_sums, reads_partial,
                            weights_of)

CLOCK_PERIOD_PS = 3126

SEED_RANDOM_WINDOWS = 0x5EED_AC01
SEED_WEIGHT_EXTREMES = 0x5EED_AC02
SEED_RESET_TRAFFIC = 0x5EED_AC03
SEED_SATURATION = 0x5EED_AC04
SEED_POWER_UP = 0x5EED_AC05
SEED_STALE_WORDS = 0x5EED_AC06
SEED_SATURATED_WORDS = 0x5EED_AC07
SEED_COMMITS = 0x5EED_AC08

# ============================================================================
# Packing and driving
# ============================================================================


def pack_cfg(mantissa, shift):
    word = 0
    for event in range(NUM_EVENTS):
        word |= (int(mantissa[event]) & 0xF) << (24 + 4 * event)
        word |= (int(shift[event]) & 0x7) << (3 * event)
    return word


def pack_increments(increments):
    """One 768-bit port value per cycle from increments[k, core, event]."""
    fields = increments.reshape(increments.shape[0], NUM_CORES * NUM_EVENTS).astype(np.uint8)
    bits = (fields[:, :, None] >> np.arange(3, dtype=np.uint8)) & 1
    packed = np.packbits(bits.reshape(fields.shape[0], -1), axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


PORT_NAMES = ("read_en", "read_addr", "read_data", "write_en", "write_addr", "write_data")


def sample_ports(dut):
    return dict(zip(PORT_NAMES, (int(getattr(dut, f"partial_{name}_o").value)
                                 for name in PORT_NAMES)))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.trace = []
        self.reads_in_reset = 0

    async def start(self):
        self.dut.rst_n.value = 0
        self.dut.event_inc_i.value = 0
        self.dut.cfg_next_i.value = 0
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        await ClockCycles(self.dut.clk, 3)

    async def run(self, increments, epoch_settings, write_cycles, reset_at=None, reset_len=4):
        """Release reset, drive increments and weights, return sums seen per cycle.

        epoch_settings[n] = (mantissa, shift) active in epoch n. The settings of
        epoch n + 1 are written in cycle write_cycles[n] of epoch n. With reset_at
        set, reset is asserted in that cycle and the run stops there.
        """
        dut = self.dut
        ports = pack_increments(increments)
        await FallingEdge(dut.clk)
        dut.cfg_next_i.value = pack_cfg(*epoch_settings[0])
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        seen = {}
        self.trace = []
        self.reads_in_reset = 0
        stop = len(ports) if reset_at is None else reset_at
        for cycle in range(stop):
            if cycle > 0:
                await FallingEdge(dut.clk)
            epoch, epoch_cycle = divmod(cycle, EPOCH_CYCLES)
            assert int(dut.epoch_cycle_o.value) == epoch_cycle, "epoch counter out of step"
            self.trace.append(sample_ports(dut))
            if int(dut.sum_valid_o.value):
                seen[cycle] = (int(dut.sum_core_o.value), int(dut.sum_o.value))
            dut.event_inc_i.value = ports[cycle]
            if epoch + 1 < len(epoch_settings) and epoch_cycle == write_cycles[epoch]:
                dut.cfg_next_i.value = pack_cfg(*epoch_settings[epoch + 1])
        if reset_at is not None:
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            for _ in range(reset_len):
                await FallingEdge(dut.clk)
                assert not int(dut.sum_valid_o.value), "sum valid during reset"
                self.reads_in_reset += int(dut.partial_read_en_o.value)
        return seen


def compare(dut, seen, due, cycles):
    due = {cycle: sums for cycle, sums in due.items() if cycle < cycles}
    assert due, "no window closes within the run, so nothing is compared"
    missing = sorted(set(due) - set(seen))
    extra = sorted(set(seen) - set(due))
    wrong = [(cycle, seen[cycle], due[cycle]) for cycle in sorted(set(due) & set(seen))
             if seen[cycle] != due[cycle]]
    assert not missing, f"{len(missing)} sums missing, first at cycles {missing[:4]}"
    assert not extra, f"{len(extra)} unexpected sums, first at cycles {extra[:4]}"
    assert not wrong, f"{len(wrong)} wrong sums, first (cycle, seen, due) {wrong[:3]}"
    saturated = sum(1 for _, value in due.values() if value == SUM_MAX)
    dut._log.info(f"{len(due)} sums matched, {saturated} saturated")
    return len(due)


def check_register_file(dut, bench, increments, settings):
    """Check every access of the partial-sum register file in the last run.

    Reads and writes must follow the visit schedule, a write must carry the
    model's partial sum of its visit, and a read must find the word that the
    previous visit of the same core wrote after reset.
    """
    trace = bench.trace
    partials = expected_partials(increments[:len(trace)], epoch_weights(settings))
    visit_writes = {}
    errors = []
    reads = 0
    for cycle, port in enumerate(trace):
        visit = cycle - READ_AHEAD
        due = visit >= 0 and reads_partial(visit)
        if port["read_en"] != due:
            errors.append(f"cycle {cycle}: read enable {port['read_en']}, due {int(due)}")
        if port["read_en"]:
            reads += 1
            word = port["read_addr"]
            if word != visit % ROUND:
                errors.append(f"cycle {cycle}: read of word {word} for core {visit % ROUND}")
            if visit_writes.get(word) != visit - ROUND:
                errors.append(f"cycle {cycle}: word {word} read, last written by the visit in "
                              f"cycle {visit_writes.get(word)} after reset")
            if port["write_en"] and port["write_addr"] == word:
                errors.append(f"cycle {cycle}: word {word} read and written")
        if cycle > 0 and trace[cycle - 1]["read_en"]:
            stored = partials[cycle - 1 - READ_AHEAD - ROUND]
            if port["read_data"] != stored:
                errors.append(f"cycle {cycle}: read data {port['read_data']}, stored {stored}")
        written = cycle - WRITE_BEHIND
        if written >= 0:
            due_write = (1, written % ROUND, int(partials[written]))
            got = (port["write_en"], port["write_addr"], port["write_data"])
            if got != due_write:
                errors.append(f"cycle {cycle}: write (enable, word, data) {got}, due {due_write}")
            visit_writes[port["write_addr"]] = written
    assert not bench.reads_in_reset, f"{bench.reads_in_reset} register file reads during reset"
    assert not errors, f"{len(errors)} register file errors, first {errors[:4]}"
    dut._log.info(f"{len(trace)} cycles of register file accesses matched, {reads} reads")
    return reads


def random_settings(rng, epochs):
    return [(list(rng.integers(0, 16, NUM_EVENTS)), list(rng.integers(0, 8, NUM_EVENTS)))
            for _ in range(epochs)]


def random_increments(rng, cycles):
    # Each core gets its own density so sparse and busy cores mix
    density = rng.random((1, NUM_CORES, NUM_EVENTS))
    active = rng.random((cycles, NUM_CORES, NUM_EVENTS)) < density
    return np.where(active, rng.integers(0, 8, (cycles, NUM_CORES, NUM_EVENTS)), 0)


def epoch_weights(settings):
    return [weights_of(*pair) for pair in settings]


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def test_first_window_after_power_up(dut):
    """Register file never written: no read in the first round, then every read finds its word."""
    rng = np.random.default_rng(SEED_POWER_UP)
    epochs = 2
    cycles = epochs * EPOCH_CYCLES + 8
    settings = random_settings(rng, epochs)
    increments = random_increments(rng, cycles)
    bench = Bench(dut)
    await bench.start()
    seen = await bench.run(increments, settings, [EPOCH_CYCLES - 1] * epochs)
    compare(dut, seen, expected_sums(increments, epoch_weights(settings)), cycles)
    check_register_file(dut, bench, increments, settings)
    first_read = next(cycle for cycle, port in enumerate(bench.trace) if port["read_en"])
    assert first_read == ROUND + READ_AHEAD, f"first read in cycle {first_read}"


@cocotb.test()
async def test_random_windows(dut):
    """Random increments and weights that change every epoch."""
    rng = np.random.default_rng(SEED_RANDOM_WINDOWS)
    epochs = 6
    cycles = epochs * EPOCH_CYCLES + 8
    settings = random_settings(rng, epochs + 1)
    writes = list(rng.integers(0, EPOCH_CYCLES, epochs))
    writes[0] = EPOCH_CYCLES - 1
    increments = random_increments(rng, cycles)
    bench = Bench(dut)
    await bench.start()
    seen = await bench.run(increments, settings, writes)
    compare(dut, seen, expected_sums(increments, epoch_weights(settings)), cycles)
    check_register_file(dut, bench, increments, settings)


@cocotb.test()
async def test_weight_extremes(dut):
    """Mantissa 0 and 15, shift 0 and 7, and single-event weights."""
    rng = np.random.default_rng(SEED_WEIGHT_EXTREMES)
    settings = [
        ([15] * 8, [7] * 8),
        ([0] * 8, [0] * 8),
        ([1] * 8, [0] * 8),
        ([15, 0, 0, 0, 0, 0, 0, 0], [7, 0, 0, 0, 0, 0, 0, 0]),
        ([0, 0, 0, 0, 0, 0, 0, 15], [0, 0, 0, 0, 0, 0, 0, 7]),
        ([15, 1, 15, 1, 15, 1, 15, 1], [0, 7, 0, 7, 0, 7, 0, 7]),
        ([8, 4, 2, 1, 8, 4, 2, 1], [7, 6, 5, 4, 3, 2, 1, 0]),
    ]
    epochs = len(settings)
    cycles = epochs * EPOCH_CYCLES + 4
    # Sparse events keep most windows under saturation at the largest weight
    increments = np.where(rng.random((cycles, NUM_CORES, NUM_EVENTS)) < 0.08,
                          rng.integers(1, 8, (cycles, NUM_CORES, NUM_EVENTS)), 0)
    bench = Bench(dut)
    await bench.start()
    seen = await bench.run(increments, settings, [EPOCH_CYCLES // 2] * epochs)
    compare(dut, seen, expected_sums(increments, epoch_weights(settings)), cycles)
    check_register_file(dut, bench, increments, settings)


@cocotb.test()
async def test_all_cores_saturate(dut):
    """Every core at full rate with the largest weights, then a step back down."""
    rng = np.random.default_rng(SEED_SATURATION)
    epochs = 4
    cycles = epochs * EPOCH_CYCLES + 4
    increments = np.full((cycles, NUM_CORES, NUM_EVENTS), 7)
    # Epoch 3 drops back below saturation; its window starts in the busy epoch
    increments[3 * EPOCH_CYCLES - 40:] = rng.integers(0, 2, (cycles - 3 * EPOCH_CYCLES + 40,
                                                              NUM_CORES, NUM_EVENTS))
    settings = [([15] * 8, [7] * 8)] * 3 + [([1] * 8, [0] * 8)]
    bench = Bench(dut)
    await bench.start()
    seen = await bench.run(increments, settings, [10] * epochs)
    due = expected_sums(increments, epoch_weights(settings))
    compare(dut, seen, due, cycles)
    check_register_file(dut, bench, increments, settings)
    full = [cycle for cycle, (_, value) in due.items() if value == SUM_MAX]
    assert len(full) >= 3 * NUM_CORES - NUM_CORES // 8, "too few saturated windows to count"


def fill_window(increments, core, first_cycle, event, count):
    """Spread count events over a window as 7 per cycle from its first cycle."""
    full, rest = divmod(count, 7)
    increments[first_cycle:first_cycle + full, core, event] = 7
    if rest:
        increments[first_cycle + full, core, event] = rest


@cocotb.test()
async def test_exact_saturation_edge(dut):
    """Windows worth 2^24 - 3 up to 2^24 + 1, on both sides of saturation."""
    epochs = 3
    cycles = epochs * EPOCH_CYCLES + 4
    coarse_weight = 15 << 7
    settings = [([15] * 7 + [1], [7] * 7 + [0])] * epochs
    increments = np.zeros((cycles, NUM_CORES, NUM_EVENTS), dtype=np.int64)
    for epoch in (1, 2):
        for core in range(NUM_CORES):
            target = SUM_MAX - epoch + core % 4
            coarse, fine = divmod(target, coarse_weight)
            first_cycle = (epoch - 1) * EPOCH_CYCLES + EPOCH_CYCLES - 32 + core
            for event in range(7):
                share = min(coarse, 7 * EPOCH_CYCLES)
                fill_window(increments, core, first_cycle, event, share)
                coarse -= share
            fill_window(increments, core, first_cycle, 7, fine)
    bench = Bench(dut)
    await bench.start()
    seen = await bench.run(increments, settings, [10] * epochs)
    due = expected_sums(increments, epoch_weights(settings))
    compare(dut, seen, due, cycles)
    check_register_file(dut, bench, increments, settings)
    values = {value for _, value in due.values()}
    assert {SUM_MAX - 2, SUM_MAX - 1, SUM_MAX} <= values, "edge sums not all reached"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-window: nothing in flight appears, and the short first window is exact."""
    rng = np.random.default_rng(SEED_RESET_TRAFFIC)
    bench = Bench(dut)
    await bench.start()
    settings = random_settings(rng, 3)
    first = random_increments(rng, 2 * EPOCH_CYCLES)
    reset_at = EPOCH_CYCLES + 300
    seen = await bench.run(first, settings, [100, 100], reset_at=reset_at)
    compare(dut, seen, expected_sums(first[:reset_at], epoch_weights(settings)), reset_at)
    check_register_file(dut, bench, first, settings)

    cycles = 3 * EPOCH_CYCLES + 4
    second = random_increments(rng, cycles)
    settings = random_settings(rng, 4)
    seen = await bench.run(second, settings, [200, 200, 200])
    compare(dut, seen, expected_sums(second, epoch_weights(settings)), cycles)
    check_register_file(dut, bench, second, settings)


@cocotb.test()
async def test_reset_over_stale_words(dut):
    """Resets in mid-window and with closing sums in flight, over words left at the ceiling."""
    rng = np.random.default_rng(SEED_STALE_WORDS)
    bench = Bench(dut)
    await bench.start()
    heavy = [([15] * 8, [7] * 8)] * 2
    busy = np.full((2 * EPOCH_CYCLES, NUM_CORES, NUM_EVENTS), 7)
    reset_at = EPOCH_CYCLES + 160
    seen = await bench.run(busy, heavy, [100], reset_at=reset_at)
    compare(dut, seen, expected_sums(busy[:reset_at], epoch_weights(heavy)), reset_at)
    check_register_file(dut, bench, busy, heavy)
    last_written = {port["write_addr"]: port["write_data"] for port in bench.trace}
    full = sum(1 for value in last_written.values() if value == SUM_MAX)
    assert full >= NUM_CORES - 4, f"only {full} words left at the ceiling"

    # A word read too early after reset would now push a light window to the ceiling
    light = random_settings(rng, 3)
    sparse = np.where(rng.random((3 * EPOCH_CYCLES, NUM_CORES, NUM_EVENTS)) < 0.05,
                      rng.integers(1, 4, (3 * EPOCH_CYCLES, NUM_CORES, NUM_EVENTS)), 0)
    reset_at = EPOCH_CYCLES + 1
    seen = await bench.run(sparse, light, [EPOCH_CYCLES - 1, 0], reset_at=reset_at, reset_len=1)
    due = expected_sums(sparse[:reset_at], epoch_weights(light))
    compare(dut, seen, due, reset_at)
    check_register_file(dut, bench, sparse, light)
    assert all(value < SUM_MAX for _, value in due.values()), "light windows reached the ceiling"

    # The reset in epoch cycle 1 cuts off the sums of cores 30 and 31
    cycles = EPOCH_CYCLES + 40
    seen = await bench.run(sparse[:cycles], light, [EPOCH_CYCLES - 1, 0])
    compare(dut, seen, expected_sums(sparse[:cycles], epoch_weights(light)), cycles)
    check_register_file(dut, bench, sparse[:cycles], light)


@cocotb.test()
async def test_saturated_words_restart(dut):
    """All 32 cores saturate at different visits, stay at the ceiling, then restart from zero."""
    rng = np.random.default_rng(SEED_SATURATED_WORDS)
    epochs = 4
    cycles = epochs * EPOCH_CYCLES + 8
    settings = [([15] * 8, [7] * 8)] * 2 + [([15] * 8, [3] * 8)] * 2
    increments = rng.integers(0, 2, (cycles, NUM_CORES, NUM_EVENTS))
    # Core c turns busy before visit c mod 5 + 1 of window 0, so the cores reach
    # the ceiling in different visits, and all of them stay busy through window 1
    for core in range(NUM_CORES):
        start = core + ROUND * (core % 5)
        increments[start:2 * EPOCH_CYCLES, core] = 7
    bench = Bench(dut)
    await bench.start()
    seen = await bench.run(increments, settings, [200] * epochs)
    due = expected_sums(increments, epoch_weights(settings))
    compare(dut, seen, due, cycles)
    check_register_file(dut, bench, increments, settings)
    for epoch, expect_full in ((0, True), (1, True), (2, False), (3, False)):
        closed = [value for cycle, (_, value) in due.items()
                  if (cycle - 3) // EPOCH_CYCLES == epoch]
        full = sum(1 for value in closed if value == SUM_MAX)
        assert len(closed) == NUM_CORES, f"window {epoch}: {len(closed)} sums"
        assert full == (NUM_CORES if expect_full else 0), f"window {epoch}: {full} saturated"
    partials = expected_partials(increments, epoch_weights(settings))
    visits_per_window = EPOCH_CYCLES // ROUND
    first_full = set()
    for core in range(NUM_CORES):
        window = partials[core:EPOCH_CYCLES:ROUND]
        first_full.add(int(np.argmax(window == SUM_MAX)))
        assert len(window) == visits_per_window and window[-1] == SUM_MAX, \
            f"core {core} below the ceiling"
    dut._log.info(f"window 0 reaches the ceiling in visits {sorted(first_full)}")
    assert len(first_full) >= 3, "the cores reach the ceiling in too few distinct visits"


@cocotb.test()
async def test_windows_across_commits(dut):
    """Weights that swing between heavy and light at every boundary, with busy boundaries."""
    rng = np.random.default_rng(SEED_COMMITS)
    epochs = 6
    cycles = epochs * EPOCH_CYCLES + 8
    settings = []
    for epoch in range(epochs):
        mantissa, shift = random_settings(rng, 1)[0]
        if epoch % 2:
            shift = [0] * NUM_EVENTS
        else:
            mantissa = [max(8, int(value)) for value in mantissa]
        settings.append((mantissa, shift))
    increments = random_increments(rng, cycles)
    # Busy around every boundary, where the closing visits of cores 29 to 31
    # and the first visits of the next windows fall
    for epoch in range(1, epochs + 1):
        boundary = epoch * EPOCH_CYCLES
        span = increments[boundary - 40:boundary + 40]
        span[:] = rng.integers(4, 8, span.shape)
    writes = [EPOCH_CYCLES - 1, 0, ROUND, EPOCH_CYCLES - ROUND, EPOCH_CYCLES - 1, 150]
    bench = Bench(dut)
    await bench.start()
    seen = await bench.run(increments, settings, writes)
    compare(dut, seen, expected_sums(increments, epoch_weights(settings)), cycles)
    check_register_file(dut, bench, increments, settings)
