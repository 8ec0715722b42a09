"""ptr_ram tests on flop and macro builds, with backdoor access."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from prim_common import start_harness

MACRO_DEPTH = 2048
MACRO_WIDTH = 39
FLOP_LIMIT = 4096


class RamPort:
    """Front door and backdoor of one ptr_ram instance in the harness."""

    def __init__(self, dut, name, depth, width):
        self.dut = dut
        self.name = name
        self.depth = depth
        self.width = width
        self.ram = getattr(dut, f"u_{name}")
        self.uses_flops = depth * width <= FLOP_LIMIT
        self.columns = -(-width // MACRO_WIDTH)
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

    def macro_word(self, address, column):
        row = address // MACRO_DEPTH
        macro = self.ram.g_macro.g_row[row].g_col[column].u_macro
        return macro.mem[address % MACRO_DEPTH]

    def peek(self, address):
        if self.uses_flops:
            return self.ram.g_flop.mem[address].value.to_unsigned()
        word = 0
        for column in range(self.columns):
            part = self.macro_word(address, column).value.to_unsigned()
            word |= part << (column * MACRO_WIDTH)
        return word & self.mask

    def poke(self, address, value):
        if self.uses_flops:
            self.ram.g_flop.mem[address].value = value
            return
        for column in range(self.columns):
            part = (value >> (column * MACRO_WIDTH)) & ((1 << MACRO_WIDTH) - 1)
            self.macro_word(address, column).value = part

    def pad_bits(self, address):
        """Return the pad bits of the last macro column, which must stay zero."""
        if self.uses_flops or self.width == self.columns * MACRO_WIDTH:
            return 0
        last = self.columns - 1
        used = self.width - last * MACRO_WIDTH
        return self.macro_word(address, last).value.to_unsigned() >> used


def interesting_addresses(depth):
    """Return the ends of the array and both sides of every macro row edge."""
    picks = {0, 1, depth - 1, depth - 2}
    for edge in range(MACRO_DEPTH, depth, MACRO_DEPTH):
        picks.update({edge - 1, edge})
    return sorted(a for a in picks if 0 <= a < depth)


async def check_ram(dut, name, depth, width, operations):
    ram = RamPort(dut, name, depth, width)
    kind = "flops" if ram.uses_flops else f"{ram.columns} macro columns"
    dut._log.info("%s: %d x %d built from %s", name, depth, width, kind)

    # Take the random start-up contents as the model
    model = {address: ram.peek(address) for address in range(depth)}

    # Write by front door and check by backdoor
    addresses = interesting_addresses(depth) + random.sample(range(depth), min(depth, 64))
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


@cocotb.test()
async def ram_flop_16x39(dut):
    await start_harness(dut)
    await check_ram(dut, "ram16", 16, 39, 2000)


@cocotb.test()
async def ram_flop_64x64(dut):
    await start_harness(dut)
    await check_ram(dut, "ram64", 64, 64, 2000)


@cocotb.test()
async def ram_macro_1024x39(dut):
    await start_harness(dut)
    await check_ram(dut, "ram1024", 1024, 39, 3000)


@cocotb.test()
async def ram_macro_2560x41(dut):
    await start_harness(dut)
    await check_ram(dut, "ram2560", 2560, 41, 3000)


@cocotb.test()
async def ram_macro_4096x78(dut):
    await start_harness(dut)
    await check_ram(dut, "ram4096", 4096, 78, 3000)
