"""INVALID answers beside completions, through the shared top-level build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "invalid_responses_tests"
TESTS = [
    "test_invalid_among_completions",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_invalid_responses(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
