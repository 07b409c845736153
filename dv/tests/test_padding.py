"""Padding of open die wordlines through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "padding_tests"
TESTS = [
    "test_flush_opens_superblock",
    "test_flush_opens_stripe",
    "test_gc_pad_after_program_fail",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {}


def cases():
    for name in TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_padding(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
