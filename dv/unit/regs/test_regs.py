# ============================================================================
# test_regs.py : register block and APB slave unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

import regs_model as model
from regs_model import BY_NAME, regmap

SEED_READBACK = 0x5EED_0A01
SEED_STATUS = 0x5EED_0A02
SEED_COMMIT = 0x5EED_0A03
SEED_BANKS = 0x5EED_0A04

EPOCH_CYCLES = 320

# Word numbers of the settings files
PSET_LOG_C = 0
PSET_LEAK_A = 1
LSET_LIMIT = 0
LSET_GAIN = 7
LSET_WEIGHT = 8
CLOCK_NS = 10

SET_PORTS = ("power", "limit")

STATUS_PORTS = ("margin_status", "droop_status", "thermal_status", "power_status", "limit_status",
                "dvfs_status", "lns_status", "log_level", "log_drop")

CODE_OFFSETS = tuple(BY_NAME["DVFS_CORE_VCODE"].offsets())


# ============================================================================
# DVFS engine side
# ============================================================================
class Engine:
    """The DVFS engine's side of the trim file and the core-code copy.

    In every cycle it names the cluster whose trims it takes in the next
    cycle, and the cluster whose pins load on the edge that ends the cycle,
    both in turn. It records the trims it takes, and checks every APB read of
    DVFS_CORE_VCODE against the codes the pins held in the setup phase.
    """

    def __init__(self, dut):
        self.dut = dut
        self.pins = model.CorePins()
        self.targets = list(self.pins.codes)
        self.count = 0
        self.trim_phase = 0
        self.code_phase = 0
        self.named = None
        self.seen = [None] * model.NUM_CLUSTERS
        self.trim_reads = 0
        self.code_reads = 0

    def trim_cluster(self, count):
        return (count + self.trim_phase) % model.NUM_CLUSTERS

    def code_cluster(self, count):
        return (count + self.code_phase) % model.NUM_CLUSTERS

    def set_codes(self, cluster, codes):
        """Codes that the pins of the cluster load from its next load on."""
        self.targets[model.CORES_PER_CLUSTER * cluster:model.CORES_PER_CLUSTER * (cluster + 1)] = \
            list(codes)

    def drive(self):
        dut = self.dut
        dut.trim_cluster.value = self.trim_cluster(self.count)
        cluster = self.code_cluster(self.count)
        codes = self.targets[model.CORES_PER_CLUSTER * cluster:model.CORES_PER_CLUSTER * (cluster + 1)]
        dut.code_cluster.value = cluster
        dut.code_payload.value = sum(code << (model.VCODE_BITS * i) for i, code in enumerate(codes))
        return cluster, codes

    async def run(self):
        dut = self.dut
        load = None
        last_words = None
        last_enable = 1
        self.drive()
        while True:
            await FallingEdge(dut.clk)
            in_reset = not int(dut.rst_n.value)

            # Loads of the edge that ended the last cycle, or the reset state
            if in_reset:
                self.pins.assert_reset()
            elif load is not None:
                self.pins.load(*load)

            # Trims of the cluster named in the last cycle
            if self.named is not None and not in_reset:
                self.seen[self.named] = model.unpack_cluster_trims(int(dut.trim.value))
                self.trim_reads += 1

            self.count += 1
            self.named = None if in_reset else self.trim_cluster(self.count)
            load = self.drive()
            if in_reset:
                load = None

            # A read's data is the pins' codes in its setup phase, the cycle
            # before its first access cycle
            await ReadOnly()
            access = int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value)
            if (access and not last_enable and not int(dut.pwrite.value) and last_words is not None
                    and not in_reset and int(dut.paddr.value) in CODE_OFFSETS):
                offset = int(dut.paddr.value)
                expected = last_words[CODE_OFFSETS.index(offset)]
                data = int(dut.prdata.value)
                assert data == expected, \
                    f"0x{offset:03X} read in epoch cycle {int(dut.epoch_cycle.value)} gives " \
                    f"0x{data:08X}, pins 0x{expected:08X} in the setup phase"
                self.code_reads += 1
            last_enable = int(dut.penable.value)
            last_words = None if in_reset else [self.pins.word(c) for c in range(model.NUM_CLUSTERS)]

    def trims(self):
        """Trims of every core as last taken by the engine."""
        assert None not in self.seen
        return [trim for cluster in self.seen for trim in cluster]


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.status = {name: 0 for name in STATUS_PORTS}

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        dut.pprot.value = 0
        dut.commit_hold.value = 0
        for port in SET_PORTS:
            getattr(dut, f"{port}_set_read").value = 0
            getattr(dut, f"{port}_set_addr").value = 0
        for name in STATUS_PORTS:
            getattr(dut, name).value = 0
        self.engine = Engine(dut)
        cocotb.start_soon(self.engine.run())
        await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0, "pready must be low in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def set_status(self, name, value):
        self.status[name] = value
        getattr(self.dut, name).value = value

    async def pulse(self, name, value):
        """Drive a status port to value for exactly one cycle, starting at the next edge."""
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = self.status[name]

    async def cycle(self):
        """Wait for the middle of the next cycle and return its epoch cycle."""
        await FallingEdge(self.dut.clk)
        return int(self.dut.epoch_cycle.value)

    async def wait_epoch_cycle(self, target):
        while await self.cycle() != target:
            pass

    async def transfer(self, addr, write, data=0, strb=0xF):
        """Cycle-exact APB transfer whose setup phase is the current cycle.

        Returns (read data, pslverr, epoch cycle of the access phase)."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = addr
        dut.pwrite.value = int(write)
        dut.pwdata.value = data
        dut.pstrb.value = strb if write else 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        while True:
            await FallingEdge(dut.clk)
            if int(dut.pready.value):
                break
        result = (int(dut.prdata.value), int(dut.pslverr.value), int(dut.epoch_cycle.value))
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return result

    async def write(self, addr, data, strb=0xF):
        await FallingEdge(self.dut.clk)
        _, error, cycle = await self.transfer(addr, True, data, strb)
        return error, cycle

    async def read(self, addr):
        await FallingEdge(self.dut.clk)
        data, error, _ = await self.transfer(addr, False)
        return data, error

    def output(self, name):
        return int(getattr(self.dut, name).value)

    def epoch_cycle(self):
        return int(self.dut.epoch_cycle.value)

    async def unit_read(self, port, word):
        """Read a settings file word through a unit port in the current cycle.

        Called in the middle of a cycle, returns in the middle of the next one."""
        dut = self.dut
        getattr(dut, f"{port}_set_read").value = 1
        getattr(dut, f"{port}_set_addr").value = word
        await RisingEdge(dut.clk)
        getattr(dut, f"{port}_set_read").value = 0
        await FallingEdge(dut.clk)
        return int(getattr(dut, f"{port}_set_data").value)

    async def limit(self, window):
        return await self.unit_read("limit", LSET_LIMIT + window)

    async def engine_trims(self):
        """Trims of every core as the engine takes them over the next round of clusters."""
        self.engine.seen = [None] * model.NUM_CLUSTERS
        await ClockCycles(self.dut.clk, model.NUM_CLUSTERS + 1)
        await FallingEdge(self.dut.clk)
        return self.engine.trims()


def settings_offsets(access):
    return [(register, offset) for register in regmap.REGISTERS if register.access in access
            for offset in register.offsets()]


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, and the settings outputs match."""
    bench = Bench(dut)
    await bench.start()

    # Status registers show the harness inputs and are covered by test_status_registers
    for register in regmap.REGISTERS:
        if register.name == "TIMESTAMP" or regmap.STATUS_BASE <= register.offset < regmap.STATUS_END:
            continue
        for offset in register.offsets():
            value = await bench.apb.read(offset)
            assert value == register.reset(), \
                f"{register.name} at 0x{offset:03X} reads 0x{value:08X}, reset 0x{register.reset():08X}"

    expected = model.expected_settings(model.reset_image())
    for name, value in expected.items():
        assert bench.output(name) == value, f"{name} after reset"
    assert int(dut.irq.value) == 0
    assert bench.output("sensor_clear") == 0
    assert bench.output("fault_clear") == 0


def drive_write_setup(dut, offset, data):
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = offset
    dut.pwdata.value = data
    dut.pstrb.value = 0xF


def drive_idle(dut):
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0


@cocotb.test()
async def test_pready_after_reset(dut):
    """pready is low in reset and in the first cycle out, and a transfer that reset meets is refused."""
    bench = Bench(dut)
    await bench.start()
    register = BY_NAME["DROOP_SLOT"]

    def droop_cfg(image):
        return model.expected_settings(image)["droop_cfg"]

    # Setup phase in the last reset cycle: held to the second cycle out, then refused
    image = model.reset_image()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    drive_write_setup(dut, register.offset, 0x5A)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.epoch_cycle.value) == 0
    assert int(dut.pready.value) == 0, "pready must be low in the first cycle out of reset"
    assert bench.output("droop_cfg") == droop_cfg(image)
    await FallingEdge(dut.clk)
    expected_error, image = model.write_outcome(image, register.offset, 0x5A, spans_reset=True)
    assert int(dut.pready.value) == 1, "pready must be high in the second cycle out of reset"
    assert int(dut.pslverr.value) == expected_error, "a write set up in reset is refused"
    await RisingEdge(dut.clk)
    drive_idle(dut)
    value, error = await bench.read(register.offset)
    assert (value, error) == (image[register.offset], 0)
    assert bench.output("droop_cfg") == droop_cfg(image)

    # Setup phase in the first cycle out: no wait state
    image = model.reset_image()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.epoch_cycle.value) == 0
    _, error, cycle = await bench.transfer(register.offset, True, 0x21)
    expected_error, image = model.write_outcome(image, register.offset, 0x21)
    assert (error, cycle) == (expected_error, 1), "a write set up in the first cycle out completes at once"
    value, error = await bench.read(register.offset)
    assert (value, error) == (image[register.offset], 0)
    assert bench.output("droop_cfg") == droop_cfg(image)

    # Reset asserted in the access phase: held through reset, then refused
    await FallingEdge(dut.clk)
    drive_write_setup(dut, register.offset, 0x33)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.penable.value = 1
    image = model.reset_image()
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.epoch_cycle.value) == 0
    assert int(dut.pready.value) == 0
    await FallingEdge(dut.clk)
    expected_error, image = model.write_outcome(image, register.offset, 0x33, spans_reset=True)
    assert int(dut.pready.value) == 1
    assert int(dut.pslverr.value) == expected_error, "a write that reset meets is refused"
    await RisingEdge(dut.clk)
    drive_idle(dut)
    value, error = await bench.read(register.offset)
    assert (value, error) == (image[register.offset], 0)
    assert bench.output("droop_cfg") == droop_cfg(image)


@cocotb.test()
async def test_write_readback(dut):
    """Writable settings read back masked, fast settings act at once, computation settings wait."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_READBACK)
    writable = [(register, offset) for register, offset in settings_offsets(("RW", "RWS"))
                if register.name != "IRQ_ENABLE"]

    # Alternating patterns catch a field placed one bit off, random words the rest
    patterns = [lambda: 0x5555_5555, lambda: 0xAAAA_AAAA, lambda: 0xFFFF_FFFF,
                lambda: rng.getrandbits(32), lambda: rng.getrandbits(32)]
    committed_trims = model.expected_trims(model.reset_image())
    for pattern in patterns:
        image = model.reset_image()
        before = {name: bench.output(name) for name in model.COMPUTATION_STRUCTS}
        for register, offset in writable:
            data = pattern()
            error, _ = await bench.write(offset, data)
            assert error == 0, f"write to {register.name}"
            image[offset] = data & register.mask()

        for register, offset in writable:
            value, error = await bench.read(offset)
            assert error == 0
            assert value == image[offset], \
                f"{register.name} at 0x{offset:03X} reads 0x{value:08X}, wrote 0x{image[offset]:08X}"

        expected = model.expected_settings(image)
        for name in model.FAST_STRUCTS:
            assert bench.output(name) == expected[name], f"{name} follows its registers"
        for name in model.COMPUTATION_STRUCTS:
            assert bench.output(name) == before[name], f"{name} must wait for a commit"

        assert await bench.engine_trims() == committed_trims, "trims must wait for a commit"

        error, _ = await bench.write(BY_NAME["CTRL"].offset, 1)
        assert error == 0
        await bench.wait_epoch_cycle(0)
        for name in model.COMPUTATION_STRUCTS:
            assert bench.output(name) == expected[name], f"{name} after commit"
        committed_trims = model.expected_trims(image)
        assert await bench.engine_trims() == committed_trims, "trims after commit"
        value, _ = await bench.read(BY_NAME["CTRL"].offset)
        assert value == 0, "COMMIT clears at the boundary"


@cocotb.test()
async def test_fast_setting_timing(dut):
    """A fast-path write is seen from the cycle after its access phase."""
    bench = Bench(dut)
    await bench.start()
    register = BY_NAME["DROOP_SLOT"]

    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = register.offset
    dut.pwdata.value = 0x21
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    slot_len = model.DROOP_CFG.unpack(bench.output("droop_cfg"))["slot_len"]
    assert slot_len == 8, "old value during the access phase"
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await FallingEdge(dut.clk)
    slot_len = model.DROOP_CFG.unpack(bench.output("droop_cfg"))["slot_len"]
    assert slot_len == 0x21, "new value in the cycle after the access phase"


@cocotb.test()
async def test_commit_timing(dut):
    """Commit copies on the boundary edge, and writes in cycle 319 wait for the next one."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_COMMIT)
    ctrl = BY_NAME["CTRL"].offset
    limit_short = BY_NAME["LIMIT_SHORT"].offset
    limit_long = BY_NAME["LIMIT_LONG"].offset

    # Commit written mid-epoch
    first = rng.getrandbits(17)
    await bench.write(limit_short, first)
    await bench.wait_epoch_cycle(100)
    _, _, cycle = await bench.transfer(ctrl, True, 1)
    assert cycle == 101
    value, _ = await bench.read(ctrl)
    assert value == 1
    await bench.wait_epoch_cycle(319)
    assert await bench.limit(0) == regmap.LNS_ZERO, "active copy holds until the boundary"
    assert bench.epoch_cycle() == 0
    assert await bench.limit(0) == first, "active copy loads on the boundary edge"
    value, _ = await bench.read(ctrl)
    assert value == 0

    # Commit written in cycle 319 waits a whole epoch
    second = rng.getrandbits(17)
    await bench.write(limit_short, second)
    await bench.wait_epoch_cycle(318)
    _, _, cycle = await bench.transfer(ctrl, True, 1)
    assert cycle == 319
    assert await bench.cycle() == 0
    assert await bench.limit(0) == first, "a commit accepted in cycle 319 skips this boundary"
    value, _ = await bench.read(ctrl)
    assert value == 1
    await bench.wait_epoch_cycle(319)
    assert await bench.limit(0) == first
    assert bench.epoch_cycle() == 0
    assert await bench.limit(0) == second

    # Programming write in cycle 319 with a commit pending joins the next commit
    third = rng.getrandbits(17)
    fourth = rng.getrandbits(17)
    await bench.write(limit_long, third)
    await bench.write(ctrl, 1)
    await bench.wait_epoch_cycle(318)
    _, _, cycle = await bench.transfer(limit_long, True, fourth)
    assert cycle == 319
    assert await bench.cycle() == 0
    assert await bench.limit(1) == third, "a programming write in cycle 319 is not copied"
    value, _ = await bench.read(limit_long)
    assert value == fourth
    value, _ = await bench.read(ctrl)
    assert value == 0

    # Commit pending and rewritten in cycle 319 copies and stays pending
    await bench.write(ctrl, 1)
    await bench.wait_epoch_cycle(318)
    _, _, cycle = await bench.transfer(ctrl, True, 1)
    assert cycle == 319
    assert await bench.cycle() == 0
    assert await bench.limit(1) == fourth
    value, _ = await bench.read(ctrl)
    assert value == 1, "the commit written in cycle 319 is still pending"

    # A write of 0 to CTRL does not cancel a pending commit
    await bench.write(ctrl, 0)
    value, _ = await bench.read(ctrl)
    assert value == 1


@cocotb.test()
async def test_access_errors(dut):
    """PSLVERR cases have no effect and undefined reads return 0."""
    bench = Bench(dut)
    await bench.start()

    undefined = [0x00C, 0x01C, 0x06C, 0x0FC, 0x101, 0x102, 0x103, 0x14C, 0x1FC, 0x5FC, 0x728,
                 0x780, 0x7BC, 0x7FC, 0x9FC, 0xC00, 0xC04, 0xCFC, 0xFFC]
    defined = {offset for register in regmap.REGISTERS for offset in register.offsets()}
    for offset in undefined:
        assert offset not in defined
        value = await bench.apb.read(offset, error_expected=True)
        assert value == 0, f"read of 0x{offset:03X} returns 0"
        await bench.apb.write(offset, 0xFFFF_FFFF, error_expected=True)

    # Writes to read-only registers
    for name in ("ID", "TIMESTAMP", "MARGIN_STATE", "CLUSTER_POWER", "DIE_POWER", "LIMIT_STATE",
                 "DVFS_STATE", "THERMAL_TEMP", "DVFS_CORE_REQ", "DVFS_CORE_VCODE"):
        await bench.apb.write(BY_NAME[name].offset, 0xFFFF_FFFF, error_expected=True)
    value = await bench.apb.read(BY_NAME["ID"].offset)
    assert value == BY_NAME["ID"].reset()

    # Partial strobes are refused on every kind of writable register
    for name in ("DROOP_TIMING", "WEIGHT", "CTRL", "IRQ_ENABLE", "IRQ_STATUS", "DROOP_COUNT",
                 "SENSOR_INVALID", "DVFS_CORE", "CORE_TRIM", "DVFS_DROPOUT"):
        register = BY_NAME[name]
        for strobe in (0x0, 0x1, 0x7, 0xE):
            await bench.apb.write(register.offset, 0xFFFF_FFFF, strb=strobe, error_expected=True)
        value = await bench.apb.read(register.offset)
        assert value == register.reset(), f"{name} unchanged after a refused write"
    assert bench.output("sensor_clear") == 0

    # Reads ignore pstrb and pprot
    await RisingEdge(dut.clk)
    dut.pstrb.value = 0x3
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.pwrite.value = 0
    dut.pprot.value = 0x7
    dut.paddr.value = BY_NAME["ID"].offset
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    assert (int(dut.prdata.value), int(dut.pslverr.value)) == (BY_NAME["ID"].reset(), 0)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pprot.value = 0


@cocotb.test()
async def test_status_registers(dut):
    """Every status field reads from its place in the map."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_STATUS)

    for _ in range(3):
        layouts = {
            "margin_status": model.MARGIN_STATUS, "droop_status": model.DROOP_STATUS,
            "thermal_status": model.THERMAL_STATUS, "power_status": model.POWER_STATUS,
            "limit_status": model.LIMIT_STATUS, "dvfs_status": model.DVFS_STATUS,
        }
        values = {}
        for name, layout in layouts.items():
            word = rng.getrandbits(layout.width)
            values[name] = layout.unpack(word)
            bench.set_status(name, word)

        expected = model.expected_status_registers(
            values["margin_status"], values["droop_status"], values["thermal_status"],
            values["power_status"], values["limit_status"], values["dvfs_status"],
            bench.engine.pins.codes)
        for offset, word in sorted(expected.items()):
            value, error = await bench.read(offset)
            assert error == 0
            assert value == word, f"status at 0x{offset:03X} reads 0x{value:08X}, expected 0x{word:08X}"

    # The timestamp read is the one of the setup phase
    for _ in range(4):
        setup_cycle = await bench.cycle()
        value, _, access_cycle = await bench.transfer(BY_NAME["TIMESTAMP"].offset, False)
        assert access_cycle == (setup_cycle + 1) % EPOCH_CYCLES
        assert value % EPOCH_CYCLES == setup_cycle, "read data is sampled in the setup phase"
        await ClockCycles(dut.clk, 7)


IRQ_SOURCES = [
    ("DROOP_END", "margin_status", model.MARGIN_STATUS.pack({"event_end": 0x10})),
    ("HOT", "thermal_status", model.THERMAL_STATUS.pack({"hot_rise": 1})),
    ("CRITICAL", "thermal_status", model.THERMAL_STATUS.pack({"crit_rise": 1})),
    ("SENSOR_INVALID", "thermal_status", model.THERMAL_STATUS.pack({"invalid_rise": 1})),
    ("POWER_OVERRUN", "power_status", model.POWER_STATUS.pack({"overrun": 1})),
    ("LIMIT_OVERRUN", "limit_status", model.LIMIT_STATUS.pack({"overrun": 1})),
    ("LIMIT_EXCEEDED", "limit_status", model.LIMIT_STATUS.pack({"exceeded_rise": 1})),
    ("DVFS_FAULT", "dvfs_status", model.DVFS_STATUS.pack({"fault_rise": 1})),
    ("DVFS_TIMEOUT", "dvfs_status", model.DVFS_STATUS.pack({"timeout_pulse": 1})),
    ("LNS_OVERFLOW", "lns_status", model.LNS_STATUS.pack({"overflow": 1})),
    ("LNS_UNDERFLOW", "lns_status", model.LNS_STATUS.pack({"underflow": 1})),
    ("LOG_LEVEL", "log_level", 1),
    ("LOG_DROP", "log_drop", 1),
]


def irq_bit(name):
    for item in regmap.IRQ_FIELDS:
        if item.name == name:
            return 1 << item.lsb
    raise KeyError(name)


@cocotb.test()
async def test_interrupts(dut):
    """Each source sets its bit, irq follows two cycles later, and set wins over clear."""
    bench = Bench(dut)
    await bench.start()
    status = BY_NAME["IRQ_STATUS"].offset
    enable = BY_NAME["IRQ_ENABLE"].offset

    for name, port, value in IRQ_SOURCES:
        bit = irq_bit(name)
        await bench.write(enable, bit)

        # Source high in cycle t, irq high from cycle t + 2
        await RisingEdge(dut.clk)
        getattr(dut, port).value = value
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 0
        await RisingEdge(dut.clk)
        getattr(dut, port).value = 0
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 0, f"{name}: irq one cycle after the source"
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 1, f"{name}: irq two cycles after the source"

        read, _ = await bench.read(status)
        assert read == bit, f"{name} sets IRQ_STATUS 0x{bit:03X}, read 0x{read:03X}"
        await bench.write(status, bit)
        read, _ = await bench.read(status)
        assert read == 0
        assert int(dut.irq.value) == 0

    # Disabled sources set status but not irq
    await bench.write(enable, 0)
    await bench.pulse("power_status", model.POWER_STATUS.pack({"overrun": 1}))
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0
    read, _ = await bench.read(status)
    assert read == irq_bit("POWER_OVERRUN")
    await bench.write(enable, irq_bit("POWER_OVERRUN"))
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1
    await bench.write(status, 0xFFF)
    await bench.write(enable, 0)

    # Set and clear in one cycle leaves the bit set
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = status
    dut.pwdata.value = irq_bit("DVFS_TIMEOUT")
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.dvfs_status.value = model.DVFS_STATUS.pack({"timeout_pulse": 1})
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.dvfs_status.value = 0
    read, _ = await bench.read(status)
    assert read == irq_bit("DVFS_TIMEOUT"), "set wins over a clear in the same cycle"

    # Emergency sets on the rise only
    await bench.write(status, 0xFFF)
    bench.set_status("margin_status", model.MARGIN_STATUS.pack({"emergency": 0x04}))
    await ClockCycles(dut.clk, 3)
    read, _ = await bench.read(status)
    assert read == irq_bit("EMERGENCY")
    await bench.write(status, 0xFFF)
    await ClockCycles(dut.clk, 5)
    read, _ = await bench.read(status)
    assert read == 0, "a held emergency does not set the bit again"
    bench.set_status("margin_status", model.MARGIN_STATUS.pack({"emergency": 0x06}))
    await ClockCycles(dut.clk, 2)
    read, _ = await bench.read(status)
    assert read == irq_bit("EMERGENCY"), "a second cluster rising sets the bit"
    bench.set_status("margin_status", 0)


@cocotb.test()
async def test_lns_sticky(dut):
    """LNS overflow and underflow are sticky, and set wins over clear."""
    bench = Bench(dut)
    await bench.start()
    offset = BY_NAME["LNS_STATUS"].offset

    await bench.pulse("lns_status", model.LNS_STATUS.pack({"overflow": 1}))
    await ClockCycles(dut.clk, 10)
    read, _ = await bench.read(offset)
    assert read == 0b01
    await bench.pulse("lns_status", model.LNS_STATUS.pack({"underflow": 1}))
    read, _ = await bench.read(offset)
    assert read == 0b11
    await bench.write(offset, 0b01)
    read, _ = await bench.read(offset)
    assert read == 0b10

    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = offset
    dut.pwdata.value = 0b11
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.lns_status.value = model.LNS_STATUS.pack({"overflow": 1})
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.lns_status.value = 0
    read, _ = await bench.read(offset)
    assert read == 0b01, "overflow set in the clear cycle stays, underflow clears"


@cocotb.test()
async def test_counters(dut):
    """Counters count pulses, saturate, clear on write, and a clear beats an event."""
    bench = Bench(dut)
    await bench.start()

    for cluster in range(model.NUM_CLUSTERS):
        for _ in range(cluster + 1):
            await bench.pulse("margin_status", model.MARGIN_STATUS.pack({"event_end": 1 << cluster}))
    for cluster in range(model.NUM_CLUSTERS):
        read, _ = await bench.read(BY_NAME["DROOP_COUNT"].offset + 4 * cluster)
        assert read == cluster + 1, f"DROOP_COUNT{cluster}"

    sources = [("DVFS_TIMEOUT_COUNT", "dvfs_status", model.DVFS_STATUS.pack({"timeout_pulse": 1})),
               ("POWER_OVERRUN_COUNT", "power_status", model.POWER_STATUS.pack({"overrun": 1})),
               ("LIMIT_OVERRUN_COUNT", "limit_status", model.LIMIT_STATUS.pack({"overrun": 1}))]
    for count, (name, port, value) in enumerate(sources, start=2):
        for _ in range(count):
            await bench.pulse(port, value)
        read, _ = await bench.read(BY_NAME[name].offset)
        assert read == count, name
        error, _ = await bench.write(BY_NAME[name].offset, 0x1234)
        assert error == 0
        read, _ = await bench.read(BY_NAME[name].offset)
        assert read == 0, f"{name} clears on any write"

    # Clear in the cycle of an event wins
    offset = BY_NAME["DROOP_COUNT"].offset
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = offset
    dut.pwdata.value = 0
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.margin_status.value = model.MARGIN_STATUS.pack({"event_end": 1})
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.margin_status.value = 0
    read, _ = await bench.read(offset)
    assert read == 0, "the event in the clear cycle is not counted"

    # Saturation at 0xFFFF
    power = BY_NAME["POWER_OVERRUN_COUNT"].offset
    await RisingEdge(dut.clk)
    dut.power_status.value = model.POWER_STATUS.pack({"overrun": 1})
    await ClockCycles(dut.clk, 0xFFFF + 20)
    dut.power_status.value = 0
    read, _ = await bench.read(power)
    assert read == 0xFFFF


@cocotb.test()
async def test_clear_pulses(dut):
    """SENSOR_INVALID and DVFS_FAULT read the unit state and pulse their clears for one cycle."""
    bench = Bench(dut)
    await bench.start()

    bench.set_status("thermal_status", model.THERMAL_STATUS.pack({"invalid": 0x5A}))
    bench.set_status("dvfs_status", model.DVFS_STATUS.pack({"fault": 0xC3}))
    cases = [("SENSOR_INVALID", "sensor_clear", 0x5A, 0x0F),
             ("DVFS_FAULT", "fault_clear", 0xC3, 0x81)]
    for name, port, state, mask in cases:
        offset = BY_NAME[name].offset
        read, _ = await bench.read(offset)
        assert read == state

        await FallingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 1
        dut.paddr.value = offset
        dut.pwdata.value = mask
        dut.pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        await FallingEdge(dut.clk)
        assert bench.output(port) == 0, f"{port} is low in the access phase"
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        await FallingEdge(dut.clk)
        assert bench.output(port) == mask, f"{port} pulses in the cycle after the access phase"
        await FallingEdge(dut.clk)
        assert bench.output(port) == 0, f"{port} lasts one cycle"

        error, _ = await bench.write(offset, 0)
        assert error == 0
        await FallingEdge(dut.clk)
        assert bench.output(port) == 0, "a write of 0 gives no pulse"


# ============================================================================
# Commit banks
# ============================================================================
class CommitMonitor:
    """Checks the settings, commit_pending and every settings read against the models every cycle.

    The commit model holds the programming and active copies of every register.
    The settings file models check each unit read port and are checked in turn
    against the active copies of the commit model.
    """

    def __init__(self, dut):
        self.dut = dut
        self.model = model.CommitModel()
        self.files = {"power": model.SettingsFile(model.POWER_FILE_OFFSETS),
                      "limit": model.SettingsFile(model.LIMIT_FILE_OFFSETS)}
        self.expected_data = {port: None for port in SET_PORTS}
        self.named = None
        self.cycles = 0
        self.ctrl_reads = 0
        self.settings_reads = 0
        self.unit_reads = 0
        self.trim_reads = 0

    def check(self):
        dut = self.dut
        expected = self.model.settings()
        for name in model.COMPUTATION_STRUCTS:
            assert int(getattr(dut, name).value) == expected[name], \
                f"{name} differs from the commit model after {self.cycles} cycles"
        assert int(dut.commit_pending.value) == int(self.model.table_pending), \
            f"commit_pending differs from the commit model after {self.cycles} cycles"

    def check_unit_reads(self, in_reset):
        """Data of the reads issued in the previous cycle, then the reads of this cycle."""
        dut = self.dut
        for port, settings_file in self.files.items():
            expected = self.expected_data[port]
            self.expected_data[port] = None
            # A read whose data falls in reset returns nothing defined
            if expected is not None and not in_reset:
                data = int(getattr(dut, f"{port}_set_data").value)
                word, value = expected
                assert data == value, \
                    f"{port} read of word {word} gives 0x{data:06X}, model 0x{value:06X} " \
                    f"after {self.cycles} cycles"
                self.unit_reads += 1
            if int(getattr(dut, f"{port}_set_read").value):
                word = int(getattr(dut, f"{port}_set_addr").value)
                value = settings_file.unit_read(word)
                # The flop active copies load their reset values on the edges in reset
                assert in_reset or value == self.model.active[settings_file.offsets[word]], \
                    "the two-slot model differs from the active copy of the commit model"
                self.expected_data[port] = (word, value)

    def check_trims(self, in_reset):
        """Trims of the cluster named in the previous cycle, then the cluster named in this one."""
        dut = self.dut
        if self.named is not None and not in_reset:
            data = int(dut.trim.value)
            expected = model.cluster_trims(self.model.active, self.named)
            assert data == expected, \
                f"trims of cluster {self.named} read 0x{data:04X}, model 0x{expected:04X} " \
                f"after {self.cycles} cycles"
            self.trim_reads += 1
        self.named = None if in_reset else int(dut.trim_cluster.value)

    def setup_value(self, offset):
        if offset == model.CTRL_OFFSET:
            return self.model.ctrl()
        return self.model.program.get(offset)

    async def run(self):
        dut = self.dut
        setup_ctrl = self.model.ctrl()
        setup_read = None
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            in_reset = not int(dut.rst_n.value)
            if in_reset:
                self.model.assert_reset()
                for settings_file in self.files.values():
                    settings_file.assert_reset()
            self.check()
            self.check_unit_reads(in_reset)
            self.check_trims(in_reset)

            # Read data is taken in the setup phase, one cycle before the access phase
            offset = None
            data = 0
            access = int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value)
            read_access = access and not int(dut.pwrite.value)
            if read_access and int(dut.paddr.value) == model.CTRL_OFFSET:
                assert int(dut.prdata.value) == setup_ctrl, \
                    f"CTRL read differs from the commit model after {self.cycles} cycles"
                self.ctrl_reads += 1
            if read_access and setup_read is not None and not in_reset:
                setup_offset, value = setup_read
                assert int(dut.paddr.value) == setup_offset
                assert int(dut.prdata.value) == value, \
                    f"read of 0x{setup_offset:03X} gives 0x{int(dut.prdata.value):08X}, " \
                    f"model 0x{value:08X} after {self.cycles} cycles"
                self.settings_reads += 1
            setup_ctrl = self.model.ctrl()
            setup_read = None
            if (not in_reset and int(dut.psel.value) and not int(dut.penable.value)
                    and not int(dut.pwrite.value)):
                setup_offset = int(dut.paddr.value)
                if self.setup_value(setup_offset) is not None:
                    setup_read = (setup_offset, self.setup_value(setup_offset))
            # A write refused with PSLVERR, such as one that spans a reset, changes nothing
            if (access and int(dut.pwrite.value) and int(dut.pstrb.value) == model.FULL_STROBE
                    and not int(dut.pslverr.value)):
                offset = int(dut.paddr.value)
                data = int(dut.pwdata.value)

            commit = self.model.main_pending and bool(int(dut.epoch_last.value))
            for settings_file in self.files.values():
                word = None if in_reset or offset is None else settings_file.word(offset)
                settings_file.step(commit and not in_reset, word,
                                   data & BY_NAME_OFFSET[offset].mask() if word is not None else 0)
            self.model.step(in_reset, bool(int(dut.epoch_last.value)),
                            bool(int(dut.commit_hold.value)), offset, data)
            self.cycles += 1


BY_NAME_OFFSET = {offset: register for register in regmap.REGISTERS
                  for offset in register.offsets()}


class BankBench(Bench):
    async def start(self):
        await super().start()
        self.monitor = CommitMonitor(self.dut)
        cocotb.start_soon(self.monitor.run())

    async def write_in_cycle(self, cycle, offset, data):
        """Write whose access phase falls in the given epoch cycle."""
        await self.wait_epoch_cycle((cycle - 1) % EPOCH_CYCLES)
        _, error, access_cycle = await self.transfer(offset, True, data)
        assert (error, access_cycle) == (0, cycle)

    async def hold_at_boundary(self, held, others=None):
        """Drive commit_hold for cycle 319 and, if given, the cycles around it; return in cycle 0."""
        if others is not None:
            await self.wait_epoch_cycle(318)
            self.dut.commit_hold.value = int(others)
        await self.wait_epoch_cycle(319)
        self.dut.commit_hold.value = int(held)
        assert await self.cycle() == 0
        if others is not None:
            self.dut.commit_hold.value = int(others)

    async def ctrl_reads(self):
        value, error = await self.read(BY_NAME["CTRL"].offset)
        assert error == 0
        return value

    async def pending(self):
        await FallingEdge(self.dut.clk)
        return int(self.dut.commit_pending.value)

    def dvfs(self):
        return model.DVFS_CFG.unpack(self.output("dvfs_cfg"))

    def op_point(self, index):
        fields = self.dvfs()
        return fields["op_vcode"][index] << 8 | fields["op_ratio"][index]


OP_RESET = BY_NAME["OP_POINT"].reset()
COMMIT = 1 << model.field_lsb("CTRL", "COMMIT")
TABLE = 1 << model.field_lsb("CTRL", "TABLE")


def op_offset(index):
    return BY_NAME["OP_POINT"].offset + 4 * index


def random_op_point(rng):
    while True:
        value = rng.getrandbits(16)
        if value != OP_RESET:
            return value


@cocotb.test()
async def test_main_commit_while_held(dut):
    """A commit without an OP_POINT write loads the main bank on a held boundary."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_BANKS)
    ctrl = BY_NAME["CTRL"].offset
    limit = rng.getrandbits(17)
    timeout = rng.getrandbits(32)

    dut.commit_hold.value = 1
    await bench.write(BY_NAME["LIMIT_SHORT"].offset, limit)
    await bench.write(BY_NAME["DVFS_TIMEOUT"].offset, timeout)
    await bench.write_in_cycle(100, ctrl, 1)
    assert await bench.cycle() == 101
    assert await bench.pending() == 0, "no table commit without an OP_POINT write"
    assert await bench.ctrl_reads() == COMMIT

    await bench.hold_at_boundary(held=True)
    assert await bench.limit(0) == limit, "main bank loads while the hold is high"
    assert bench.dvfs()["volt_timeout"] == timeout & 0xFFFF
    assert bench.dvfs()["pll_timeout"] == timeout >> 16
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0, "COMMIT clears once the main commit is made"


@cocotb.test()
async def test_table_commit_held(dut):
    """A held table commit waits several boundaries while the main bank commits at the first."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_BANKS + 1)
    point = random_op_point(rng)
    limit = rng.getrandbits(17)

    dut.commit_hold.value = 1
    await bench.write(op_offset(3), point)
    await bench.write(BY_NAME["LIMIT_LONG"].offset, limit)
    await bench.write_in_cycle(40, BY_NAME["CTRL"].offset, 1)
    assert await bench.cycle() == 41
    assert await bench.pending() == 1, "a table commit is pending from the cycle after the write"
    assert await bench.ctrl_reads() == COMMIT | TABLE

    # Held in cycle 319 only, then throughout, then in cycle 319 only again
    for others in (True, False, True):
        await bench.hold_at_boundary(held=True, others=others)
        assert await bench.limit(1) == limit, "main bank loads at the first boundary"
        assert bench.op_point(3) == OP_RESET, "table bank waits while held"
        assert await bench.pending() == 1
        assert await bench.ctrl_reads() == TABLE, "TABLE reads 1 until the table commits"

    # Released in cycle 319 only
    await bench.hold_at_boundary(held=False, others=True)
    assert bench.op_point(3) == point
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0
    assert await bench.limit(1) == limit


@cocotb.test()
async def test_commit_in_boundary_cycle(dut):
    """COMMIT written in cycle 319 with no commit, with both commits and with a held table pending."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_BANKS + 2)
    ctrl = BY_NAME["CTRL"].offset
    limit_short = BY_NAME["LIMIT_SHORT"].offset
    limit_long = BY_NAME["LIMIT_LONG"].offset

    # Nothing pending: both banks wait a whole epoch
    first_point = random_op_point(rng)
    first_limit = rng.getrandbits(17)
    await bench.write(op_offset(0), first_point)
    await bench.write(limit_short, first_limit)
    await bench.write_in_cycle(319, ctrl, 1)
    assert await bench.cycle() == 0
    assert await bench.limit(0) == regmap.LNS_ZERO
    assert bench.op_point(0) == OP_RESET
    assert await bench.pending() == 1
    assert await bench.ctrl_reads() == COMMIT | TABLE
    await bench.hold_at_boundary(held=False)
    assert await bench.limit(0) == first_limit
    assert bench.op_point(0) == first_point
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0

    # Both pending: both commit on the edge, and only the main commit is pending again
    second_point = random_op_point(rng)
    second_limit = rng.getrandbits(17)
    await bench.write(op_offset(1), second_point)
    await bench.write(limit_short, second_limit)
    await bench.write(ctrl, 1)
    assert await bench.pending() == 1
    await bench.write_in_cycle(319, ctrl, 1)
    assert await bench.cycle() == 0
    assert await bench.limit(0) == second_limit
    assert bench.op_point(1) == second_point
    assert await bench.pending() == 0, "the table bank was loaded after its last OP_POINT write"
    assert await bench.ctrl_reads() == COMMIT, "the main commit written in cycle 319 is pending"
    await bench.hold_at_boundary(held=True)
    assert await bench.ctrl_reads() == 0

    # Table held in the same cycle: the main bank loads and the table stays pending
    third_point = random_op_point(rng)
    third_limit = rng.getrandbits(17)
    await bench.write(op_offset(2), third_point)
    await bench.write(limit_long, third_limit)
    await bench.write(ctrl, 1)
    await bench.wait_epoch_cycle(300)
    dut.commit_hold.value = 1
    await bench.write_in_cycle(319, ctrl, 1)
    assert await bench.cycle() == 0
    dut.commit_hold.value = 0
    assert await bench.limit(1) == third_limit
    assert bench.op_point(2) == OP_RESET
    assert await bench.pending() == 1
    assert await bench.ctrl_reads() == COMMIT | TABLE
    await bench.hold_at_boundary(held=False)
    assert bench.op_point(2) == third_point
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0


@cocotb.test()
async def test_op_point_in_boundary_cycle(dut):
    """An OP_POINT write in cycle 319 misses that edge and joins the next table commit."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_BANKS + 3)
    ctrl = BY_NAME["CTRL"].offset

    # Table commit made on the edge: the new value waits for the next COMMIT
    old = random_op_point(rng)
    new = random_op_point(rng)
    await bench.write(op_offset(4), old)
    await bench.write(ctrl, 1)
    await bench.write_in_cycle(319, op_offset(4), new)
    assert await bench.cycle() == 0
    assert bench.op_point(4) == old
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0
    value, _ = await bench.read(op_offset(4))
    assert value == new
    await bench.hold_at_boundary(held=False)
    assert bench.op_point(4) == old, "no table commit without a COMMIT write"
    await bench.write(ctrl, 1)
    assert await bench.pending() == 1, "the write in cycle 319 counts as written since the table commit"
    await bench.hold_at_boundary(held=False)
    assert bench.op_point(4) == new
    assert await bench.pending() == 0

    # Table commit held on the edge: the new value joins the pending commit
    old = random_op_point(rng)
    new = random_op_point(rng)
    await bench.write(op_offset(5), old)
    await bench.write(ctrl, 1)
    await bench.wait_epoch_cycle(300)
    dut.commit_hold.value = 1
    await bench.write_in_cycle(319, op_offset(5), new)
    assert await bench.cycle() == 0
    dut.commit_hold.value = 0
    assert bench.op_point(5) == OP_RESET
    assert await bench.pending() == 1
    await bench.hold_at_boundary(held=False)
    assert bench.op_point(5) == new
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0


@cocotb.test()
async def test_op_point_waits_for_commit(dut):
    """An OP_POINT write while only a main commit is pending waits for the next COMMIT."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_BANKS + 4)
    ctrl = BY_NAME["CTRL"].offset
    point = random_op_point(rng)
    limit = rng.getrandbits(17)

    await bench.write(BY_NAME["LIMIT_SHORT"].offset, limit)
    await bench.write_in_cycle(20, ctrl, 1)
    await bench.write(op_offset(6), point)
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == COMMIT

    await bench.hold_at_boundary(held=False)
    assert await bench.limit(0) == limit
    assert bench.op_point(6) == OP_RESET
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0

    # TABLE ignores writes
    error, _ = await bench.write(ctrl, TABLE)
    assert error == 0
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0
    await bench.hold_at_boundary(held=False)
    assert bench.op_point(6) == OP_RESET

    await bench.write(ctrl, 1)
    assert await bench.pending() == 1
    await bench.hold_at_boundary(held=False)
    assert bench.op_point(6) == point
    assert await bench.pending() == 0


@cocotb.test()
async def test_reset_with_table_pending(dut):
    """Reset drops a held table commit and the record of OP_POINT writes."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_BANKS + 5)
    ctrl = BY_NAME["CTRL"].offset
    point = random_op_point(rng)
    limit = rng.getrandbits(17)

    dut.commit_hold.value = 1
    await bench.write(op_offset(7), point)
    await bench.write(BY_NAME["LIMIT_SHORT"].offset, limit)
    await bench.write(ctrl, 1)
    await bench.hold_at_boundary(held=True)
    assert await bench.limit(0) == limit
    assert await bench.pending() == 1

    await bench.wait_epoch_cycle(150)
    await bench.reset()
    assert await bench.pending() == 0
    expected = model.expected_settings(model.reset_image())
    for name in model.COMPUTATION_STRUCTS:
        assert bench.output(name) == expected[name], f"{name} after reset"
    assert await bench.ctrl_reads() == 0
    value, _ = await bench.read(op_offset(7))
    assert value == OP_RESET

    dut.commit_hold.value = 0
    await bench.hold_at_boundary(held=False)
    assert bench.op_point(7) == OP_RESET

    # A refused OP_POINT write is not a write for the table commit
    error, _ = await bench.write(op_offset(7), point, strb=0x7)
    assert error == 1
    await bench.write(ctrl, 1)
    assert await bench.pending() == 0, "no applied OP_POINT write since reset"
    assert await bench.ctrl_reads() == COMMIT
    await bench.hold_at_boundary(held=False)
    assert await bench.ctrl_reads() == 0
    assert bench.monitor.cycles > 3 * EPOCH_CYCLES
    assert bench.monitor.ctrl_reads == 3


# ============================================================================
# Core rail settings and status
# ============================================================================
SEED_CORE_RAILS = 0x5EED_0A05

DVFS_CORE_OFFSET = BY_NAME["DVFS_CORE"].offset
DROPOUT_OFFSET = BY_NAME["DVFS_DROPOUT"].offset
TRIM_OFFSETS = BY_NAME["CORE_TRIM"].offsets()
CORE_STATUS = ("DVFS_CORE_REQ", "DVFS_CORE_UNCERTAIN", "DVFS_CORE_VCODE", "DVFS_CORE_CAUSE")


def expected_dvfs(image):
    return model.DVFS_CFG.unpack(model.expected_settings(image)["dvfs_cfg"])


async def engine_core_fields(bench):
    """DVFS core fields from the settings output and the trims as the engine takes them."""
    fields = bench.dvfs()
    trims = await bench.engine_trims()
    return {"core_trim": trims, **{name: fields[name] for name in ("dropout", "core_timeout", "core_slew")}}


def core_fields(image):
    fields = expected_dvfs(image)
    return {"core_trim": model.expected_trims(image),
            **{name: fields[name] for name in ("dropout", "core_timeout", "core_slew")}}


async def write_image(bench, image, offset, data, strb=0xF):
    """Write through the bench and apply the outcome the register map gives to image."""
    error, _ = await bench.write(offset, data, strb)
    expected_error, updated = model.write_outcome(image, offset, data, strb)
    assert error == expected_error, f"PSLVERR of the write to 0x{offset:03X}"
    return updated


@cocotb.test()
async def test_core_trim_commit_held(dut):
    """Trims and dropout wait for a table commit under commit_hold while DVFS_CORE commits at once."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_CORE_RAILS)
    reset = model.reset_image()
    image = dict(reset)

    dut.commit_hold.value = 1
    for offset in TRIM_OFFSETS:
        image = await write_image(bench, image, offset, rng.getrandbits(32))
    image = await write_image(bench, image, DROPOUT_OFFSET, rng.getrandbits(32))
    image = await write_image(bench, image, DVFS_CORE_OFFSET, rng.getrandbits(32))
    await bench.write_in_cycle(60, BY_NAME["CTRL"].offset, 1)
    assert await bench.pending() == 1, "trims and dropout make a table commit pending"
    assert await bench.ctrl_reads() == COMMIT | TABLE

    # The main bank takes DVFS_CORE at the first boundary, the table bank waits
    main_only = {offset: image[offset] if offset in model.MAIN_OFFSETS else value
                 for offset, value in reset.items()}
    for others in (True, False):
        await bench.hold_at_boundary(held=True, others=others)
        assert await engine_core_fields(bench) == core_fields(main_only)
        assert await bench.pending() == 1
        assert await bench.ctrl_reads() == TABLE

    await bench.hold_at_boundary(held=False, others=True)
    assert await engine_core_fields(bench) == core_fields(image)
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0
    for offset in TRIM_OFFSETS + [DROPOUT_OFFSET, DVFS_CORE_OFFSET]:
        assert await bench.read(offset) == (image[offset], 0)


@cocotb.test()
async def test_core_trim_counts_as_table_write(dut):
    """A trim or a dropout write alone makes a table commit pending, a refused one does not."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_CORE_RAILS + 1)
    ctrl = BY_NAME["CTRL"].offset
    image = model.reset_image()

    # Dropout alone, then each trim word alone
    for offset in [DROPOUT_OFFSET] + TRIM_OFFSETS:
        image = await write_image(bench, image, offset, rng.getrandbits(32))
        await bench.write(ctrl, 1)
        assert await bench.pending() == 1, f"write to 0x{offset:03X} counts as a table write"
        await bench.hold_at_boundary(held=False)
        assert await engine_core_fields(bench) == core_fields(image)
        assert await bench.pending() == 0

    # DVFS_CORE is in the main bank
    image = await write_image(bench, image, DVFS_CORE_OFFSET, rng.getrandbits(32))
    await bench.write(ctrl, 1)
    assert await bench.pending() == 0, "DVFS_CORE is not a table-bank register"
    await bench.hold_at_boundary(held=True)
    assert await engine_core_fields(bench) == core_fields(image)

    # Refused writes change nothing and are not table writes
    for offset in (TRIM_OFFSETS[2], DROPOUT_OFFSET):
        image = await write_image(bench, image, offset, rng.getrandbits(32),
                                  strb=rng.choice((0x0, 0x3, 0x7, 0xE)))
    await bench.write(ctrl, 1)
    assert await bench.pending() == 0, "a refused write is not a table write"
    await bench.hold_at_boundary(held=False)
    assert await engine_core_fields(bench) == core_fields(image)
    for offset in (TRIM_OFFSETS[2], DROPOUT_OFFSET):
        assert await bench.read(offset) == (image[offset], 0)


@cocotb.test()
async def test_core_trim_in_boundary_cycle(dut):
    """Trim and dropout writes in cycle 319 miss that edge and join the next table commit."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_CORE_RAILS + 2)
    ctrl = BY_NAME["CTRL"].offset
    trim = TRIM_OFFSETS[1]
    image = model.reset_image()

    # Table commit made on the edge of the write: the new trim waits for the next COMMIT
    image = await write_image(bench, image, trim, rng.getrandbits(32))
    await bench.write(ctrl, 1)
    old = dict(image)
    new = rng.getrandbits(32)
    await bench.write_in_cycle(319, trim, new)
    image[trim] = new
    assert await bench.cycle() == 0
    assert await engine_core_fields(bench) == core_fields(old)
    assert await bench.pending() == 0
    await bench.hold_at_boundary(held=False)
    assert await engine_core_fields(bench) == core_fields(old)
    await bench.write(ctrl, 1)
    assert await bench.pending() == 1, "the trim written in cycle 319 counts as written"
    await bench.hold_at_boundary(held=False)
    assert await engine_core_fields(bench) == core_fields(image)

    # Table commit held on the edge: the new dropout joins the pending commit
    committed = dict(image)
    image = await write_image(bench, image, TRIM_OFFSETS[3], rng.getrandbits(32))
    await bench.write(ctrl, 1)
    await bench.wait_epoch_cycle(300)
    dut.commit_hold.value = 1
    dropout = rng.getrandbits(6) | 1
    await bench.write_in_cycle(319, DROPOUT_OFFSET, dropout)
    image[DROPOUT_OFFSET] = dropout
    assert await bench.cycle() == 0
    dut.commit_hold.value = 0
    assert await engine_core_fields(bench) == core_fields(committed)
    assert await bench.pending() == 1
    await bench.hold_at_boundary(held=False)
    assert await engine_core_fields(bench) == core_fields(image)
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0


@cocotb.test()
async def test_core_status_registers(dut):
    """Each core's code, request, uncertain and cause bit reads from its place, and writes are refused."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED_CORE_RAILS + 3)
    offsets = [offset for name in CORE_STATUS for offset in BY_NAME[name].offsets()]

    # Walking bits find a core placed in the wrong lane, random words the rest
    patterns = [{"core_vcode": [1 << (n % 8) for n in range(model.NUM_CORES)],
                 "core_req": 1 << k, "core_uncertain": 1 << (31 - k), "core_cause": 1 << (k + 7) % 32}
                for k in (0, 9, 20)]
    patterns += [{"core_vcode": [rng.getrandbits(8) for _ in range(model.NUM_CORES)],
                  "core_req": rng.getrandbits(32), "core_uncertain": rng.getrandbits(32),
                  "core_cause": rng.getrandbits(32)} for _ in range(3)]
    for pattern in patterns:
        # The codes come from the pin loads, so the status field carries other values
        codes = pattern["core_vcode"]
        pattern["core_vcode"] = [code ^ 0xFF for code in codes]
        status = model.DVFS_STATUS.pack(pattern)
        bench.set_status("dvfs_status", status)
        for cluster in range(model.NUM_CLUSTERS):
            bench.engine.set_codes(cluster, codes[4 * cluster:4 * cluster + 4])
        await ClockCycles(dut.clk, model.NUM_CLUSTERS + 1)
        await FallingEdge(dut.clk)
        assert bench.engine.pins.codes == codes
        idle = [layout.unpack(0) for layout in (model.MARGIN_STATUS, model.DROOP_STATUS,
                                                 model.THERMAL_STATUS, model.POWER_STATUS,
                                                 model.LIMIT_STATUS)]
        expected = model.expected_status_registers(*idle, model.DVFS_STATUS.unpack(status), codes)
        for offset in offsets:
            value, error = await bench.read(offset)
            assert error == 0
            assert value == expected[offset], \
                f"0x{offset:03X} reads 0x{value:08X}, expected 0x{expected[offset]:08X}"

    # Read-only: a write is refused and the register still shows the unit
    for offset in offsets:
        error, _ = await bench.write(offset, 0xFFFF_FFFF)
        assert error == 1, f"write to read-only 0x{offset:03X}"
        value, _ = await bench.read(offset)
        assert value == expected[offset]
    bench.set_status("dvfs_status", 0)


# ============================================================================
# Core trim file and core-code copy
# ============================================================================
SEED_TRIM_FILE = 0x5EED_0C01
SEED_CODE_COPY = 0x5EED_0C02

CLUSTERS_PER_TRIM_WORD = model.TRIMS_PER_WORD // model.CORES_PER_CLUSTER
BOOT_CODE_WORD = model.core_word([model.BOOT_CORE_VCODE] * model.NUM_CORES, 0)


def trims_of(image, offset):
    """Trims of the cores of one CORE_TRIM word."""
    first = model.TRIMS_PER_WORD * TRIM_OFFSETS.index(offset)
    return model.expected_trims(image)[first:first + model.TRIMS_PER_WORD]


def word_trims(data):
    image = model.reset_image()
    image[TRIM_OFFSETS[0]] = data
    return trims_of(image, TRIM_OFFSETS[0])


async def setup_when(bench, ready):
    """Return in the middle of the first cycle whose engine clusters satisfy ready(trim, code).

    The clusters are those the engine names in that cycle, which becomes the
    setup phase of a transfer started at once."""
    dut = bench.dut
    while True:
        await FallingEdge(dut.clk)
        await Timer(1, unit="ns")
        if ready(int(dut.trim_cluster.value), int(dut.code_cluster.value)):
            return


async def trim_write_with_reads(bench, offset, data, access_named):
    """Write a trim word whose access phase falls in a cycle in which the engine names access_named."""
    await setup_when(bench, lambda trim, code: (trim + 1) % model.NUM_CLUSTERS == access_named)
    _, error, _ = await bench.transfer(offset, True, data)
    assert error == 0


@cocotb.test()
async def test_trim_slot_states(dut):
    """A trim word read by firmware and by the engine in every state of its slots, over three commits."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_TRIM_FILE)
    word, other = TRIM_OFFSETS[0], TRIM_OFFSETS[2]
    untouched = (TRIM_OFFSETS[1], TRIM_OFFSETS[3])
    values = [rng.getrandbits(32) for _ in range(5)]
    zero = [0] * model.TRIMS_PER_WORD

    async def expect(apb, engine, other_apb, other_engine):
        trims = await bench.engine_trims()
        assert await bench.read(word) == (apb, 0)
        assert trims[:model.TRIMS_PER_WORD] == engine
        assert await bench.read(other) == (other_apb, 0)
        assert trims[2 * model.TRIMS_PER_WORD:3 * model.TRIMS_PER_WORD] == other_engine
        for offset in untouched:
            assert await bench.read(offset) == (0, 0), "a word never written reads 0"
        assert trims[model.TRIMS_PER_WORD:2 * model.TRIMS_PER_WORD] == zero
        assert trims[3 * model.TRIMS_PER_WORD:] == zero

    # Not written since reset: both slots read the reset value
    await expect(0, zero, 0, zero)

    # Written, never committed: firmware reads the write, the engine the reset value
    await bench.write(word, values[0])
    await bench.write(other, values[1])
    await expect(values[0], zero, values[1], zero)

    # First commit, then written again: the engine keeps the committed slot
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    await expect(values[0], word_trims(values[0]), values[1], word_trims(values[1]))
    await bench.write(word, values[2])
    await expect(values[2], word_trims(values[0]), values[1], word_trims(values[1]))

    # Second commit flips the word back to its first slot, the other word keeps its slot
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    await expect(values[2], word_trims(values[2]), values[1], word_trims(values[1]))

    # Written twice before the third commit: the second write wins
    await bench.write(word, values[3])
    await bench.write(word, values[4])
    await expect(values[4], word_trims(values[2]), values[1], word_trims(values[1]))
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    await expect(values[4], word_trims(values[4]), values[1], word_trims(values[1]))
    assert bench.monitor.trim_reads > 3 * EPOCH_CYCLES


@cocotb.test()
async def test_trim_write_meets_engine_read(dut):
    """A trim write whose access phase or store cycles fall on the engine's read of its clusters."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_TRIM_FILE + 1)
    image = model.reset_image()

    # Every cluster named in the access cycle, for every word, with the word
    # active so that the stores meet reads of the slot in use
    for offset in TRIM_OFFSETS:
        image = await write_image(bench, image, offset, rng.getrandbits(32))
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    active = dict(image)
    for offset in TRIM_OFFSETS:
        for named in range(model.NUM_CLUSTERS):
            data = rng.getrandbits(32)
            await trim_write_with_reads(bench, offset, data, named)
            image[offset] = data
            assert await bench.read(offset) == (data, 0)
    assert await engine_core_fields(bench) == core_fields(active), "the writes wait for a commit"
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await engine_core_fields(bench) == core_fields(image)

    # Back-to-back writes of one word while the engine reads it
    for named in range(model.NUM_CLUSTERS):
        offset = TRIM_OFFSETS[named // CLUSTERS_PER_TRIM_WORD]
        for _ in range(3):
            image = await write_image(bench, image, offset, rng.getrandbits(32))
        await trim_write_with_reads(bench, offset, 0, named)
        image[offset] = 0
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await engine_core_fields(bench) == core_fields(image)
    assert bench.monitor.trim_reads > 3 * EPOCH_CYCLES


@cocotb.test()
async def test_trim_write_in_boundary_cycles(dut):
    """Trim writes in cycles 318 and 319 of their commit, with the engine in every phase."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_TRIM_FILE + 2)
    image = model.reset_image()

    for phase in range(model.NUM_CLUSTERS):
        offset = TRIM_OFFSETS[phase % len(TRIM_OFFSETS)]

        # Written in cycle 318 with a table commit pending: the write joins the
        # commit, and its second store falls after the edge that makes it active
        image = await write_image(bench, image, offset, rng.getrandbits(32))
        await commit_now(bench)
        bench.engine.trim_phase = phase
        late = rng.getrandbits(32)
        await bench.write_in_cycle(318, offset, late)
        image[offset] = late
        assert await bench.cycle() == 319
        assert await bench.cycle() == 0
        assert await bench.pending() == 0
        assert await engine_core_fields(bench) == core_fields(image), f"phase {phase}"

        # Written in cycle 319 of a commit of the same word: the write waits
        image = await write_image(bench, image, offset, rng.getrandbits(32))
        await commit_now(bench)
        boundary = rng.getrandbits(32)
        await bench.write_in_cycle(319, offset, boundary)
        assert await bench.cycle() == 0
        assert await bench.pending() == 0
        assert await engine_core_fields(bench) == core_fields(image), f"phase {phase}"
        image[offset] = boundary
        assert await bench.read(offset) == (boundary, 0)
        await commit_now(bench)
        await bench.hold_at_boundary(held=False)
        assert await engine_core_fields(bench) == core_fields(image), f"phase {phase}"
    assert bench.monitor.trim_reads > 8 * EPOCH_CYCLES


@cocotb.test()
async def test_core_codes_after_reset(dut):
    """DVFS_CORE_VCODE read in the first cycles out of reset, before and after its first load."""
    bench = Bench(dut)
    await bench.start()
    engine = bench.engine
    for cluster in range(model.NUM_CLUSTERS):
        engine.set_codes(cluster, [16 * cluster + i + 1 for i in range(model.CORES_PER_CLUSTER)])

    async def reset_and_read(offset, setup_cycle):
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        for _ in range(setup_cycle + 1):
            await FallingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert bench.epoch_cycle() == setup_cycle
        loaded = [engine.code_cluster(engine.count - k) for k in range(1, setup_cycle + 1)]
        data, error, _ = await bench.transfer(offset, False)
        assert error == 0
        return data, loaded

    # Set up in cycle 0: boot codes, nothing has loaded yet
    for cluster, offset in enumerate(CODE_OFFSETS):
        data, loaded = await reset_and_read(offset, 0)
        assert loaded == []
        assert data == BOOT_CODE_WORD, f"cluster {cluster} in cycle 0"

    # Set up in cycles 1 to 3: the clusters loaded so far read their new codes
    reads = {"loaded": 0, "boot": 0}
    for setup_cycle in (1, 2, 3):
        for cluster, offset in enumerate(CODE_OFFSETS):
            data, loaded = await reset_and_read(offset, setup_cycle)
            if cluster in loaded:
                assert data == model.core_word(engine.targets, cluster)
                reads["loaded"] += 1
            else:
                assert data == BOOT_CODE_WORD
                reads["boot"] += 1
    assert reads["loaded"] == 6 and reads["boot"] == 18
    assert engine.code_reads == 4 * model.NUM_CLUSTERS


@cocotb.test()
async def test_core_codes_around_load(dut):
    """DVFS_CORE_VCODE read in the load cycle of its cluster and in the cycles after, codes changing."""
    bench = Bench(dut)
    await bench.start()
    engine = bench.engine
    rng = random.Random(SEED_CODE_COPY)

    def new_codes():
        return [rng.getrandbits(8) for _ in range(model.CORES_PER_CLUSTER)]

    # Read each cluster with the load that changes its codes k cycles after
    # the setup phase: in the access phase, in the setup phase (the load
    # cycle) and one to three cycles before it
    for cluster, offset in enumerate(CODE_OFFSETS):
        for k in (1, 0, -1, -2, -3):
            await setup_when(bench, lambda trim, code: (code + 1) % model.NUM_CLUSTERS == cluster)
            before = engine.pins.word(cluster)
            engine.set_codes(cluster, new_codes())
            after = model.core_word(engine.targets, cluster)
            for _ in range(1 - k):
                await FallingEdge(dut.clk)
                await Timer(1, unit="ns")
            data, error, _ = await bench.transfer(offset, False)
            assert error == 0
            assert data == (before if k >= 0 else after), f"cluster {cluster}, load {k} cycles on"

    # Random codes every cycle and back-to-back reads of random clusters
    async def churn(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            engine.set_codes(rng.randrange(model.NUM_CLUSTERS), new_codes())

    task = cocotb.start_soon(churn(4 * EPOCH_CYCLES))
    for _ in range(600):
        await FallingEdge(dut.clk)
        await bench.transfer(rng.choice(CODE_OFFSETS), False)
    await task
    dut._log.info("%d core-code reads checked against the pins", engine.code_reads)
    assert engine.code_reads == 5 * model.NUM_CLUSTERS + 600


# ============================================================================
# Settings register files
# ============================================================================
SEED_FILES_RANDOM = 0x5EED_0B01
SEED_FILES_DIRECTED = 0x5EED_0B02

LNS_ZERO = regmap.LNS_ZERO
LNS_ONE = 0
FILE_OFFSETS = {"power": model.POWER_FILE_OFFSETS, "limit": model.LIMIT_FILE_OFFSETS}


class UnitReader:
    """Drives one settings read port from just after each clock edge and records its data."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.word = None
        self.log = []

    def drive(self, word):
        dut = self.bench.dut
        getattr(dut, f"{self.port}_set_read").value = int(word is not None)
        getattr(dut, f"{self.port}_set_addr").value = 0 if word is None else word
        self.word = word

    async def hold(self, word, first_cycle, last_cycle):
        """Read word in every epoch cycle from first_cycle to last_cycle, both included.

        Returns (epoch cycle of the read, data) per read."""
        bench = self.bench
        await bench.wait_epoch_cycle((first_cycle - 1) % EPOCH_CYCLES)
        await RisingEdge(bench.dut.clk)
        self.drive(word)
        reads = []
        while True:
            await FallingEdge(bench.dut.clk)
            cycle = bench.epoch_cycle()
            if reads:
                reads[-1] = (reads[-1][0], int(getattr(bench.dut, f"{self.port}_set_data").value))
            if self.word is None:
                return reads
            reads.append((cycle, None))
            await RisingEdge(bench.dut.clk)
            if cycle == last_cycle:
                self.drive(None)

    async def random_run(self, rng, cycles, words, share):
        """Random reads, holding a word for runs of cycles, for the given number of cycles."""
        dut = self.bench.dut
        word = 0
        run = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            if run == 0:
                word = rng.randrange(words)
                run = rng.choice((1, 1, 2, 3, 6, 12))
            run -= 1
            self.drive(word if rng.random() < share else None)
            share_word = word
            self.current = share_word
        await RisingEdge(dut.clk)
        self.drive(None)


def data_of(reads, cycle):
    return [data for read_cycle, data in reads if read_cycle == cycle]


async def commit_now(bench):
    error, _ = await bench.write(BY_NAME["CTRL"].offset, 1)
    assert error == 0


@cocotb.test()
async def test_files_random(dut):
    """Random APB traffic and commits with random unit reads on both ports, checked against the models."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_FILES_RANDOM)
    readers = {port: UnitReader(bench, port) for port in SET_PORTS}
    for reader in readers.values():
        reader.current = 0
    other_settings = [offset for register, offset in settings_offsets(("RW", "RWS"))
                      if offset not in model.POWER_FILE_OFFSETS + model.LIMIT_FILE_OFFSETS
                      and register.name != "IRQ_ENABLE"]
    cycles = 14 * EPOCH_CYCLES
    tasks = [cocotb.start_soon(readers["power"].random_run(rng, cycles, 2, 0.5)),
             cocotb.start_soon(readers["limit"].random_run(rng, cycles, 16, 0.8))]

    def file_offset():
        # Mostly the word that a unit reads now, so writes meet reads
        port = rng.choice(SET_PORTS)
        if rng.random() < 0.6:
            return FILE_OFFSETS[port][readers[port].current]
        return rng.choice(FILE_OFFSETS[port])

    resets = 0
    while bench.monitor.cycles < cycles - 40:
        # Reset twice in mid-traffic, with both ports reading
        if bench.monitor.cycles > (resets + 1) * 5 * EPOCH_CYCLES:
            await bench.reset(cycles=rng.randrange(1, 4))
            resets += 1
        # Aim some transfers at cycles 318 and 319
        if 290 <= bench.epoch_cycle() < 314 and rng.random() < 0.2:
            await bench.wait_epoch_cycle(rng.choice((315, 316, 317)))
        choice = rng.random()
        if choice < 0.40:
            await bench.write(file_offset(), rng.getrandbits(32))
        elif choice < 0.62:
            await bench.read(file_offset())
        elif choice < 0.70:
            await commit_now(bench)
        elif choice < 0.76:
            await bench.read(rng.choice(other_settings + [model.CTRL_OFFSET]))
        elif choice < 0.80:
            await bench.write(rng.choice(other_settings), rng.getrandbits(32))
        elif choice < 0.84:
            error, _ = await bench.write(file_offset(), rng.getrandbits(32),
                                         strb=rng.choice((0x0, 0x3, 0x7, 0xE)))
            assert error == 1
        else:
            await ClockCycles(dut.clk, rng.randrange(1, 6))
    for task in tasks:
        await task

    assert resets == 2
    dut._log.info("%d unit reads and %d settings reads checked", bench.monitor.unit_reads,
                  bench.monitor.settings_reads)
    assert bench.monitor.unit_reads > cycles, "both ports read throughout"
    assert bench.monitor.settings_reads > 250


@cocotb.test()
async def test_file_write_meets_unit_read(dut):
    """A write that meets a unit read of its word changes nothing a unit or firmware reads."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_FILES_DIRECTED)
    reader = UnitReader(bench, "limit")
    limit_short = BY_NAME["LIMIT_SHORT"].offset
    values = [rng.getrandbits(17) for _ in range(6)]

    # Mid-epoch, no commit pending: the unit keeps the reset value
    task = cocotb.start_soon(reader.hold(LSET_LIMIT, 100, 110))
    await bench.write_in_cycle(104, limit_short, values[0])
    reads = await task
    assert all(data == LNS_ZERO for _, data in reads)
    assert await bench.read(limit_short) == (values[0], 0)
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.limit(0) == values[0]

    # Access in cycle 318 with a commit pending, read in 317 to 2
    await commit_now(bench)
    task = cocotb.start_soon(reader.hold(LSET_LIMIT, 317, 2))
    await bench.write_in_cycle(318, limit_short, values[1])
    reads = await task
    for cycle in (317, 318, 319):
        assert data_of(reads, cycle) == [values[0]], f"old value read in cycle {cycle}"
    for cycle in (0, 1, 2):
        assert data_of(reads, cycle) == [values[1]], f"committed value read in cycle {cycle}"
    assert await bench.read(limit_short) == (values[1], 0)

    # Access in cycle 319 with a commit pending for an earlier write of the same word
    await bench.write(limit_short, values[2])
    await commit_now(bench)
    task = cocotb.start_soon(reader.hold(LSET_LIMIT, 318, 3))
    await bench.write_in_cycle(319, limit_short, values[3])
    reads = await task
    assert data_of(reads, 319) == [values[1]], "the ending epoch's setting is read in cycle 319"
    for cycle in (0, 1, 2, 3):
        assert data_of(reads, cycle) == [values[2]], "the write in cycle 319 joins the next commit"
    assert await bench.read(limit_short) == (values[3], 0)
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.limit(0) == values[3]

    # Access in cycle 319 without a commit pending
    task = cocotb.start_soon(reader.hold(LSET_LIMIT, 318, 1))
    await bench.write_in_cycle(319, limit_short, values[4])
    reads = await task
    assert all(data == values[3] for _, data in reads)
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.limit(0) == values[4]
    assert bench.monitor.unit_reads > 25


@cocotb.test()
async def test_file_consecutive_reads(dut):
    """A unit reads one word for many cycles while second writes arrive, also across a commit."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_FILES_DIRECTED + 1)
    reader = UnitReader(bench, "limit")
    weight = BY_NAME["WEIGHT"].offset + 4 * 3
    values = [rng.getrandbits(17) for _ in range(5)]

    # Two writes while the word is read without a break, then a commit
    task = cocotb.start_soon(reader.hold(LSET_WEIGHT + 3, 200, 215))
    await bench.write_in_cycle(203, weight, values[0])
    await bench.write_in_cycle(207, weight, values[1])
    reads = await task
    assert all(data == LNS_ONE for _, data in reads)
    assert await bench.read(weight) == (values[1], 0)
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.unit_read("limit", LSET_WEIGHT + 3) == values[1]

    # Buffered across the boundary, then a write to the other slot
    await commit_now(bench)
    task = cocotb.start_soon(reader.hold(LSET_WEIGHT + 3, 316, 12))
    await bench.write_in_cycle(317, weight, values[2])
    await bench.write_in_cycle(3, weight, values[3])
    await bench.write_in_cycle(7, weight, values[4])
    reads = await task
    for cycle in (316, 317, 318, 319):
        assert data_of(reads, cycle) == [values[1]]
    for cycle in range(0, 13):
        assert data_of(reads, cycle) == [values[2]], f"forwarded active slot in cycle {cycle}"
    assert await bench.read(weight) == (values[4], 0)
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.unit_read("limit", LSET_WEIGHT + 3) == values[4]

    # Power file, written in cycle 319 while read with a commit pending
    power = UnitReader(bench, "power")
    log_c = BY_NAME["POWER_LOG_C"].offset
    await bench.write(log_c, values[0])
    await commit_now(bench)
    task = cocotb.start_soon(power.hold(PSET_LOG_C, 319, 1))
    await bench.write_in_cycle(319, log_c, values[1])
    reads = await task
    assert data_of(reads, 319) == [LNS_ZERO]
    assert data_of(reads, 0) == data_of(reads, 1) == [values[0]]
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.unit_read("power", PSET_LOG_C) == values[1]
    assert await bench.unit_read("power", PSET_LEAK_A) == LNS_ZERO


@cocotb.test()
async def test_file_reset_values(dut):
    """Words never written read their reset values, and two writes before a commit keep the second."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_FILES_DIRECTED + 2)

    for port, offsets in FILE_OFFSETS.items():
        for word, offset in enumerate(offsets):
            reset = BY_NAME_OFFSET[offset].reset()
            assert await bench.unit_read(port, word) == reset, f"{port} word {word} after reset"
            assert await bench.read(offset) == (reset, 0)

    gain = BY_NAME["LIMIT_GAIN"].offset
    first, second, third = (rng.getrandbits(32) for _ in range(3))
    await bench.write(gain, first)
    await bench.write(gain, second)
    assert await bench.read(gain) == (second & 0xFFF, 0)
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.unit_read("limit", LSET_GAIN) == second & 0xFFF
    await bench.write(gain, third)
    assert await bench.read(gain) == (third & 0xFFF, 0)
    assert await bench.unit_read("limit", LSET_GAIN) == second & 0xFFF
    for word in range(16):
        if word != LSET_GAIN:
            offset = model.LIMIT_FILE_OFFSETS[word]
            assert await bench.unit_read("limit", word) == BY_NAME_OFFSET[offset].reset()


@cocotb.test()
async def test_file_reset_mid_traffic(dut):
    """Reset with a write buffered and reads in flight leaves only reset values."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_FILES_DIRECTED + 3)
    reader = UnitReader(bench, "limit")
    alpha = BY_NAME["ALPHA_LONG"].offset
    word = 3
    values = [rng.getrandbits(17) for _ in range(3)]

    await bench.write(alpha, values[0])
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.unit_read("limit", word) == values[0]

    # A second write waits in the buffer while the word is read, then reset
    await commit_now(bench)
    task = cocotb.start_soon(reader.hold(word, 50, 70))
    await bench.write_in_cycle(55, alpha, values[1])
    await bench.wait_epoch_cycle(60)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    await task
    reader.drive(None)
    assert await bench.unit_read("limit", word) == LNS_ZERO
    assert await bench.read(alpha) == (LNS_ZERO, 0)
    assert await bench.ctrl_reads() == 0
    await bench.hold_at_boundary(held=False)
    assert await bench.unit_read("limit", word) == LNS_ZERO, "no write survives reset"

    await bench.write(alpha, values[2])
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)
    assert await bench.unit_read("limit", word) == values[2]


@cocotb.test()
async def test_file_first_cycle_after_reset(dut):
    """A unit read and an APB transfer in the first cycle out of reset."""
    bench = BankBench(dut)
    await bench.start()
    rng = random.Random(SEED_FILES_DIRECTED + 4)
    keep = BY_NAME["KEEP_SHORT"].offset
    leak = BY_NAME["POWER_LEAK_A"].offset
    values = [rng.getrandbits(17) for _ in range(2)]

    await bench.write(keep, values[0])
    await commit_now(bench)
    await bench.hold_at_boundary(held=False)

    # A unit read and an APB write set up in the first cycle out
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert bench.epoch_cycle() == 0
    assert int(dut.pready.value) == 0
    read_task = cocotb.start_soon(bench.unit_read("limit", 4))
    _, error, cycle = await bench.transfer(leak, True, values[1])
    assert (error, cycle) == (0, 1)
    assert await read_task == LNS_ONE
    assert await bench.read(leak) == (values[1], 0)
    assert await bench.read(keep) == (LNS_ONE, 0)

    # An APB read set up in the first cycle out
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    data, error, cycle = await bench.transfer(leak, False)
    assert (data, error, cycle) == (LNS_ZERO, 0, 1)
    assert await bench.unit_read("power", PSET_LEAK_A) == LNS_ZERO
