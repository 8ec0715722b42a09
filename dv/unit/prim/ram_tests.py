"""ptr_ram tests on flop and macro builds, with backdoor access."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.ram_backdoor import RamBackdoor
from prim_common import start_harness



class RamPort:
    """Front door and backdoor of one ptr_ram instance in the harness."""

    def __init__(self, dut, name, depth, width):
        self.dut = dut
        self.name = name
        self.depth = depth
        self.width = width
        self.backdoor = RamBackdoor(getattr(dut, f"u_{name}"))
        self.uses_flops = self.backdoor.macro is None
        self.mask = (1 << width) - 1

    def port(self, signal):
        return getattr(self.dut, f"{self.name}_{signal}")

    def drive(self, en, we, addr, wdata):
        self.port("en").value = en
        self.port("we").value = we
        self.port("addr").value = addr
        self.port("wdata").value = wdata

    def rdata(self):
        return self.port("rdata").value.to_unsigned()

    def peek(self, address):
        return self.backdoor.read(address) & self.mask

    def poke(self, address, value):
        self.backdoor.write(address, value)

    def pad_bits(self, address):
        """Return the pad bits of the last macro column, which must stay zero."""
        return self.backdoor.read(address) >> self.width

    def describe(self):
        if self.uses_flops:
            return "flops"
        macro = f"{self.backdoor.macro_depth}x{self.backdoor.macro_width}"
        return f"{self.backdoor.rows} x {self.backdoor.columns} fakeram7_{macro} macros"


def interesting_addresses(depth, macro_depth):
    """Return the ends of the array and both sides of every macro row edge."""
    picks = {0, 1, depth - 1, depth - 2}
    for edge in range(macro_depth, depth, macro_depth):
        picks.update({edge - 1, edge})
    return sorted(a for a in picks if 0 <= a < depth)


async def check_read_after_write(dut, ram, addresses):
    """Read each word in the cycle after its write, then hold it over idle cycles."""
    for address in addresses:
        value = random.getrandbits(ram.width)
        await FallingEdge(dut.clk)
        ram.drive(1, 1, address, value)
        await FallingEdge(dut.clk)
        ram.drive(1, 0, address, random.getrandbits(ram.width))
        await FallingEdge(dut.clk)
        ram.drive(0, random.getrandbits(1), address ^ 1, random.getrandbits(ram.width))
        got = ram.rdata()
        assert got == value, f"{ram.name}: read after write of {address:#x} gave {got:#x}, expected {value:#x}"
        await FallingEdge(dut.clk)
        assert ram.rdata() == value, f"{ram.name}: rdata of {address:#x} not held while idle"
        assert ram.peek(address) == value, f"{ram.name}: backdoor word {address:#x} differs after write"
    ram.drive(0, 0, 0, 0)
    dut._log.info("%s: %d reads right after their writes match", ram.name, len(addresses))


async def check_ram(dut, name, depth, width, operations, macro=None):
    ram = RamPort(dut, name, depth, width)
    dut._log.info("%s: %d x %d built from %s", name, depth, width, ram.describe())
    built = None if ram.uses_flops else f"{ram.backdoor.macro_depth}x{ram.backdoor.macro_width}"
    assert built == macro, f"{name}: built from {ram.describe()}, expected {macro or 'flops'}"

    # Take the random start-up contents as the model
    model = {address: ram.peek(address) for address in range(depth)}

    # Write by front door and check by backdoor
    addresses = interesting_addresses(depth, ram.backdoor.macro_depth) + random.sample(range(depth), min(depth, 64))
    for address in addresses:
        await FallingEdge(dut.clk)
        model[address] = random.getrandbits(width)
        ram.drive(1, 1, address, model[address])
    await FallingEdge(dut.clk)
    ram.drive(0, 0, 0, 0)
    await FallingEdge(dut.clk)
    for address in addresses:
        assert ram.peek(address) == model[address], f"{name}: backdoor word {address:#x} differs"
        assert ram.pad_bits(address) == 0, f"{name}: pad bits of word {address:#x} not zero"
    dut._log.info("%s: %d front-door writes seen by backdoor", name, len(addresses))

    # Write by backdoor and check by front door
    for address in addresses:
        model[address] = random.getrandbits(width)
        ram.poke(address, model[address])
    for address in addresses:
        await FallingEdge(dut.clk)
        ram.drive(1, 0, address, random.getrandbits(width))
        await FallingEdge(dut.clk)
        ram.drive(0, 0, 0, 0)
        assert ram.rdata() == model[address], f"{name}: read of backdoor word {address:#x} differs"
    dut._log.info("%s: %d backdoor writes seen by front door", name, len(addresses))

    # Run random reads, writes and idle cycles
    expected = None
    reads = 0
    for _ in range(operations):
        await FallingEdge(dut.clk)
        if expected is not None:
            got = ram.rdata()
            assert got == expected, f"{name}: rdata {got:#x}, expected {expected:#x}"
        choice = random.random()
        address = random.choice(addresses) if random.random() < 0.5 else random.randrange(depth)
        if choice < 0.35:
            ram.drive(1, 0, address, random.getrandbits(width))
            expected = model[address]
            reads += 1
        elif choice < 0.7:
            model[address] = random.getrandbits(width)
            ram.drive(1, 1, address, model[address])
            expected = None
        else:
            ram.drive(0, random.getrandbits(1), address, random.getrandbits(width))
    await FallingEdge(dut.clk)
    if expected is not None:
        assert ram.rdata() == expected, f"{name}: last rdata differs"
    ram.drive(0, 0, 0, 0)
    dut._log.info("%s: %d random operations with %d reads match the model", name, operations, reads)

    await check_read_after_write(dut, ram, interesting_addresses(depth, ram.backdoor.macro_depth))


@cocotb.test()
async def ram_flop_16x39(dut):
    await start_harness(dut)
    await check_ram(dut, "ram16", 16, 39, 2000)


@cocotb.test()
async def ram_flop_512x8(dut):
    await start_harness(dut)
    await check_ram(dut, "ram512", 512, 8, 2000)


@cocotb.test()
async def ram_small_macro_32x78(dut):
    await start_harness(dut)
    await check_ram(dut, "ram32", 32, 78, 2000, "64x21")


@cocotb.test()
async def ram_small_macro_64x39(dut):
    await start_harness(dut)
    await check_ram(dut, "ram64x39", 64, 39, 2000, "64x21")


@cocotb.test()
async def ram_small_macro_64x64(dut):
    await start_harness(dut)
    await check_ram(dut, "ram64", 64, 64, 2000, "64x21")


@cocotb.test()
async def ram_medium_macro_128x36(dut):
    await start_harness(dut)
    await check_ram(dut, "ram128", 128, 36, 2000, "256x32")


@cocotb.test()
async def ram_medium_macro_256x80(dut):
    await start_harness(dut)
    await check_ram(dut, "ram256", 256, 80, 3000, "256x32")


@cocotb.test()
async def ram_macro_1024x39(dut):
    await start_harness(dut)
    await check_ram(dut, "ram1024", 1024, 39, 3000, "2048x39")


@cocotb.test()
async def ram_macro_2560x41(dut):
    await start_harness(dut)
    await check_ram(dut, "ram2560", 2560, 41, 3000, "2048x39")


@cocotb.test()
async def ram_macro_4096x78(dut):
    await start_harness(dut)
    await check_ram(dut, "ram4096", 4096, 78, 3000, "2048x39")
