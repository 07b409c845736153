"""Runner for the CRC-32 unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "crc"

SOURCES = ["anf_crc_pkg.sv", "anf_ldpc_pkg.sv", "anf_crc.sv"]

# The widths and input registers of the instances in the design
CONFIGS = [(256, 1), (1024, 0)]


@pytest.mark.parametrize("width,input_reg", CONFIGS)
def test_crc(width, input_reg):
    runner = get_runner("verilator")
    build = BUILD / f"crc_{width}_{input_reg}"
    runner.build(
        sources=[RTL / s for s in SOURCES],
        hdl_toplevel="anf_crc",
        build_dir=build,
        parameters={"DATA_W": width, "INPUT_REG": input_reg},
        build_args=["--assert", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_crc", test_module="crc_unit_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"),
                extra_env={"CRC_DATA_W": str(width), "CRC_INPUT_REG": str(input_reg)})
