"""Build the whole gate and run each top-level cocotb test."""

import pytest

from dv.common.runner import run_top, top_cases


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


@pytest.mark.parametrize("module,testcase,size", top_cases(CASES))
def test_top(module, testcase, size):
    run_top(module, testcase, size)
