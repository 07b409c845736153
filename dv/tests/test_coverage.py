"""Top-level tests of code that the plan's tests leave unhit, through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "coverage_tests"
TESTS = [
    "test_register_counters",
    "test_slots_full",
    "test_superblock_below_minimum",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {
}


def cases():
    for name in TESTS:
        if name in KNOWN_ISSUES:
            yield pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        else:
            yield name


@pytest.mark.parametrize("testcase", list(cases()))
def test_coverage(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
