# ============================================================================
# test_ram.py : register file wrapper model against its Python model
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from ram_model import RamModel

SEED_TRAFFIC = 0x4A11_0001
SEED_MASKS = 0x4A11_0002

CLOCK_PERIOD_PS = 3126
TRAFFIC_CYCLES = 6000


# The array keeps its contents from test to test, and so does the model
shared_model = {}


def four_state():
    """Icarus keeps X, Verilator gives every X bit a random 0 or 1."""
    return "icarus" in cocotb.SIM_NAME.lower()


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.width = len(dut.write_data_i)
        self.depth = 1 << len(dut.write_addr_i)
        self.rng = random.Random(seed)
        if "model" not in shared_model:
            shared_model["model"] = RamModel(self.width, self.depth)
        self.model = shared_model["model"]
        self.cycle = 0
        self.checked_bits = 0
        self.unknown_bits = 0
        self.errors = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
        await self.step()

    def drive(self, write_en, write_addr, write_mask, write_data, read_en, read_addr):
        dut = self.dut
        dut.write_en_i.value = write_en
        dut.write_addr_i.value = write_addr
        dut.write_mask_i.value = write_mask
        dut.write_data_i.value = write_data
        dut.read_en_i.value = read_en
        dut.read_addr_i.value = read_addr

    def check(self):
        """Known bits must match, and under Icarus every unknown bit must read X."""
        text = str(self.dut.read_data_o.value)
        value, known = self.model.read_data()
        for bit in range(self.width):
            seen = text[self.width - 1 - bit]
            if known >> bit & 1:
                expected = "1" if value >> bit & 1 else "0"
                self.checked_bits += 1
            elif four_state():
                expected = "x"
                self.unknown_bits += 1
            else:
                continue
            if seen.lower() != expected and len(self.errors) < 20:
                self.errors.append(f"cycle {self.cycle}: read_data_o[{bit}] {seen}, expected {expected}")

    async def step(self, write_en=0, write_addr=0, write_mask=0, write_data=0, read_en=0, read_addr=0):
        self.drive(write_en, write_addr, write_mask, write_data, read_en, read_addr)
        await ReadOnly()
        self.check()
        self.model.step(write_en, write_addr, write_mask, write_data, read_en, read_addr)
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    def finish(self):
        assert not self.errors, "\n".join(self.errors)


@cocotb.test()
async def test_registered_read(dut):
    """Read data follows the read by one cycle, for that cycle only, and is X before any write."""
    bench = Bench(dut, SEED_TRAFFIC)
    await bench.start()
    full = (1 << bench.width) - 1
    word = bench.depth - 1
    assert bench.model.written[word] == 0, "the test needs a word never written"
    await bench.step(read_en=1, read_addr=word)
    await bench.step(write_en=1, write_addr=word, write_mask=full, write_data=0x1234_5678 & full)
    await bench.step(read_en=1, read_addr=word)
    value, known = bench.model.read_data()
    assert known == full and value == 0x1234_5678 & full
    assert int(dut.read_data_o.value) == value, "word not registered one cycle after its read"
    await bench.step()
    await bench.step(read_en=1, read_addr=word)
    await bench.step(read_en=1, read_addr=word)
    assert int(dut.read_data_o.value) == value
    await bench.step()
    bench.finish()
    if four_state():
        assert bench.unknown_bits >= 3 * bench.width, "X cycles not checked"


@cocotb.test()
async def test_masked_writes(dut):
    """Bits outside every write mask stay X, written bits keep their last value."""
    bench = Bench(dut, SEED_MASKS)
    await bench.start()
    rng = bench.rng
    for word in range(bench.depth):
        for _ in range(rng.randrange(4)):
            await bench.step(write_en=1, write_addr=word, write_mask=rng.getrandbits(bench.width),
                             write_data=rng.getrandbits(bench.width))
    for word in range(bench.depth):
        await bench.step(read_en=1, read_addr=word)
    await bench.step()
    assert any(known != (1 << bench.width) - 1 for known in bench.model.written)
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random masked writes and reads, never of the word written in the same cycle."""
    bench = Bench(dut, SEED_TRAFFIC)
    await bench.start()
    rng = bench.rng
    for _ in range(TRAFFIC_CYCLES):
        write_en = int(rng.random() < 0.5)
        write_addr = rng.randrange(bench.depth)
        mask = rng.choice([(1 << bench.width) - 1, rng.getrandbits(bench.width), 0])
        read_en = int(rng.random() < 0.7)
        read_addr = rng.randrange(bench.depth)
        if write_en and read_en and read_addr == write_addr:
            read_addr = (read_addr + 1) % bench.depth
        await bench.step(write_en, write_addr, mask, rng.getrandbits(bench.width), read_en, read_addr)
    bench.finish()
    assert bench.checked_bits > TRAFFIC_CYCLES * bench.width // 4
