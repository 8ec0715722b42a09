"""Build ptr_ord at a few sizes and run its cocotb unit tests."""

import os
from pathlib import Path

import pytest

from dv.common.runner import DV, RTL, run_cocotb

HERE = Path(__file__).resolve().parent

SOURCES = [
    RTL / "ptr_secded_enc.v",
    RTL / "ptr_secded_dec.v",
    RTL / "ptr_ram.v",
    RTL / "ptr_fifo.v",
    RTL / "ptr_ord_hash.v",
    RTL / "ptr_ord_keys.v",
    RTL / "ptr_ord_record.v",
    RTL / "ptr_ord_key_write.v",
    RTL / "ptr_ord_check.v",
    RTL / "ptr_ord_update.v",
    RTL / "ptr_ord_report.v",
    RTL / "ptr_ord_pipe.v",
    RTL / "ptr_ord_scrub.v",
    RTL / "ptr_ord_free.v",
    RTL / "ptr_ord_age.v",
    RTL / "ptr_ord_faults.v",
    RTL / "ptr_ord_track.v",
    RTL / "ptr_ord_host.v",
    RTL / "ptr_ord_walk.v",
    RTL / "ptr_ord_key_errors.v",
    RTL / "ptr_ord.v",
    DV / "sva" / "ptr_ord_checker.sv",
    DV / "sva" / "ptr_formal_props.sv",
    DV / "sva" / "bind_ord.sv",
]

CORE_TESTS = [
    "test_lifecycle",
    "test_random_stream",
    "test_duplicate_in_pipeline",
    "test_forwarding_distances",
    "test_closed_orders",
    "test_cancel_kinds",
    "test_replace_sizes",
    "test_table_full",
    "test_ecc_data",
    "test_ecc_keys",
    "test_host",
    "test_age",
    "test_mass_cancel",
    "test_mass_cancel_scopes",
    "test_mass_cancel_boundary",
    "test_mass_cancel_boundary_restart",
    "test_mass_cancel_boundary_poison",
    "test_mass_cancel_poison",
    "test_age_off",
    "test_age_off_late_answer",
    "test_scrub",
    "test_free_list_ecc",
    "test_random_mass_cancel",
    "test_reset_in_traffic",
    "test_age_lost",
    "test_list_scrub",
    "test_clear_way",
    "test_clear_way_race",
    "test_key_adjacent_inserts",
    "test_key_hit_after_insert",
    "test_key_errors_in_bucket",
    "test_key_error_banks",
    "test_key_clear_pending",
]

SIZES = {
    "small": {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024, "NUM_ORDERS": 4096},
    "default": {"NUM_SESSIONS": 1024, "NUM_INSTRUMENTS": 16384, "NUM_ORDERS": 32768},
}


def run(size, tests, extra_env=None):
    parameters = SIZES[size]
    env = {
        "ORD_NUM_SESSIONS": str(parameters["NUM_SESSIONS"]),
        "ORD_NUM_ORDERS": str(parameters["NUM_ORDERS"]),
        "ORD_NUM_INSTRUMENTS": str(parameters["NUM_INSTRUMENTS"]),
    }
    env.update(extra_env or {})
    saved = {name: os.environ.get(name) for name in env}
    os.environ.update(env)
    try:
        run_cocotb(
            f"ord/{size}",
            "ptr_ord",
            SOURCES,
            str(HERE / "ord_tests.py"),
            parameters=parameters,
            sva=False,
            testcase=tests,
        )
    finally:
        for name, value in saved.items():
            if value is None:
                os.environ.pop(name, None)
            else:
                os.environ[name] = value


@pytest.mark.parametrize("test", CORE_TESTS)
def test_core_small(test):
    run("small", [test])


def test_occupancy_small():
    run("small", ["test_occupancy"])


def test_short_default():
    run("default", ["test_lifecycle", "test_random_stream"], {"ORD_RANDOM_CYCLES": "4000"})
