# ============================================================================
# test_regs.py : register block and APB slave unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

import regs_model as model
from regs_model import BY_NAME, regmap

SEED_READBACK = 0x5EED_0A01
SEED_STATUS = 0x5EED_0A02
SEED_COMMIT = 0x5EED_0A03
SEED_BANKS = 0x5EED_0A04

EPOCH_CYCLES = 320
CLOCK_NS = 10

STATUS_PORTS = ("margin_status", "droop_status", "thermal_status", "power_status", "limit_status",
                "dvfs_status", "lns_status", "log_level", "log_drop")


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
        for name in STATUS_PORTS:
            getattr(dut, name).value = 0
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

        error, _ = await bench.write(BY_NAME["CTRL"].offset, 1)
        assert error == 0
        await bench.wait_epoch_cycle(0)
        for name in model.COMPUTATION_STRUCTS:
            assert bench.output(name) == expected[name], f"{name} after commit"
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

    def limits():
        return model.LIMIT_CFG.unpack(bench.output("limit_cfg"))["limit"]

    # Commit written mid-epoch
    first = rng.getrandbits(17)
    await bench.write(limit_short, first)
    await bench.wait_epoch_cycle(100)
    _, _, cycle = await bench.transfer(ctrl, True, 1)
    assert cycle == 101
    value, _ = await bench.read(ctrl)
    assert value == 1
    await bench.wait_epoch_cycle(319)
    assert limits()[0] == regmap.LNS_ZERO, "active copy holds until the boundary"
    assert await bench.cycle() == 0
    assert limits()[0] == first, "active copy loads on the boundary edge"
    value, _ = await bench.read(ctrl)
    assert value == 0

    # Commit written in cycle 319 waits a whole epoch
    second = rng.getrandbits(17)
    await bench.write(limit_short, second)
    await bench.wait_epoch_cycle(318)
    _, _, cycle = await bench.transfer(ctrl, True, 1)
    assert cycle == 319
    assert await bench.cycle() == 0
    assert limits()[0] == first, "a commit accepted in cycle 319 skips this boundary"
    value, _ = await bench.read(ctrl)
    assert value == 1
    await bench.wait_epoch_cycle(319)
    assert limits()[0] == first
    assert await bench.cycle() == 0
    assert limits()[0] == second

    # Programming write in cycle 319 with a commit pending joins the next commit
    third = rng.getrandbits(17)
    fourth = rng.getrandbits(17)
    await bench.write(limit_long, third)
    await bench.write(ctrl, 1)
    await bench.wait_epoch_cycle(318)
    _, _, cycle = await bench.transfer(limit_long, True, fourth)
    assert cycle == 319
    assert await bench.cycle() == 0
    assert limits()[1] == third, "a programming write in cycle 319 is not copied"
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
    assert limits()[1] == fourth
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
                 "DVFS_STATE", "THERMAL_TEMP"):
        await bench.apb.write(BY_NAME[name].offset, 0xFFFF_FFFF, error_expected=True)
    value = await bench.apb.read(BY_NAME["ID"].offset)
    assert value == BY_NAME["ID"].reset()

    # Partial strobes are refused on every kind of writable register
    for name in ("DROOP_TIMING", "WEIGHT", "CTRL", "IRQ_ENABLE", "IRQ_STATUS", "DROOP_COUNT",
                 "SENSOR_INVALID"):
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
            values["power_status"], values["limit_status"], values["dvfs_status"])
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
    """Checks the computation settings and commit_pending against the commit model every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.model = model.CommitModel()
        self.cycles = 0
        self.ctrl_reads = 0

    def check(self):
        dut = self.dut
        expected = self.model.settings()
        for name in model.COMPUTATION_STRUCTS:
            assert int(getattr(dut, name).value) == expected[name], \
                f"{name} differs from the commit model after {self.cycles} cycles"
        assert int(dut.commit_pending.value) == int(self.model.table_pending), \
            f"commit_pending differs from the commit model after {self.cycles} cycles"

    async def run(self):
        dut = self.dut
        setup_ctrl = self.model.ctrl()
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            in_reset = not int(dut.rst_n.value)
            if in_reset:
                self.model.assert_reset()
            self.check()

            # Read data is taken in the setup phase, one cycle before the access phase
            offset = None
            data = 0
            access = int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value)
            if access and not int(dut.pwrite.value) and int(dut.paddr.value) == model.CTRL_OFFSET:
                assert int(dut.prdata.value) == setup_ctrl, \
                    f"CTRL read differs from the commit model after {self.cycles} cycles"
                self.ctrl_reads += 1
            setup_ctrl = self.model.ctrl()
            if access and int(dut.pwrite.value) and int(dut.pstrb.value) == model.FULL_STROBE:
                offset = int(dut.paddr.value)
                data = int(dut.pwdata.value)
            self.model.step(in_reset, bool(int(dut.epoch_last.value)),
                            bool(int(dut.commit_hold.value)), offset, data)
            self.cycles += 1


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

    def limits(self):
        return model.LIMIT_CFG.unpack(self.output("limit_cfg"))["limit"]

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
    assert bench.limits()[0] == limit, "main bank loads while the hold is high"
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
        assert bench.limits()[1] == limit, "main bank loads at the first boundary"
        assert bench.op_point(3) == OP_RESET, "table bank waits while held"
        assert await bench.pending() == 1
        assert await bench.ctrl_reads() == TABLE, "TABLE reads 1 until the table commits"

    # Released in cycle 319 only
    await bench.hold_at_boundary(held=False, others=True)
    assert bench.op_point(3) == point
    assert await bench.pending() == 0
    assert await bench.ctrl_reads() == 0
    assert bench.limits()[1] == limit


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
    assert bench.limits()[0] == regmap.LNS_ZERO
    assert bench.op_point(0) == OP_RESET
    assert await bench.pending() == 1
    assert await bench.ctrl_reads() == COMMIT | TABLE
    await bench.hold_at_boundary(held=False)
    assert bench.limits()[0] == first_limit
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
    assert bench.limits()[0] == second_limit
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
    assert bench.limits()[1] == third_limit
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
    assert bench.limits()[0] == limit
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
    assert bench.limits()[0] == limit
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
