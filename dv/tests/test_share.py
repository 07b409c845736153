"""Staging share and recovery read tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "share_tests"
TESTS = [
    "test_share_other_dies_during_sweep",
    "test_recovery_reads_first_in_order",
    "test_give_way_reread_one_page",
    "test_sweep_read_timeout",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {
}


def cases():
    for name in TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_share(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
