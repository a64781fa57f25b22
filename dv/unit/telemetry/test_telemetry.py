# ============================================================================
# test_telemetry.py : energy counters, droop log and lost records
# ============================================================================

import math
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import telemetry_model as tm
from telemetry_model import CycleInputs, TelemetryModel

SEED_EPOCHS = 0x7E1E_0001
SEED_WRAP = 0x7E1E_0002
SEED_FIFO = 0x7E1E_0003
SEED_LOST = 0x7E1E_0004
SEED_TRAFFIC = 0x7E1E_0005
SEED_SPLIT = 0x7E1E_0006

CLOCK_PERIOD_PS = 3126
RESET_CYCLES = 3
CONVERTER_LATENCY = 2
EPOCH_CYCLES = 48

LNS_W = 17
LNS_ZERO = 1 << 16
LNS_SIGN = 1 << 15
LOG_MASK = (1 << 15) - 1
CLUSTER_SHIFT = 29


def antilog(word):
    """Fixed-point value with 16 fraction bits of an LNS word, as the converter returns it."""
    if word & LNS_ZERO:
        return 0
    log_value = word & LOG_MASK
    if log_value >= 1 << 14:
        log_value -= 1 << 15
    return min(int(round(math.pow(2.0, log_value / 1024.0) * 65536.0)), (1 << 32) - 1)


def record(cluster, timestamp, min_code):
    return (cluster << CLUSTER_SHIFT) | ((timestamp & 0x7FFFFF) << 6) | (min_code & 0x3F)


@dataclass
class Transfer:
    write: bool
    word: int
    wdata: int = 0
    start: int = -1
    data: int = None
    error: int = None


# ============================================================================
# Bench
# ============================================================================
class Bench:
    """Drives one cycle at a time and checks every output against the model.

    The bench stands in for the antilog converter: an accepted request is
    answered CONVERTER_LATENCY cycles later, and while the limit stage holds
    the converter its responses carry the limit source.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TelemetryModel()
        self.cycle = 0
        self.epoch_cycle = 0
        self.powers = [LNS_ZERO] * tm.NUM_CLUSTERS
        self.next_powers = None
        self.responses = {}
        self.queue = deque()
        self.active = None
        self.done = []
        self.errors = []
        self.busy_chance = 0.0
        self.busy_cycles = None
        self.epoch_cycles = EPOCH_CYCLES
        self.refused = 0
        self.epochs_running = True
        self.boundary_powers = []
        self.records = lambda bench: (0, 0, 0)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
        dut.rst_n.value = 0
        self.apply(CycleInputs(ready=0))
        for _ in range(RESET_CYCLES):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    def apply(self, inputs):
        dut = self.dut
        power_bus = 0
        for cluster, word in enumerate(self.powers):
            power_bus |= word << (LNS_W * cluster)
        dut.cluster_power_i.value = power_bus
        dut.epoch_last_i.value = inputs.epoch_last
        dut.alog_req_ready_i.value = inputs.ready
        dut.alog_rsp_valid_i.value = inputs.rsp_valid
        dut.alog_rsp_i.value = (inputs.rsp_src << 55) | ((inputs.rsp_tag & 0x3F) << 49) \
            | ((inputs.rsp_res & ((1 << 48) - 1)) << 1)
        dut.rec_valid_i.value = inputs.rec_valid
        dut.rec_i.value = inputs.rec
        dut.rec_lost_i.value = inputs.rec_lost
        dut.bus_setup_i.value = inputs.setup
        dut.bus_read_i.value = inputs.read
        dut.bus_write_i.value = inputs.write
        dut.bus_word_i.value = inputs.word
        dut.bus_wdata_i.value = inputs.wdata

    def bus_inputs(self, inputs):
        if self.active is None and self.queue and self.queue[0].start <= self.cycle:
            self.active = [self.queue.popleft(), "setup"]
        if self.active is None:
            inputs.word = self.rng.randrange(64)
            return
        transfer, phase = self.active
        inputs.word = transfer.word
        inputs.wdata = transfer.wdata
        if phase == "setup":
            inputs.setup = int(not transfer.write)
        else:
            inputs.read = int(not transfer.write)
            inputs.write = int(transfer.write)

    def cycle_inputs(self):
        inputs = CycleInputs()
        inputs.epoch_last = int(self.epochs_running and self.epoch_cycle == self.epoch_cycles - 1)
        if self.busy_cycles is not None:
            inputs.ready = int(self.epoch_cycle not in self.busy_cycles)
        else:
            inputs.ready = int(self.rng.random() >= self.busy_chance)
        if self.cycle in self.responses:
            inputs.rsp_valid = 1
            inputs.rsp_src, inputs.rsp_tag, inputs.rsp_res = self.responses.pop(self.cycle)
        inputs.rec_valid, inputs.rec, inputs.rec_lost = self.records(self)
        self.bus_inputs(inputs)
        return inputs

    # ------------------------------------------------------------------------
    # Cycle
    # ------------------------------------------------------------------------
    def check(self, name, got, expected):
        if got != expected and len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {name} 0x{got:X}, expected 0x{expected:X}")

    async def step(self):
        dut = self.dut
        inputs = self.cycle_inputs()
        self.apply(inputs)
        await ReadOnly()

        expected = self.model.outputs(inputs)
        valid = int(dut.alog_req_valid_o.value)
        request = int(dut.alog_req_o.value)
        self.check("request valid", valid, expected.req_valid)
        if valid and expected.req_valid:
            tag = (request >> 17) & 0x3F
            self.check("request tag", tag, expected.req_tag)
            self.check("request value", request & ((1 << LNS_W) - 1), self.powers[tag % 8])
            self.check("request source", request >> 23, tm.SRC_TELEMETRY)
        self.check("log level", int(dut.log_level_o.value), expected.log_level)
        self.check("log drop", int(dut.log_drop_o.value), expected.log_drop)

        if self.active is not None:
            transfer, phase = self.active
            if phase == "setup":
                transfer.data = int(dut.bus_rdata_o.value)
                self.check(f"read data of word {transfer.word}", transfer.data, expected.rdata)
                self.active[1] = "access"
            else:
                transfer.error = int(dut.bus_error_o.value)
                self.check(f"error of word {transfer.word}", transfer.error, expected.error)
                self.done.append(transfer)
                self.active = None

        # Converter stand-in
        response_cycle = self.cycle + CONVERTER_LATENCY
        if valid and inputs.ready:
            tag = (request >> 17) & 0x3F
            self.responses[response_cycle] = (tm.SRC_TELEMETRY, tag, antilog(request & 0x1FFFF))
        elif not inputs.ready:
            self.refused += valid
            self.responses[response_cycle] = (tm.SRC_LIMIT, self.rng.randrange(8),
                                              self.rng.getrandbits(32))

        self.model.step(inputs)
        await FallingEdge(dut.clk)
        self.cycle += 1
        if inputs.epoch_last:
            self.epoch_cycle = 0
            if self.next_powers is not None:
                self.powers = self.next_powers
                self.next_powers = None
            self.boundary_powers.append(list(self.powers))
        elif self.epochs_running:
            self.epoch_cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        while self.queue or self.active is not None:
            await self.step()

    # ------------------------------------------------------------------------
    # Register access
    # ------------------------------------------------------------------------
    def read(self, word, start=-1):
        transfer = Transfer(False, word, start=start)
        self.queue.append(transfer)
        return transfer

    def write(self, word, wdata=0, start=-1):
        transfer = Transfer(True, word, wdata, start=start)
        self.queue.append(transfer)
        return transfer

    async def read_now(self, word):
        transfer = self.read(word)
        await self.drain()
        return transfer.data

    async def energy(self, cluster):
        low = self.read(tm.energy_low_word(cluster))
        high = self.read(tm.energy_high_word(cluster))
        await self.drain()
        return (high.data << 32) | low.data

    def finish(self):
        assert not self.errors, "\n".join(self.errors)

    def random_powers(self):
        words = []
        for _ in range(tm.NUM_CLUSTERS):
            if self.rng.random() < 0.1:
                words.append(LNS_ZERO)
            else:
                words.append(self.rng.randrange(-4096, 16384) & LOG_MASK)
        return words


def deposit_energy(dut, cluster, value):
    """Load a counter of the simulation build, which has no such hook in the product.

    Call it only while the counter ring is in its reset position, where slot n
    holds cluster n. Even slots hold the complement of the counter.
    """
    stored = ~value & tm.ENERGY_MASK if cluster % 2 == 0 else value
    dut.g_counter[cluster].stored.value = stored


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_reset_values(dut):
    """Every telemetry register reads its reset value."""
    bench = Bench(dut, SEED_EPOCHS)
    await bench.start()
    expected = {word: 0 for word in range(16)}
    expected.update({tm.WORD_POP: 0, tm.WORD_COUNT: 0, tm.WORD_DROPS: 0, tm.WORD_LEVEL: 16})
    for word, value in expected.items():
        data = await bench.read_now(word)
        assert data == value, f"word {word} reads 0x{data:X} out of reset"
    bench.finish()


@cocotb.test()
async def test_energy_epochs(dut):
    """Counters add each epoch's antilog powers while the limit stage takes the converter."""
    bench = Bench(dut, SEED_EPOCHS)
    await bench.start()
    bench.busy_chance = 0.4
    for _ in range(8):
        bench.next_powers = bench.random_powers()
        while bench.next_powers is not None:
            await bench.step()
        for cluster in bench.rng.sample(range(tm.NUM_CLUSTERS), 3):
            bench.read(tm.energy_low_word(cluster))
            bench.read(tm.energy_high_word(cluster))
        await bench.run(EPOCH_CYCLES - 1)

    # Stop the epochs and let the last one finish before the final reads
    bench.epochs_running = False
    await bench.run(EPOCH_CYCLES)
    for cluster in range(tm.NUM_CLUSTERS):
        total = sum(antilog(powers[cluster]) for powers in bench.boundary_powers)
        value = await bench.energy(cluster)
        assert value == total, f"cluster {cluster}: energy 0x{value:016X}, expected 0x{total:016X}"
    bench.finish()


# Counters of clusters 0 and 1 at 1,000 and 10 with one counter unit each, so
# a response added to its neighbour's counter gives 1,001 instead of 11
SPLIT_START = [1000, 10, 0x0123_4567_89AB_CDEF, 0xFFFF_FFFF_0000_0007, 5, 0x8000_0000_0000_0000,
               0xFFFF_FFF0, 0x5555_5555_AAAA_AAAA]
SPLIT_UNIT_WORD = (-16 * 1024) & LOG_MASK
SPLIT_EPOCH_CYCLES = 96
SPLIT_BUSY_LAST = 10
SPLIT_READ_CYCLE = 24
SPLIT_EPOCHS_FREE = 3
SPLIT_EPOCHS_HELD = 12


@cocotb.test()
async def test_energy_split_requests(dut):
    """Every counter matches its sum in every epoch, back to back and with requests split."""
    bench = Bench(dut, SEED_SPLIT)
    bench.epoch_cycles = SPLIT_EPOCH_CYCLES
    bench.busy_cycles = set()
    await bench.start()
    await bench.run(2)
    for cluster, value in enumerate(SPLIT_START):
        deposit_energy(dut, cluster, value)
        bench.model.energy[cluster] = value

    powers = [SPLIT_UNIT_WORD, SPLIT_UNIT_WORD] + [bench.rng.randrange(-4096, 16384) & LOG_MASK
                                                   for _ in range(tm.NUM_CLUSTERS - 2)]
    held = 0
    for epoch in range(SPLIT_EPOCHS_FREE + SPLIT_EPOCHS_HELD):
        bench.next_powers = list(powers)
        while bench.next_powers is not None:
            await bench.step()

        # Ready low in some of cycles 0 to 10, as while the limit stage holds the converter
        if epoch >= SPLIT_EPOCHS_FREE:
            count = bench.rng.randrange(1, 5)
            bench.busy_cycles = set(bench.rng.sample(range(SPLIT_BUSY_LAST + 1), count))
            held += 1
        else:
            bench.busy_cycles = set()
        while bench.epoch_cycle < SPLIT_READ_CYCLE:
            await bench.step()
        bench.busy_cycles = set()

        for cluster in range(tm.NUM_CLUSTERS):
            total = SPLIT_START[cluster] + sum(antilog(words[cluster])
                                               for words in bench.boundary_powers)
            value = await bench.energy(cluster)
            if value != total & tm.ENERGY_MASK:
                bench.errors.append(f"epoch {epoch} cluster {cluster}: energy {value}, "
                                    f"expected {total & tm.ENERGY_MASK}")
        assert bench.epoch_cycle < SPLIT_EPOCH_CYCLES - 1, "counter reads ran into the next epoch"
    assert held == SPLIT_EPOCHS_HELD
    assert bench.refused >= SPLIT_EPOCHS_HELD, f"only {bench.refused} telemetry requests were refused"
    bench.finish()


@cocotb.test()
async def test_energy_wrap(dut):
    """A counter near 2^64 wraps, and a pair read across a carry is one value."""
    bench = Bench(dut, SEED_WRAP)
    await bench.start()
    await bench.run(2)

    starts = [(1 << 64) - 5, (1 << 64) - (1 << 20), (1 << 32) - 3, 0x1_FFFF_FFF0,
              (1 << 63) - 1, 0, (1 << 64) - 1, 0xFFFF_FFFF]
    for cluster, value in enumerate(starts):
        deposit_energy(dut, cluster, value)
        bench.model.energy[cluster] = value

    # Clusters add 1.0 W (65536) in the first epoch
    bench.next_powers = [0] * tm.NUM_CLUSTERS
    while bench.next_powers is not None:
        await bench.step()
    boundary = bench.cycle - 1

    # Setup of a low-word read of cluster 2 in the cycle whose edge carries it
    # into the high word: accepted in cycle 2 of the epoch, answered in cycle
    # 4 and written on the edge that ends cycle 5
    update_cycle = boundary + 1 + 2 + CONVERTER_LATENCY + 1
    low = bench.read(tm.energy_low_word(2), start=update_cycle)
    high = bench.read(tm.energy_high_word(2))
    bench.epochs_running = False
    await bench.run(EPOCH_CYCLES)
    assert low.data == (starts[2] & 0xFFFF_FFFF), f"low word 0x{low.data:08X} before the carry"
    assert high.data == starts[2] >> 32, f"high word 0x{high.data:08X} of the same value"

    for cluster, value in enumerate(starts):
        expected = (value + 65536) & tm.ENERGY_MASK
        got = await bench.energy(cluster)
        assert got == expected, f"cluster {cluster}: 0x{got:016X}, expected 0x{expected:016X}"
    bench.finish()


@cocotb.test()
async def test_log_fifo(dut):
    """Pop and record write in one cycle when empty, partly full and full."""
    bench = Bench(dut, SEED_FIFO)
    await bench.start()
    pending = deque()
    bench.records = lambda b: pending.popleft() if pending else (0, 0, 0)

    # Empty: a record written in the setup phase is not popped
    start = bench.cycle + 1
    pending.extend([(0, 0, 0), (1, record(3, 100, 7), 0)])
    pop = bench.read(tm.WORD_POP, start=start)
    await bench.drain()
    assert pop.data == 0 and pop.error == 0, "pop of an empty log returns 0"
    assert await bench.read_now(tm.WORD_COUNT) == 1, "the record is kept"

    # Empty in setup, record written in the access phase
    assert await bench.read_now(tm.WORD_POP) == record(3, 100, 7)
    start = bench.cycle + 1
    pending.extend([(0, 0, 0), (0, 0, 0), (1, record(4, 200, 9), 0)])
    pop = bench.read(tm.WORD_POP, start=start)
    await bench.drain()
    assert pop.data == 0
    assert await bench.read_now(tm.WORD_COUNT) == 1

    # Partly full: pop and write in the access cycle
    entries = [record(cluster % 8, 1000 + cluster, cluster) for cluster in range(5)]
    pending.extend((1, entry, 0) for entry in entries)
    await bench.run(6)
    start = bench.cycle + 1
    pending.extend([(0, 0, 0), (0, 0, 0), (1, record(7, 77, 1), 0)])
    pop = bench.read(tm.WORD_POP, start=start)
    await bench.drain()
    assert pop.data == record(4, 200, 9), "oldest entry returned"
    assert await bench.read_now(tm.WORD_COUNT) == 6, "count unchanged by pop and write"

    # Full: one record dropped, then pop and write meet with nothing dropped
    pending.extend((1, record(5, 3000 + index, 2), 0) for index in range(26))
    await bench.run(27)
    assert await bench.read_now(tm.WORD_COUNT) == 32
    pending.append((1, record(6, 6666, 6), 0))
    await bench.run(2)
    assert await bench.read_now(tm.WORD_DROPS) == 1, "record to a full log is counted"
    start = bench.cycle + 1
    pending.extend([(0, 0, 0), (0, 0, 0), (1, record(2, 4242, 4), 0)])
    pop = bench.read(tm.WORD_POP, start=start)
    await bench.drain()
    assert pop.data == entries[0]
    assert await bench.read_now(tm.WORD_COUNT) == 32
    assert await bench.read_now(tm.WORD_DROPS) == 1, "nothing dropped with the pop"

    # Drain in order
    expected = list(bench.model.log)
    popped = [await bench.read_now(tm.WORD_POP) for _ in range(32)]
    assert popped == expected
    assert popped[-1] == record(2, 4242, 4)
    assert await bench.read_now(tm.WORD_COUNT) == 0
    assert await bench.read_now(tm.WORD_POP) == 0

    # A write to the pop register is refused and removes nothing
    pending.append((1, record(1, 1, 1), 0))
    await bench.run(2)
    write = bench.write(tm.WORD_POP, 0)
    await bench.drain()
    assert write.error == 1
    assert await bench.read_now(tm.WORD_COUNT) == 1
    bench.finish()


@cocotb.test()
async def test_lost_records(dut):
    """Aggregator losses and full-log drops add up, saturate and survive a clear."""
    bench = Bench(dut, SEED_LOST)
    await bench.start()
    pending = deque()
    bench.records = lambda b: pending.popleft() if pending else (0, 0, 0)

    # Aggregator losses of up to eight in a cycle
    losses = [bench.rng.randrange(9) for _ in range(40)]
    pending.extend((bench.rng.randrange(2), bench.rng.getrandbits(32), lost) for lost in losses)
    await bench.run(45)
    kept = await bench.read_now(tm.WORD_COUNT)
    drops = await bench.read_now(tm.WORD_DROPS)
    assert drops == sum(losses), f"drops {drops}, lost {sum(losses)}"
    assert kept == len(bench.model.log)

    # Fill the log, then a dropped record and aggregator losses in one cycle
    pending.extend((1, index, 0) for index in range(32 - kept))
    await bench.run(40 - kept)
    pending.append((1, 0xDEAD_BEEF, 3))
    await bench.run(2)
    assert await bench.read_now(tm.WORD_DROPS) == sum(losses) + 4

    # A clear in a cycle with losses keeps the cycle's losses
    clear = bench.write(tm.WORD_DROPS, 0x1234)
    pending.extend([(0, 0, 0), (1, 0x5555_0000, 5)])
    await bench.drain()
    assert clear.error == 0
    assert await bench.read_now(tm.WORD_DROPS) == 6

    # Saturation at 0xFFFF
    pending.extend((0, 0, 15) for _ in range(4400))
    await bench.run(4410)
    assert await bench.read_now(tm.WORD_DROPS) == 0xFFFF
    pending.extend((0, 0, 8) for _ in range(4))
    await bench.run(6)
    assert await bench.read_now(tm.WORD_DROPS) == 0xFFFF
    bench.write(tm.WORD_DROPS, 0)
    await bench.drain()
    assert await bench.read_now(tm.WORD_DROPS) == 0
    bench.finish()


@cocotb.test()
async def test_level_and_errors(dut):
    """Log level source, level writes and refused accesses."""
    bench = Bench(dut, SEED_FIFO)
    await bench.start()
    pending = deque()
    bench.records = lambda b: pending.popleft() if pending else (0, 0, 0)

    # Level 16 out of reset, then 3, then 0 which disables the source
    pending.extend((1, index, 0) for index in range(16))
    await bench.run(18)
    assert int(dut.log_level_o.value) == 1
    bench.write(tm.WORD_LEVEL, 0xFFFF_FFC3)
    await bench.drain()
    assert await bench.read_now(tm.WORD_LEVEL) == 3
    bench.write(tm.WORD_LEVEL, 0)
    await bench.run(8)
    assert int(dut.log_level_o.value) == 0
    bench.write(tm.WORD_LEVEL, 33)
    pending.extend((1, index, 0) for index in range(20))
    await bench.run(30)

    # Undefined words and writes of read-only words
    for word in range(20, 64):
        transfer = bench.read(word)
        await bench.drain()
        assert transfer.error == 1 and transfer.data == 0, f"read of word {word}"
    for word in list(range(18)) + list(range(20, 64, 7)):
        transfer = bench.write(word, 0xFFFF_FFFF)
        await bench.drain()
        assert transfer.error == 1, f"write of word {word}"
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Records, losses, pops, counter reads and converter contention at random."""
    bench = Bench(dut, SEED_TRAFFIC)
    await bench.start()
    bench.busy_chance = 0.3
    rng = bench.rng

    def records(b):
        valid = int(rng.random() < 0.35)
        lost = rng.choice([0] * 12 + [1, 2, 8])
        return valid, rng.getrandbits(32), lost

    bench.records = records
    words = [tm.WORD_POP] * 6 + [tm.WORD_COUNT, tm.WORD_DROPS, tm.WORD_LEVEL] + list(range(16))
    for _ in range(3000):
        if not bench.queue and rng.random() < 0.5:
            choice = rng.random()
            if choice < 0.05:
                bench.write(tm.WORD_DROPS, 0)
            elif choice < 0.08:
                bench.write(tm.WORD_LEVEL, rng.randrange(40))
            elif choice < 0.1:
                bench.read(rng.randrange(20, 64))
            else:
                bench.read(rng.choice(words))
        if bench.epoch_cycle == EPOCH_CYCLES - 2:
            bench.next_powers = bench.random_powers()
        await bench.step()
    await bench.drain()
    bench.finish()
