"""Runner for the command queue port tests."""

import os
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "cmdq"


def sources():
    """The design's file list, in its order, of which Verilator keeps what anf_cmdq uses."""
    names = [line.split("//")[0].strip() for line in (RTL / "anf_top_ci.f").read_text().splitlines()]
    return [RTL / Path(name).name for name in names if name and name[0] not in "-+"]


def test_cmdq_ports():
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="anf_cmdq",
        build_dir=BUILD,
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_cmdq", test_module="cmdq_port_tests", test_dir=HERE, build_dir=BUILD,
                results_xml=str(BUILD / "results.xml"))
