"""Build the whole gate and run the tests of transfers that meet a reset."""

import pytest

from dv.common.runner import run_top, top_cases

# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("reset_tests", "apb_in_reset", "min", None),
    ("reset_tests", "apb_in_reset", "max", None),
    ("reset_tests", "order_frame_cut_by_reset", "min", None),
    ("reset_tests", "feedback_frame_cut_by_reset", "min", None),
]


@pytest.mark.parametrize("module,testcase,size", top_cases(CASES))
def test_reset(module, testcase, size):
    run_top(module, testcase, size)
