"""ptr_fifo and ptr_skid tests with random valid and ready and a scoreboard."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from prim_common import start_harness


class StreamPort:
    """Drives one FIFO or skid buffer of the harness and scores its output."""

    def __init__(self, dut, name, width, depth, has_level):
        self.dut = dut
        self.name = name
        self.width = width
        self.depth = depth
        self.has_level = has_level
        self.queue = deque()
        self.s_valid = 0
        self.s_data = 0
        self.pushes = 0
        self.pops = 0

    def port(self, signal):
        return getattr(self.dut, f"{self.name}_{signal}")

    def drive_idle(self):
        self.s_valid = 0
        self.port("s_valid").value = 0
        self.port("s_data").value = 0
        self.port("m_ready").value = 0

    async def cycle(self, offer, take):
        """Check the outputs, then drive one cycle of s_valid and m_ready."""
        await FallingEdge(self.dut.clk)
        s_ready = int(self.port("s_ready").value)
        m_valid = int(self.port("m_valid").value)
        count = len(self.queue)

        # Check state against the model
        assert m_valid == int(count > 0), f"{self.name}: m_valid {m_valid} with {count} stored"
        assert s_ready == int(count < self.depth), f"{self.name}: s_ready {s_ready} with {count} stored"
        if self.has_level:
            level = self.port("level").value.to_unsigned()
            assert level == count, f"{self.name}: level {level}, expected {count}"
        if m_valid:
            got = self.port("m_data").value.to_unsigned()
            assert got == self.queue[0], f"{self.name}: m_data {got:#x}, expected {self.queue[0]:#x}"

        # Hold an offered word until it is taken
        if not self.s_valid and offer:
            self.s_valid = 1
            self.s_data = random.getrandbits(self.width)
        self.port("s_valid").value = self.s_valid
        self.port("s_data").value = self.s_data
        self.port("m_ready").value = int(take)

        # Score the handshakes of the coming edge
        if m_valid and take:
            self.queue.popleft()
            self.pops += 1
        if self.s_valid and s_ready:
            self.queue.append(self.s_data)
            self.s_valid = 0
            self.pushes += 1

    async def reset(self, cycles):
        """Reset with both sides active, then offer a word in the first cycle after it.

        s_ready is a register cleared by reset, so the word offered in the
        first cycle after reset is taken one cycle later.
        """
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.port("s_valid").value = 1
        self.port("m_ready").value = 1
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            assert int(self.port("s_ready").value) == 0, f"{self.name}: s_ready in reset"
            assert int(self.port("m_valid").value) == 0, f"{self.name}: m_valid in reset"
        self.queue.clear()
        self.s_valid = 1
        self.s_data = random.getrandbits(self.width)
        self.port("s_data").value = self.s_data
        self.port("m_ready").value = 1
        self.dut.rst_n.value = 1


async def run_stream(dut, name, width, depth, has_level):
    stream = StreamPort(dut, name, width, depth, has_level)
    stream.drive_idle()
    await start_harness(dut)

    # Run random valid and ready at several loads
    for offer_rate, take_rate in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (0.8, 0.8)):
        for _ in range(1500):
            await stream.cycle(random.random() < offer_rate, random.random() < take_rate)
    dut._log.info("%s: %d pushes and %d pops in order", name, stream.pushes, stream.pops)

    # Stream at full rate
    pops_before = stream.pops
    for _ in range(400):
        await stream.cycle(True, True)
    rate = (stream.pops - pops_before) / 400
    dut._log.info("%s: %.3f words per cycle with both sides always ready", name, rate)
    expected_rate = 0.5 if depth == 1 else 0.99
    assert rate >= expected_rate, f"{name}: throughput {rate:.3f}"

    # Reset in mid-traffic, then send in the first cycle after it
    for _ in range(3):
        for _ in range(random.randrange(5, 40)):
            await stream.cycle(random.random() < 0.9, random.random() < 0.4)
        await stream.reset(random.randrange(1, 4))
        for _ in range(200):
            await stream.cycle(random.random() < 0.7, random.random() < 0.6)
    dut._log.info("%s: recovered from 3 resets in mid-traffic", name)

    # Drain
    for _ in range(depth + 4):
        await stream.cycle(False, True)
    assert not stream.queue, f"{name}: {len(stream.queue)} words left"
    dut._log.info("%s: %d pushes and %d pops in all", name, stream.pushes, stream.pops)


@cocotb.test()
async def fifo_depth4(dut):
    await run_stream(dut, "fifo4", 8, 4, True)


@cocotb.test()
async def fifo_depth5(dut):
    await run_stream(dut, "fifo5", 16, 5, True)


@cocotb.test()
async def fifo_depth1(dut):
    await run_stream(dut, "fifo1", 4, 1, True)


@cocotb.test()
async def skid(dut):
    await run_stream(dut, "skid", 12, 2, False)
