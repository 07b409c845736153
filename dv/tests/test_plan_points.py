"""Register, table window, error log, exit check, write-back and GC tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "plan_points_tests"
TESTS = [
    "test_regs_access",
    "test_table_windows",
    "test_error_log_interrupt",
    "test_exit_crc_error",
    "test_map_writeback_hit",
    "test_gc_erase_guard_stale_slot",
    "test_gc_pool_turn",
]

# Arm the staging bit flip of anf_tb_inject for the test that needs it
PLUSARGS = {"test_exit_crc_error": ["+anf_flip_staging"]}

# Known failures, each with the failure it shows
KNOWN_ISSUES = {}


def cases():
    for name in TESTS:
        if name in KNOWN_ISSUES:
            yield pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        else:
            yield name


@pytest.mark.parametrize("testcase", list(cases()))
def test_plan_points(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase, plusargs=PLUSARGS.get(testcase, ()))
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
