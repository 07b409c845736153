"""Channel sequencer unit test, run through pytest."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
RTL = Path(os.environ.get("ANF_RTL_DIR", HERE.parents[2] / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", HERE.parents[2] / "build")) / "unit" / "chan"
SOURCES = ["anf_pkg.sv", "anf_chan_pkg.sv", "anf_fifo.sv", "anf_chan_decode.sv", "anf_chan_seq.sv",
           "anf_chan_rx.sv", "anf_chan_timer.sv", "anf_chan.sv"]


@pytest.mark.parametrize("channel", [1])
def test_chan(channel):
    runner = get_runner("verilator")
    build_dir = BUILD / f"channel{channel}"
    runner.build(sources=[RTL / name for name in SOURCES] + [HERE / "anf_chan_tb.sv"],
                 hdl_toplevel="anf_chan_tb", build_dir=build_dir,
                 build_args=["--assert", f"-GCHANNEL={channel}"], always=True)
    os.environ["CHAN_CHANNEL"] = str(channel)
    runner.test(hdl_toplevel="anf_chan_tb", test_module="test_chan", test_dir=HERE, build_dir=build_dir,
                results_xml=str(build_dir / "results.xml"))
