"""Full-size release runs, outside CI"""

import re

import pytest

from cocotb_tools.check_results import get_results

import anf_sim

MODULE = "release_tests"
DEFINES = {"ANF_TB_PORTS_ONLY": 1}
RUNS = {
    "test_release_mix": ("anf_tb", "release_one"),
    "test_release_pair": ("anf_tb_pair", "release_pair"),
    "test_release_pair_random": ("anf_tb_pair", "release_pair"),
}

# Start the pair from zeros, and once more from random values of every flop
RAND_RESET = {"test_release_pair": 0, "test_release_pair_random": 2}

# Known failures, each with the failure it shows
KNOWN_ISSUES = {}


def release_sources(toplevel):
    """The testbench and the CI wrapper rewritten for ANF_CFG_FULL, kept in the build folder,
    with the two-instance top added for the pair."""
    folder = anf_sim.BUILD_ROOT / "release_sources"
    folder.mkdir(parents=True, exist_ok=True)
    wrapper = (anf_sim.ROOT / "rtl" / "anf_top_ci.sv").read_text()
    wrapper = re.sub(r"\banf_top_ci\b", "anf_top_full", wrapper).replace("ANF_CFG_CI", "ANF_CFG_FULL")
    bench = (anf_sim.ROOT / "dv" / "tb" / "anf_tb.sv").read_text()
    bench = re.sub(r"\banf_top_ci\b", "anf_top_full", bench).replace("ANF_CFG_CI", "ANF_CFG_FULL")
    (folder / "anf_top_full.sv").write_text(wrapper)
    (folder / "anf_tb.sv").write_text(bench)
    design = [path for path in anf_sim.rtl_sources() if path.name != "anf_top_ci.sv"]
    testbench = [path for path in anf_sim.testbench_sources() if path.name != "anf_tb.sv"]
    sources = design + [folder / "anf_top_full.sv"] + testbench + [folder / "anf_tb.sv"]
    if toplevel == "anf_tb_pair":
        sources.append(anf_sim.ROOT / "dv" / "tb" / "anf_tb_pair.sv")
    return sources


def release_build(toplevel, name):
    return anf_sim.build(toplevel, release_sources(toplevel), name, extra_args=("-j", "2"), defines=DEFINES)


def cases():
    for name in RUNS:
        marks = [pytest.mark.long]
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_release(testcase):
    toplevel, name = RUNS[testcase]
    runner, build_dir = release_build(toplevel, name)
    results = anf_sim.run(runner, build_dir, toplevel, MODULE, testcase, rand_reset=RAND_RESET.get(testcase, 2))
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
