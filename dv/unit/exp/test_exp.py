"""Build ptr_exp with its checker and run the unit tests, small and at the defaults."""

from pathlib import Path

import pytest

from dv.common.runner import DV, RTL, run_cocotb

HERE = Path(__file__).resolve().parent

SOURCES = [
    RTL / "ptr_secded_enc.v",
    RTL / "ptr_secded_dec.v",
    RTL / "ptr_ram.v",
    RTL / "ptr_ram_ways.v",
    RTL / "ptr_fifo.v",
    RTL / "ptr_exp_exposure.v",
    RTL / "ptr_exp_position_keys.v",
    RTL / "ptr_exp_position.v",
    RTL / "ptr_exp.v",
    DV / "sva" / "ptr_exp_checker.sv",
    DV / "sva" / "ptr_exp_fault_checker.sv",
    DV / "sva" / "ptr_formal_props.sv",
    DV / "sva" / "bind_exp.sv",
]

SMALL = {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024}
DEFAULT = {"NUM_SESSIONS": 1024, "NUM_INSTRUMENTS": 16384}

SMALL_TESTS = [
    "exp_random_stream",
    "exp_forwarding_distances",
    "exp_saturation",
    "exp_poison_exposure",
    "exp_poison_position",
    "exp_poison_unowned",
    "exp_single_errors",
    "exp_position_full",
    "exp_host_ops",
    "exp_scrub_pass",
    "exp_reset_in_traffic",
    "exp_position_adjacent_allocs",
    "exp_position_hit_allocated",
    "exp_position_single_beside_double",
    "exp_held_fault_sent",
]


# The testbench reads the issue decisions and pipeline stages by hierarchy,
# so every build makes all signals public.


def sizes(parameters):
    return [f"+sessions={parameters['NUM_SESSIONS']}", f"+instruments={parameters['NUM_INSTRUMENTS']}"]


@pytest.mark.parametrize("testcase", SMALL_TESTS)
def test_exp_small(testcase):
    run_cocotb("exp_small", "ptr_exp", SOURCES, str(HERE / "exp_tests.py"), parameters=SMALL, sva=False,
               public_all=True, testcase=testcase, plusargs=sizes(SMALL))


@pytest.mark.parametrize("testcase", ["exp_random_stream", "exp_scrub_pass"])
def test_exp_default(testcase):
    run_cocotb("exp_default", "ptr_exp", SOURCES, str(HERE / "exp_tests.py"), parameters=DEFAULT,
               sva=False, public_all=True, testcase=testcase, plusargs=sizes(DEFAULT) + ["+cycles=3000"])
