"""Allocator tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "alloc_tests"
TESTS = [
    "test_xor_out_refetch_fail",
    "test_parity_die_fail_open_stripe",
    "test_free_count_after_restore",
    "test_no_parity_rebuild",
    "test_program_fail_queued_jobs",
]
LONG_TESTS = [
    "test_parity_die_fail_open_stripe_long",
    "test_failed_die_queued_jobs",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {
}


def cases():
    for name in TESTS + LONG_TESTS:
        marks = [pytest.mark.long] if name in LONG_TESTS else []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", list(cases()))
def test_alloc_top(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
