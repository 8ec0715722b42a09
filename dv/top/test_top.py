"""Build the whole gate and run each top-level cocotb test."""

import sys
from pathlib import Path

import pytest

from dv.common.runner import DV, RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent

# The runner hands the simulator this process's sys.path, so the model package must be on it
if str(DV) not in sys.path:
    sys.path.append(str(DV))

SIZES = {
    "max": {"NUM_SESSIONS": 1024, "NUM_INSTRUMENTS": 16384, "NUM_ORDERS": 32768},
    "mid": {"NUM_SESSIONS": 256, "NUM_INSTRUMENTS": 4096, "NUM_ORDERS": 16384},
    "min": {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024, "NUM_ORDERS": 4096},
}


# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("smoke_tests", "smoke", "max", None),
    ("stream_tests", "line_rate_random", "min", None),
    ("stream_tests", "line_rate_random", "mid", None),
    ("stream_tests", "backpressure_release", "min", None),
    ("stream_tests", "tvalid_gap", "min", None),
    ("stream_tests", "reset_mid_traffic", "min", None),
    ("framing_tests", "malformed_frames", "min", None),
    ("control_tests", "kill_sweep", "min", None),
    ("control_tests", "swap_sweep", "min", None),
    ("control_tests", "mass_cancel_load", "min", None),
    ("size_tests", "size_limits", "min", None),
    ("size_tests", "size_limits", "max", None),
    ("exposure_tests", "feedback_full_rate", "min", None),
    ("exposure_tests", "fill_order_sweep", "min", None),
    ("exposure_tests", "fill_price_credit", "min", None),
    ("exposure_tests", "closed_order_release", "min", None),
    ("order_tests", "order_lifecycle", "min", None),
    ("order_tests", "duplicate_in_pipeline", "min", None),
    ("order_tests", "replace_vs_executed", "min", None),
    ("order_tests", "replace_mismatch", "min", None),
    ("order_tests", "cancel_replace_race", "min", None),
    ("order_tests", "exchange_reject_new", "min", None),
    ("order_tests", "full_bucket_reject", "min", None),
]


def case_id(case):
    return f"{case[1]}[{case[2]}]"


@pytest.mark.parametrize(
    "module,testcase,size",
    [
        pytest.param(module, test, size, id=case_id((module, test, size)),
                     marks=[pytest.mark.xfail(reason=reason, strict=False)] if reason else [])
        for module, test, size, reason in CASES
    ],
)
def test_top(module, testcase, size):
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
