"""Build the whole gate and run the directed top-level tests."""

import pytest

from dv.common.runner import run_top, top_cases

# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("directed_tests", "irq_status", "min", None),
    ("directed_tests", "host_index_errors", "min", None),
    ("directed_tests", "overfill", "min", None),
    ("directed_tests", "feedback_gaps", "min", None),
    ("directed_tests", "table_read_unused_words", "min", None),
    ("command_tests", "global_mass_cancel", "min", None),
    ("command_tests", "error_log_overflow", "min", None),
    ("directed_tests", "refused_read_data", "min", None),
    ("directed_tests", "refused_command_data", "min", None),
]


@pytest.mark.parametrize("module,testcase,size", top_cases(CASES))
def test_directed(module, testcase, size):
    run_top(module, testcase, size)
