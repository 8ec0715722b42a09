"""Build the whole gate and run the tests of requests that meet."""

import sys
from pathlib import Path

import pytest

from dv.common.runner import DV, RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent

# The runner hands the simulator this process's sys.path, so the model package must be on it
if str(DV) not in sys.path:
    sys.path.append(str(DV))

SIZES = {
    "min": {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024, "NUM_ORDERS": 4096},
}

# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("meeting_tests", "account_pair_spacing", "min", None),
    ("meeting_tests", "throttle_pair_spacing", "min", None),
    ("meeting_tests", "release_order_sweep", "min", None),
    ("meeting_tests", "snapshot_fill_sweep", "min", None),
    ("meeting_tests", "command_busy_sweep", "min", None),
    ("meeting_tests", "swap_busy_write", "min", None),
    ("meeting_tests", "command_busy_last_cycle", "min", None),
    ("meeting_tests", "errlog_pop_sweep", "min", None),
    ("meeting_tests", "errlog_pop_full_sweep", "min", None),
    ("meeting_tests", "irq_clear_sweep", "min", None),
    ("meeting_tests", "mass_cancel_restart", "min", None),
    ("meeting_tests", "mass_cancel_restart_before_boundary", "min", None),
    ("meeting_tests", "mass_cancel_restart_at_boundary", "min", None),
    ("meeting_tests", "mass_cancel_order_before_boundary", "min", None),
    ("meeting_tests", "host_write_order_sweep", "min", None),
    ("meeting_tests", "reset_first_access", "min", None),
    ("meeting_tests", "two_faults_one_cycle", "min", None),
    ("meeting_tests", "two_faults_one_frame", "min", None),
    ("meeting_tests", "age_off_sweep", "min", None),
    ("meeting_tests", "recover_arm_sweep", "min", None),
    ("meeting_tests", "counter_read_sweep", "min", None),
    ("meeting_tests", "session_reset_spacing", "min", None),
    ("meeting_tests", "session_reset_in_flight", "min", None),
]


def case_id(case):
    return f"{case[1]}[{case[2]}]"


def case_marks(reason):
    if reason:
        return [pytest.mark.xfail(reason=reason, strict=False)]
    return []


@pytest.mark.parametrize(
    "module,testcase,size",
    [
        pytest.param(module, test, size, id=case_id((module, test, size)), marks=case_marks(reason))
        for module, test, size, reason in CASES
    ],
)
def test_meeting(module, testcase, size):
    parameters = SIZES[size]
    run_cocotb(
        f"ver/top_{size}",
        "ptr_top",
        read_filelist(RTL / "ptr.f"),
        str(HERE / f"{module}.py"),
        parameters=parameters,
        testcase=testcase,
        plusargs=[f"+{name}={value}" for name, value in parameters.items()],
    )
