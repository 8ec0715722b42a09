"""Hsiao SECDED (39,32) encoder and decoder tests against a Python model."""

import itertools
import random

import cocotb
from cocotb.triggers import Timer

from prim_common import start_harness

DATA_WIDTH = 32
CODE_WIDTH = 39
LEFT_OUT = (0x23, 0x4C, 0x70)


def data_columns():
    """Return the check-matrix column of each data bit, built from its definition."""
    patterns = [p for p in range(1 << (CODE_WIDTH - DATA_WIDTH)) if bin(p).count("1") == 3]
    return [p for p in patterns if p not in LEFT_OUT]


COLUMNS = data_columns()


def encode(data):
    check = 0
    for bit in range(DATA_WIDTH):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return (check << DATA_WIDTH) | data


def flip(code, *bits):
    for bit in bits:
        code ^= 1 << bit
    return code


async def decode(dut, code):
    dut.dec_code.value = code
    await Timer(10, "ps")
    return (
        dut.dec_data.value.to_unsigned(),
        int(dut.dec_single_error.value),
        int(dut.dec_double_error.value),
    )


def sample_words(count):
    words = [0, 0xFFFFFFFF, 0xAAAAAAAA, 0x55555555]
    words += [1 << bit for bit in range(DATA_WIDTH)]
    words += [random.getrandbits(DATA_WIDTH) for _ in range(count)]
    return words


@cocotb.test()
async def secded_matrix(dut):
    await start_harness(dut)

    # Check the matrix itself
    columns = COLUMNS + [1 << k for k in range(CODE_WIDTH - DATA_WIDTH)]
    assert len(COLUMNS) == DATA_WIDTH
    assert len(set(columns)) == CODE_WIDTH, "columns are not distinct"
    assert all(bin(c).count("1") % 2 == 1 for c in columns), "a column has even weight"
    row_weights = [sum((c >> row) & 1 for c in COLUMNS) for row in range(CODE_WIDTH - DATA_WIDTH)]
    dut._log.info("check-matrix row weights %s", row_weights)
    assert max(row_weights) - min(row_weights) <= 1

    # Compare the encoder with the model
    words = sample_words(2000)
    for data in words:
        dut.enc_data.value = data
        await Timer(10, "ps")
        got = dut.enc_code.value.to_unsigned()
        assert got == encode(data), f"encode({data:#010x}) = {got:#x}, expected {encode(data):#x}"
    assert encode(0) == 0
    dut._log.info("encoder matches the model on %d words", len(words))


@cocotb.test()
async def secded_single_errors(dut):
    await start_harness(dut)

    # Decode clean words
    words = sample_words(300)
    for data in words:
        got = await decode(dut, encode(data))
        assert got == (data, 0, 0), f"clean {data:#010x} decoded as {got}"
    dut._log.info("%d clean words decode without flags", len(words))

    # Flip every single bit
    checked = 0
    for data in words:
        for bit in range(CODE_WIDTH):
            got = await decode(dut, flip(encode(data), bit))
            assert got == (data, 1, 0), f"{data:#010x} with bit {bit} flipped decoded as {got}"
            checked += 1
    dut._log.info("%d single-bit errors corrected and flagged", checked)


@cocotb.test()
async def secded_double_errors(dut):
    await start_harness(dut)

    # Flip every pair on a few words
    checked = 0
    pairs = list(itertools.combinations(range(CODE_WIDTH), 2))
    for data in (0, 0xFFFFFFFF, random.getrandbits(DATA_WIDTH)):
        for first, second in pairs:
            _, single, double = await decode(dut, flip(encode(data), first, second))
            assert (single, double) == (0, 1), f"{data:#010x} bits {first},{second}: {single},{double}"
            checked += 1
    dut._log.info("%d exhaustive double-bit errors flagged", checked)

    # Flip random pairs on random words
    for _ in range(15000):
        data = random.getrandbits(DATA_WIDTH)
        first, second = random.sample(range(CODE_WIDTH), 2)
        _, single, double = await decode(dut, flip(encode(data), first, second))
        assert (single, double) == (0, 1), f"{data:#010x} bits {first},{second}: {single},{double}"
        checked += 1
    dut._log.info("%d double-bit errors flagged in all", checked)
