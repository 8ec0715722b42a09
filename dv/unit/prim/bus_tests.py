"""Legal AXI4-Stream and APB traffic through the bus checkers."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from prim_common import start_harness


@cocotb.test()
async def axis_checker_legal_traffic(dut):
    await start_harness(dut)
    valid = 0
    beats = 0

    # Offer beats and hold each until taken
    for _ in range(3000):
        await FallingEdge(dut.clk)
        ready = int(dut.axis_tready.value)
        if valid and ready:
            valid = 0
            beats += 1
        if not valid and random.random() < 0.7:
            valid = 1
            dut.axis_tdata.value = random.getrandbits(64)
            dut.axis_tkeep.value = random.getrandbits(8)
            dut.axis_tlast.value = random.getrandbits(1)
        dut.axis_tvalid.value = valid
        dut.axis_tready.value = int(random.random() < 0.6)
    dut._log.info("%d beats passed the AXI4-Stream checker", beats)


@cocotb.test()
async def apb_checker_legal_traffic(dut):
    await start_harness(dut)
    transfers = 0

    # Run setup and access phases with random wait states
    cycle = 0
    while cycle < 3000:
        await FallingEdge(dut.clk)
        cycle += 1
        if random.random() < 0.3:
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pready.value = int(random.random() < 0.5)
            continue
        write = random.getrandbits(1)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = write
        dut.apb_paddr.value = random.getrandbits(16) & 0xFFFC
        dut.apb_pwdata.value = random.getrandbits(32)
        dut.apb_pstrb.value = random.getrandbits(4) if write else 0
        dut.apb_pprot.value = random.getrandbits(3)
        dut.apb_pready.value = int(random.random() < 0.5)
        await FallingEdge(dut.clk)
        cycle += 1
        dut.apb_penable.value = 1
        while True:
            ready = int(random.random() < 0.4)
            dut.apb_pready.value = ready
            dut.apb_pslverr.value = ready and int(random.random() < 0.1)
            dut.apb_prdata.value = random.getrandbits(32)
            await FallingEdge(dut.clk)
            cycle += 1
            if ready:
                break
        transfers += 1
        dut.apb_penable.value = 0
        dut.apb_psel.value = 0
    dut._log.info("%d transfers passed the APB checker", transfers)
