# ============================================================================
# test_activity.py : activity windows, weights and saturation
# ============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from activity_model import (EPOCH_CYCLES, NUM_CORES, NUM_EVENTS, SUM_MAX, expected_sums,
                            weights_of)

CLOCK_PERIOD_PS = 3126

SEED_RANDOM_WINDOWS = 0x5EED_AC01
SEED_WEIGHT_EXTREMES = 0x5EED_AC02
SEED_RESET_TRAFFIC = 0x5EED_AC03
SEED_SATURATION = 0x5EED_AC04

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


class Bench:
    def __init__(self, dut):
        self.dut = dut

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
        stop = len(ports) if reset_at is None else reset_at
        for cycle in range(stop):
            if cycle > 0:
                await FallingEdge(dut.clk)
            epoch, epoch_cycle = divmod(cycle, EPOCH_CYCLES)
            assert int(dut.epoch_cycle_o.value) == epoch_cycle, "epoch counter out of step"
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

    cycles = 3 * EPOCH_CYCLES + 4
    second = random_increments(rng, cycles)
    settings = random_settings(rng, 4)
    seen = await bench.run(second, settings, [200, 200, 200])
    compare(dut, seen, expected_sums(second, epoch_weights(settings)), cycles)
