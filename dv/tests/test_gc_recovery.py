"""GC reads through the recovery ladder through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "gc_recovery_tests"
TESTS = [
    "test_gc_crc_only_codeword",
    "test_gc_rebuild_fails",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_gc_recovery(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
