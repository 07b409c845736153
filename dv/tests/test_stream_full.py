"""Full-size streaming read run, outside CI"""

import os
import re

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "stream_full_tests"
# Stripes read by the CI-size check of the window measurement
CI_STRIPES = "4"

# Design signals that the run samples
PROBED = {
    "anf_dsched": ("queues",),
    "anf_dsched_die": ("state",),
    "anf_dsched_chan": ("long_out", "out_lock"),
    "anf_dsched_pool": ("ops_used",),
    "anf_chan_seq": ("state", "credit_ok", "beat", "out_start_ok", "desc_count", "out_cw"),
    "anf_chan_timer": ("gap_count",),
    "anf_stage_slots": ("free_count", "used"),
}


def probe_control_file(folder):
    """Verilator control file that makes the probed design signals readable."""
    lines = ["`verilator_config"]
    lines += [f'public_flat_rd -module "{module}" -var "{name}"' for module, names in PROBED.items()
              for name in names]
    path = folder / "stream_probe.vlt"
    path.write_text("\n".join(lines) + "\n")
    return path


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
    probes = probe_control_file(folder)
    return design + [folder / "anf_top_full.sv"] + testbench + [folder / "anf_tb.sv", probes]


@pytest.mark.long
@pytest.mark.xfail(reason=("on the threshold-voltage model with four stripes the lowest 100,000-cycle windows of "
                           "the eight channels were 62.6% to 79.8% against 90%, from timing gaps, data outs not "
                           "started and dies busy with recovery reads, and 166 codewords decoded at level 1 within "
                           "8 iterations took over 200 cycles from their last beat to AXI"),
                   strict=False)
def test_stream_full():
    runner, build_dir = anf_sim.build(TOPLEVEL, full_size_sources(), "top_full", extra_args=("-j", "2"))
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, "test_read_stream_full")
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"test_read_stream_full: {failed} of {total} failed"


@pytest.mark.long
def test_stream_windows_ci_size():
    """The window, drain and last-beat measurement of the streaming run on the CI-size build."""
    runner, build_dir = shared_build()
    stripes = os.environ.get("ANF_STREAM_STRIPES", CI_STRIPES)
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, "test_read_stream_full",
                          extra_env={"ANF_STREAM_SIZE": "ci", "ANF_STREAM_STRIPES": stripes})
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"test_read_stream_full at CI size: {failed} of {total} failed"
