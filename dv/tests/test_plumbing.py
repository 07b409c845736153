"""Environment plumbing through anf_tb with a stand-in for the design"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim

TOPLEVEL = "anf_tb"
CASES = [
    ("top_tests", "test_unmapped_read"),
    ("top_tests", "test_invalid_command"),
    ("plumbing_tests", "test_write_statuses"),
    ("plumbing_tests", "test_watchdog_fires"),
]


@pytest.fixture(scope="module")
def stub_build():
    sources = [anf_sim.ROOT / "rtl" / "anf_pkg.sv", anf_sim.ROOT / "dv" / "tb" / "anf_tb_stub.sv"]
    return anf_sim.build(TOPLEVEL, sources + anf_sim.testbench_sources(), "plumbing",
                         defines={"ANF_TB_STUB": 1})


@pytest.mark.parametrize("module,testcase", CASES)
def test_plumbing(stub_build, module, testcase):
    runner, build_dir = stub_build
    results = anf_sim.run(runner, build_dir, TOPLEVEL, module, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
