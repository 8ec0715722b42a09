"""Build the whole gate and run the mixed-feature stress tests."""

import pytest

from dv.common.runner import run_top, top_cases

# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("mixed_tests", "mixed_stress_401", "min", None),
    ("mixed_tests", "mixed_stress_402", "min", None),
    ("mixed_tests", "lookups_meet_single_error", "min", None),
    ("mixed_tests", "host_read_meets_lookup", "min", None),
    ("mixed_tests", "throttle_pair_single_error", "min", None),
]


@pytest.mark.parametrize("module,testcase,size", top_cases(CASES))
def test_mixed(module, testcase, size):
    run_top(module, testcase, size)
