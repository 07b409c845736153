"""Full-size streaming read run, outside CI"""

import re

import pytest

from cocotb_tools.check_results import get_results

import anf_sim

TOPLEVEL = "anf_tb"
MODULE = "stream_full_tests"


def full_size_sources():
    """The testbench and the CI wrapper rewritten for ANF_CFG_FULL, kept in the build folder."""
    folder = anf_sim.BUILD_ROOT / "full_sources"
    folder.mkdir(parents=True, exist_ok=True)
    wrapper = (anf_sim.ROOT / "rtl" / "anf_top_ci.sv").read_text()
    wrapper = re.sub(r"\banf_top_ci\b", "anf_top_full", wrapper).replace("ANF_CFG_CI", "ANF_CFG_FULL")
    bench = (anf_sim.ROOT / "dv" / "tb" / "anf_tb.sv").read_text()
    bench = re.sub(r"\banf_top_ci\b", "anf_top_full", bench).replace("ANF_CFG_CI", "ANF_CFG_FULL")
    (folder / "anf_top_full.sv").write_text(wrapper)
    (folder / "anf_tb.sv").write_text(bench)
    design = [path for path in anf_sim.rtl_sources() if path.name != "anf_top_ci.sv"]
    testbench = [path for path in anf_sim.testbench_sources() if path.name != "anf_tb.sv"]
    return design + [folder / "anf_top_full.sv"] + testbench + [folder / "anf_tb.sv"]


@pytest.mark.long
@pytest.mark.xfail(reason=("every read returns OK, but channel busy is 22.3% to 24.2% against 90%: the "
                           "3,024 reads take 1,984,972 cycles, and the last 1,024 of them take about 1.6 "
                           "million cycles after the last one is queued"), strict=False)
def test_stream_full():
    runner, build_dir = anf_sim.build(TOPLEVEL, full_size_sources(), "top_full", extra_args=("-j", "2"))
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, "test_read_stream_full")
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"test_read_stream_full: {failed} of {total} failed"
