"""Runner for the die scheduler unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build"))

SOURCES = [
    "anf_pkg.sv",
    "anf_dsched_pkg.sv",
    "anf_fifo.sv",
    "anf_slice.sv",
    "anf_ram_1r1w.sv",
    "anf_dsched_arb.sv",
    "anf_dsched_queues.sv",
    "anf_dsched_free.sv",
    "anf_dsched_join.sv",
    "anf_dsched_pool_intake.sv",
    "anf_dsched_pool.sv",
    "anf_dsched_die_cmd.sv",
    "anf_dsched_die_group.sv",
    "anf_dsched_die_held.sv",
    "anf_dsched_die_prog.sv",
    "anf_dsched_die_read.sv",
    "anf_dsched_die_timer.sv",
    "anf_dsched_die.sv",
    "anf_dsched_share.sv",
    "anf_dsched_chan.sv",
    "anf_dsched.sv",
]


def run_dsched(test_filter):
    build = BUILD / "unit" / "dsched"
    runner = get_runner("verilator")
    runner.build(
        sources=[RTL / name for name in SOURCES] + [HERE / "tb_dsched.sv"],
        hdl_toplevel="tb_dsched",
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-Wno-SYNCASYNCNET"],
        always=True,
    )
    runner.test(
        hdl_toplevel="tb_dsched",
        test_module="test_dsched_unit",
        test_dir=HERE,
        build_dir=build,
        results_xml=str(build / "results.xml"),
        test_filter=test_filter,
    )


def test_dsched_ci():
    run_dsched(r"^(?!.*_long$)")


@pytest.mark.long
def test_dsched_long():
    run_dsched(r"_long$")
