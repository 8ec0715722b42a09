"""ptr_mul32 tests against Python multiplication."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from prim_common import start_harness

LATENCY = 3
MASK = 0xFFFFFFFF
CORNERS = [0, 1, 2, 0xFFFF, 0x10000, 0x1FFFF, 0x7FFFFFFF, 0x80000000, 0xFFFF0000, 0x0000FFFF,
           0xAAAAAAAA, 0x55555555, 0xFFFFFFFE, MASK]


def operand():
    return random.choice(CORNERS) if random.random() < 0.3 else random.getrandbits(32)


@cocotb.test()
async def mul_random_and_corners(dut):
    await start_harness(dut)
    issued = []
    results = 0

    # Cross every pair of corners, then random operands with gaps
    stimulus = [(a, b, 1) for a in CORNERS for b in CORNERS]
    stimulus += [(operand(), operand(), int(random.random() < 0.8)) for _ in range(5000)]
    stimulus += [(0, 0, 0)] * LATENCY

    for a, b, valid in stimulus:
        await FallingEdge(dut.clk)
        if len(issued) >= LATENCY:
            expected = issued[-LATENCY]
            assert int(dut.mul_out_valid.value) == expected[2], "out_valid out of step"
            if expected[2]:
                got = dut.mul_product.value.to_unsigned()
                assert got == expected[0] * expected[1], (
                    f"{expected[0]:#x} * {expected[1]:#x} = {got:#x}"
                )
                results += 1
        dut.mul_in_valid.value = valid
        dut.mul_a.value = a
        dut.mul_b.value = b
        issued.append((a, b, valid))
    dut._log.info("%d products checked, %d corner pairs", results, len(CORNERS) ** 2)


@cocotb.test()
async def mul_reset(dut):
    await start_harness(dut)

    # Hold in_valid through a reset in mid-stream
    dut.mul_in_valid.value = 1
    dut.mul_a.value = 3
    dut.mul_b.value = 5
    for _ in range(5):
        await FallingEdge(dut.clk)
    assert int(dut.mul_out_valid.value) == 1, "stream not running before reset"
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.mul_out_valid.value) == 0, "out_valid during reset"

    # Issue in the first cycle after reset only
    dut.rst_n.value = 1
    dut.mul_a.value = 0x12345678
    dut.mul_b.value = 0x9ABCDEF0
    for cycle in range(1, 8):
        await FallingEdge(dut.clk)
        dut.mul_in_valid.value = 0
        expected = int(cycle == LATENCY)
        assert int(dut.mul_out_valid.value) == expected, f"out_valid {cycle} cycles after reset"
        if expected:
            assert dut.mul_product.value.to_unsigned() == 0x12345678 * 0x9ABCDEF0
    dut._log.info("reset clears the valid pipeline, first operation after reset returns")
