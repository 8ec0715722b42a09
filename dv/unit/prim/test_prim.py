"""Build the primitive harness once and run each group of cocotb tests on it."""

from pathlib import Path

import pytest

from dv.common.runner import DV, RTL, run_cocotb

HERE = Path(__file__).resolve().parent

SOURCES = [
    RTL / "ptr_ram.v",
    RTL / "ptr_regfile.v",
    RTL / "ptr_secded_enc.v",
    RTL / "ptr_secded_dec.v",
    RTL / "ptr_fifo.v",
    RTL / "ptr_skid.v",
    RTL / "ptr_mul32.v",
    DV / "sva" / "ptr_fifo_checker.sv",
    DV / "sva" / "ptr_skid_checker.sv",
    DV / "sva" / "ptr_axis_checker.sv",
    DV / "sva" / "ptr_apb_checker.sv",
    DV / "sva" / "bind_prim.sv",
    HERE / "prim_harness.sv",
]


@pytest.mark.parametrize("group", ["ram", "regfile", "secded", "stream", "mul", "bus"])
def test_prim(group):
    run_cocotb("prim", "prim_harness", SOURCES, str(HERE / f"{group}_tests.py"), sva=False, public_all=True)
