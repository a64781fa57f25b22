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
SEED_POP_MEETS = 0x7E1E_0007
SEED_REFILL = 0x7E1E_0008
SEED_UPDATE_CYCLES = 0x7E1E_0009
SEED_LOG_SOAK = 0x7E1E_000A
SEED_READ_STREAM = 0x7E1E_000B

CLOCK_PERIOD_PS = 3126
RESET_CYCLES = 3
CONVERTER_LATENCY = 2
EPOCH_CYCLES = 48
REQUEST_PERIOD = 3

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


def low_write_cycle(cluster):
    """Epoch cycle whose edge writes the low half of a counter, with the port and converter free."""
    return REQUEST_PERIOD * cluster + CONVERTER_LATENCY + 1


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
        self.counter_writes = []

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
        self.check("late read data", int(dut.bus_late_rdata_o.value), expected.late_rdata)
        if int(dut.u_energy_ram.write_en_i.value):
            self.counter_writes.append((len(self.boundary_powers), self.epoch_cycle,
                                        int(dut.u_energy_ram.write_addr_i.value)))
        self.check("log level", int(dut.log_level_o.value), expected.log_level)
        self.check("log drop", int(dut.log_drop_o.value), expected.log_drop)

        if self.active is not None:
            transfer, phase = self.active
            if phase == "setup":
                transfer.data = int(dut.bus_rdata_o.value)
                self.check(f"read data of word {transfer.word}", transfer.data, expected.rdata)
                self.active[1] = "access"
            else:
                # Counter words are given in the access phase
                if not transfer.write and transfer.word < 16:
                    transfer.data = int(dut.bus_late_rdata_o.value)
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


def deposit_energy(dut, values):
    """Load every counter of the simulation build, which has no such hook in the product.

    Both half-words go into the register file model with every bit marked
    written, and all written flags of the unit are set in one deposit.
    """
    ram = dut.u_energy_ram
    for cluster, value in enumerate(values):
        for half, word in enumerate((value & tm.WORD_MASK, value >> 32)):
            ram.storage[2 * cluster + half].value = word
            ram.written[2 * cluster + half].value = tm.WORD_MASK
    dut.written.value = (1 << (2 * len(values))) - 1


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
    deposit_energy(dut, SPLIT_START)
    for cluster, value in enumerate(SPLIT_START):
        bench.model.set_energy(cluster, value)

    powers = [SPLIT_UNIT_WORD, SPLIT_UNIT_WORD] + [bench.rng.randrange(-4096, 16384) & LOG_MASK
                                                   for _ in range(tm.NUM_CLUSTERS - 2)]
    held = 0
    for epoch in range(SPLIT_EPOCHS_FREE + SPLIT_EPOCHS_HELD):
        bench.next_powers = list(powers)
        while bench.next_powers is not None:
            await bench.step()

        # Ready low in some of cycles 0 to 10, as while the limit stage holds the converter
        # One busy cycle falls on a request cycle of the undisturbed schedule
        if epoch >= SPLIT_EPOCHS_FREE:
            count = bench.rng.randrange(1, 5)
            bench.busy_cycles = set(bench.rng.sample(range(SPLIT_BUSY_LAST + 1), count))
            bench.busy_cycles.add(REQUEST_PERIOD * bench.rng.randrange(SPLIT_BUSY_LAST // REQUEST_PERIOD + 1))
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
    deposit_energy(dut, starts)
    for cluster, value in enumerate(starts):
        bench.model.set_energy(cluster, value)

    # Clusters add 1.0 W (65536) in the first epoch
    bench.next_powers = [0] * tm.NUM_CLUSTERS
    while bench.next_powers is not None:
        await bench.step()
    boundary = bench.cycle - 1

    # Setup of a low-word read of cluster 2 in the cycle whose edge would write
    # its low half and carry into the high half: accepted in cycle 6 of the
    # epoch, answered in cycle 8 and written on the edge that ends cycle 9.
    # The read takes the port, so the update waits a cycle.
    update_cycle = boundary + 1 + low_write_cycle(2)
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


# ============================================================================
# Droop log head register and register file
# ============================================================================
def scheduled_records(schedule):
    """Records by absolute cycle, for placing a record against a pop phase."""
    return lambda bench: schedule.pop(bench.cycle, (0, 0, 0))


async def fill_log(bench, schedule, count, tag):
    """Write count records, one per cycle, and wait until they are counted."""
    first = bench.cycle
    entries = [record(index % 8, (tag << 8) + index, index) for index in range(count)]
    for index, entry in enumerate(entries):
        schedule[first + index] = (1, entry, 0)
    await bench.run(count + 1)
    return entries


async def empty_log(bench):
    while await bench.read_now(tm.WORD_COUNT):
        await bench.read_now(tm.WORD_POP)


@cocotb.test()
async def test_pop_meets_record(dut):
    """A pop meets a record write on an empty log, on a log of one entry and on a full log."""
    bench = Bench(dut, SEED_POP_MEETS)
    await bench.start()
    schedule = {}
    bench.records = scheduled_records(schedule)
    cases = 0
    for fill in (0, 1, 2, tm.LOG_DEPTH):
        for phase in ("setup", "access"):
            await empty_log(bench)
            entries = await fill_log(bench, schedule, fill, cases)
            drops_before = await bench.read_now(tm.WORD_DROPS)
            start = bench.cycle + 1
            fresh = record(7, 0x7FFFFF - cases, 0x3F)
            schedule[start if phase == "setup" else start + 1] = (1, fresh, 0)
            pop = bench.read(tm.WORD_POP, start=start)
            await bench.drain()

            # Outcomes of the collision table
            expected_pop = entries[0] if entries else 0
            full_in_setup = fill == tm.LOG_DEPTH and phase == "setup"
            kept = entries[1:] + ([] if full_in_setup else [fresh])
            if not entries:
                kept = [fresh]
            assert pop.data == expected_pop, \
                f"fill {fill}, record in {phase}: pop 0x{pop.data:08X}, expected 0x{expected_pop:08X}"
            drops = await bench.read_now(tm.WORD_DROPS)
            assert drops == drops_before + int(full_in_setup), f"fill {fill}, {phase}: drops {drops}"
            popped = [await bench.read_now(tm.WORD_POP) for _ in range(len(kept))]
            assert popped == kept, f"fill {fill}, record in {phase}: log {popped}, expected {kept}"
            assert await bench.read_now(tm.WORD_COUNT) == 0
            cases += 1
    assert cases == 8
    bench.finish()


REFILL_FILLS = (2, 3, 5, tm.LOG_DEPTH)
REFILL_GAPS = (0, 1, 2, 3)
REFILL_RECORD_OFFSETS = (None, 0, 1, 2, 3, 4)
REFILL_SETTLE = 6


@cocotb.test()
async def test_pop_refill_phases(dut):
    """A second pop in every phase relation with the refill of the head after a first pop.

    The first pop has its setup phase in cycle s and its access phase in s + 1,
    which issues the refill read. The second pop starts gap cycles after the
    first ends, so gap 0 puts its setup phase in the refill cycle. A record
    arrives at s + offset, or not at all.
    """
    bench = Bench(dut, SEED_REFILL)
    await bench.start()
    schedule = {}
    bench.records = scheduled_records(schedule)
    cases = 0
    for fill in REFILL_FILLS:
        for gap in REFILL_GAPS:
            for offset in REFILL_RECORD_OFFSETS:
                await empty_log(bench)
                entries = await fill_log(bench, schedule, fill, cases)
                start = bench.cycle + 1
                fresh = record(cases % 8, cases, 0x15)
                if offset is not None:
                    schedule[start + offset] = (1, fresh, 0)
                first = bench.read(tm.WORD_POP, start=start)
                second = bench.read(tm.WORD_POP, start=start + 2 + gap)
                await bench.drain()
                await bench.run(REFILL_SETTLE)
                assert (first.data, second.data) == (entries[0], entries[1]), \
                    f"fill {fill}, gap {gap}, record at {offset}: pops " \
                    f"0x{first.data:08X} 0x{second.data:08X}"
                # A record in the setup phase of the first pop meets a full log
                dropped = fill == tm.LOG_DEPTH and offset == 0
                rest = entries[2:] + ([fresh] if offset is not None and not dropped else [])
                popped = [await bench.read_now(tm.WORD_POP) for _ in range(len(rest))]
                assert popped == rest, f"fill {fill}, gap {gap}, record at {offset}: rest of log"
                cases += 1
    assert cases == len(REFILL_FILLS) * len(REFILL_GAPS) * len(REFILL_RECORD_OFFSETS)
    bench.finish()


@cocotb.test()
async def test_log_soak(dut):
    """Long random record and pop traffic near empty and near full, against the model."""
    bench = Bench(dut, SEED_LOG_SOAK)
    await bench.start()
    rng = bench.rng
    state = {"record_chance": 0.5}

    def records(b):
        valid = int(rng.random() < state["record_chance"])
        return valid, rng.getrandbits(32), rng.choice([0] * 20 + [1])

    bench.records = records
    pops = 0
    levels = set()
    for cycle in range(24000):
        # Phases that hold the log near empty, in the middle and near full
        if cycle % 2000 == 0:
            state["record_chance"] = rng.choice([0.1, 0.3, 0.5, 0.7, 0.95])
        if not bench.queue and bench.active is None and rng.random() < 0.8:
            choice = rng.random()
            if choice < 0.75:
                bench.read(tm.WORD_POP)
                pops += 1
            elif choice < 0.85:
                bench.read(tm.WORD_COUNT)
            elif choice < 0.95:
                bench.read(rng.randrange(16))
            else:
                bench.write(tm.WORD_DROPS, 0)
        await bench.step()
        levels.add(len(bench.model.log))
    await bench.drain()
    assert pops > 6000, f"only {pops} pops"
    assert levels == set(range(tm.LOG_DEPTH + 1)), f"log levels not reached: {set(range(33)) - levels}"
    bench.finish()


# ============================================================================
# Counter register file
# ============================================================================
def counter_value(start, power, epochs):
    return (start + epochs * antilog(power)) & tm.ENERGY_MASK


async def first_boundary(bench, powers):
    bench.next_powers = list(powers)
    while bench.next_powers is not None:
        await bench.step()
    return bench.cycle


@cocotb.test()
async def test_energy_reads_from_reset(dut):
    """Low-word reads in the first cycle out of reset and right after the first update give 0 and P."""
    bench = Bench(dut, SEED_UPDATE_CYCLES)
    await bench.start()

    # Setup phase in the first cycle out of reset, before any half-word is written
    low = bench.read(tm.energy_low_word(3), start=0)
    high = bench.read(tm.energy_high_word(3))
    await bench.drain()
    assert low.start == 0 and low.data == 0 and high.data == 0, \
        f"counter 3 read 0x{high.data:08X}_{low.data:08X} out of reset"
    for cluster in range(tm.NUM_CLUSTERS):
        assert await bench.energy(cluster) == 0, f"counter {cluster} not 0 out of reset"

    # First update: every low word read in the first cycle that shows it
    powers = [(1024 * (cluster - 3)) & LOG_MASK for cluster in range(tm.NUM_CLUSTERS)]
    epoch_start = await first_boundary(bench, powers)
    for cluster in range(tm.NUM_CLUSTERS):
        setup = epoch_start + low_write_cycle(cluster) + 1
        low = bench.read(tm.energy_low_word(cluster), start=setup)
        high = bench.read(tm.energy_high_word(cluster), start=setup + 2)
        while bench.queue or bench.active is not None:
            await bench.step()
        assert low.start == setup
        value = (high.data << 32) | low.data
        assert value == antilog(powers[cluster]), \
            f"counter {cluster} read {value} after its first update, expected {antilog(powers[cluster])}"
        # Each read delays the updates that follow, so the next read goes one cycle later
        epoch_start += 1
    bench.finish()


UPDATE_START = 0x0000_0007_FFFF_8000
UPDATE_POWER = 0
UPDATE_SWEEP = range(-3, 4)
UPDATE_CLUSTERS = (0, 5, 7)


@cocotb.test()
async def test_energy_read_in_update_cycles(dut):
    """A low-then-high pair read with its low-word setup in each cycle around an update with a carry.

    The undisturbed update writes the low half on the edge that ends cycle L
    and the high half on the next edge. A low-word read set up in cycle L or
    earlier returns the value before the update, because a read in cycle L
    takes the port and moves the update a cycle later. A read set up in
    cycle L + 1 or later returns the new value. The high-word read follows
    back to back, or a few cycles later.
    """
    bench = Bench(dut, SEED_UPDATE_CYCLES)
    await bench.start()
    await bench.run(2)

    def restart_counters():
        deposit_energy(dut, [UPDATE_START] * tm.NUM_CLUSTERS)
        for index in range(tm.NUM_CLUSTERS):
            bench.model.set_energy(index, UPDATE_START)

    restart_counters()
    epochs = 0
    checked = 0
    for cluster in UPDATE_CLUSTERS:
        for offset in UPDATE_SWEEP:
            for high_gap in (0, 4):
                epoch_start = await first_boundary(bench, [UPDATE_POWER] * tm.NUM_CLUSTERS)
                epochs += 1
                update = low_write_cycle(cluster)
                setup = epoch_start + update + offset
                low = bench.read(tm.energy_low_word(cluster), start=setup)
                high = bench.read(tm.energy_high_word(cluster), start=setup + 2 + high_gap)
                while bench.queue or bench.active is not None:
                    await bench.step()
                assert low.start == setup
                before = UPDATE_START
                after = counter_value(UPDATE_START, UPDATE_POWER, 1)
                assert before >> 32 != after >> 32, "the update does not carry"
                expected = before if offset <= 0 else after
                value = (high.data << 32) | low.data
                assert value == expected, \
                    f"counter {cluster}, low-word setup in cycle {update + offset} of the epoch " \
                    f"(update in {update}), high {high_gap} later: 0x{value:016X}, " \
                    f"expected 0x{expected:016X}"
                checked += 1

                # The read in cycle L moves the low-half write to L + 1 and the high half to L + 2
                await bench.run(3)
                writes = [(cycle, address) for epoch, cycle, address in bench.counter_writes
                          if epoch == epochs and address // 2 == cluster]
                if offset == 0:
                    assert writes == [(update + 1, 2 * cluster), (update + 2, 2 * cluster + 1)], \
                        f"counter {cluster}, read in {update}: writes {writes}"
                elif offset > 0:
                    assert writes == [(update, 2 * cluster), (update + 1, 2 * cluster + 1)], \
                        f"counter {cluster}, read in {update + offset}: writes {writes}"
                while bench.epoch_cycle < EPOCH_CYCLES - 2:
                    await bench.step()
                restart_counters()
    assert checked == len(UPDATE_CLUSTERS) * len(UPDATE_SWEEP) * 2
    bench.finish()


STREAM_EPOCHS = 6
STREAM_LATEST = 4 * (tm.NUM_CLUSTERS - 1) + 5


@cocotb.test()
async def test_energy_read_stream(dut):
    """Back-to-back low-word reads through the updates delay them to at most cycle 4 n + 5."""
    bench = Bench(dut, SEED_READ_STREAM)
    await bench.start()
    for epoch in range(STREAM_EPOCHS):
        bench.next_powers = bench.random_powers()
        while bench.next_powers is not None:
            await bench.step()

        # Low-word reads back to back from cycle 0 to 40, set up on even or odd cycles
        if epoch % 2:
            await bench.step()
        while bench.epoch_cycle < 40:
            if not bench.queue and bench.active is None:
                bench.read(tm.energy_low_word(bench.rng.randrange(tm.NUM_CLUSTERS)), start=bench.cycle)
            await bench.step()
        await bench.drain()
        writes = [(cycle, address) for index, cycle, address in bench.counter_writes
                  if index == len(bench.boundary_powers)]
        lows = [cycle for cycle, address in writes if address % 2 == 0]
        assert len(lows) == tm.NUM_CLUSTERS, f"epoch {epoch}: low writes {writes}"
        for cluster, cycle in enumerate(lows):
            assert low_write_cycle(cluster) <= cycle <= 4 * cluster + 5, \
                f"epoch {epoch}: low half of counter {cluster} written in cycle {cycle}"
        while bench.epoch_cycle < EPOCH_CYCLES - 2:
            await bench.step()
    bench.finish()
