"""ptr_regfile tests on macro and flop builds, with backdoor access."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from prim_common import start_harness


class RegfilePort:
    """Both ports and the backdoor of one ptr_regfile instance in the harness."""

    def __init__(self, dut, name, depth, width, macro):
        self.dut = dut
        self.name = name
        self.depth = depth
        self.width = width
        regfile = getattr(dut, f"u_{name}")
        self.mem = regfile.g_macro.u_macro.mem if macro else regfile.g_flop.mem

    def port(self, signal):
        return getattr(self.dut, f"{self.name}_{signal}")

    def drive_write(self, we, addr, wdata):
        self.port("we").value = we
        self.port("waddr").value = addr
        self.port("wdata").value = wdata

    def drive_read(self, re, addr):
        self.port("re").value = re
        self.port("raddr").value = addr

    def rdata(self):
        return self.port("rdata").value.to_unsigned()

    def peek(self, address):
        return self.mem[address].value.to_unsigned()

    def poke(self, address, value):
        self.mem[address].value = value


async def check_regfile(dut, name, depth, width, macro, operations):
    regfile = RegfilePort(dut, name, depth, width, macro)
    dut._log.info("%s: %d x %d built from %s", name, depth, width, "the macro" if macro else "flops")

    # Write every word by front door and check by backdoor
    model = {}
    for address in range(depth):
        await FallingEdge(dut.clk)
        model[address] = random.getrandbits(width)
        regfile.drive_write(1, address, model[address])
    await FallingEdge(dut.clk)
    regfile.drive_write(0, 0, 0)
    await FallingEdge(dut.clk)
    for address in range(depth):
        assert regfile.peek(address) == model[address], f"{name}: backdoor word {address:#x} differs"
    dut._log.info("%s: %d front-door writes seen by backdoor", name, depth)

    # Write by backdoor and read every word back to back
    for address in range(depth):
        model[address] = random.getrandbits(width)
        regfile.poke(address, model[address])
    for address in range(depth + 1):
        await FallingEdge(dut.clk)
        if address > 0:
            assert regfile.rdata() == model[address - 1], f"{name}: read of backdoor word {address - 1:#x} differs"
        regfile.drive_read(int(address < depth), address % depth)
    dut._log.info("%s: %d back-to-back reads of backdoor words match", name, depth)

    # Run random reads and writes on both ports, never on one word at once
    expected = None
    reads = 0
    for _ in range(operations):
        await FallingEdge(dut.clk)
        if expected is not None:
            got = regfile.rdata()
            assert got == expected, f"{name}: rdata {got:#x}, expected {expected:#x}"
        read_address = random.randrange(depth)
        write_address = random.randrange(depth)
        write = random.random() < 0.5 and write_address != read_address
        read = random.random() < 0.6
        expected = model[read_address] if read else None
        reads += int(read)
        if write:
            model[write_address] = random.getrandbits(width)
        regfile.drive_write(int(write), write_address, model[write_address] if write else random.getrandbits(width))
        regfile.drive_read(int(read), read_address)
    await FallingEdge(dut.clk)
    if expected is not None:
        assert regfile.rdata() == expected, f"{name}: last rdata differs"
    regfile.drive_write(0, 0, 0)
    regfile.drive_read(0, 0)
    dut._log.info("%s: %d random cycles with %d reads match the model", name, operations, reads)


@cocotb.test()
async def regfile_macro_64x64(dut):
    await start_harness(dut)
    await check_regfile(dut, "regfile64", 64, 64, True, 3000)


@cocotb.test()
async def regfile_flop_16x24(dut):
    await start_harness(dut)
    await check_regfile(dut, "regfile16", 16, 24, False, 2000)
