"""Runner for the encoder unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "ldpc"

SOURCES = ["anf_pkg.sv", "anf_ldpc_pkg.sv", "anf_ram_1r1w.sv", "anf_ldpc_rand.sv", "anf_crc_pkg.sv", "anf_crc.sv",
           "anf_enc_out.sv", "anf_enc_core.sv", "anf_enc_src.sv", "anf_enc_acc.sv", "anf_enc.sv"]


def run(full, name, test_filter=None):
    runner = get_runner("verilator")
    build = BUILD / name
    runner.build(
        sources=[RTL / s for s in SOURCES] + [HERE / "anf_enc_tb.sv"],
        hdl_toplevel="anf_enc_tb",
        build_dir=build,
        parameters={"FULL": int(full)},
        build_args=["--assert", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_enc_tb", test_module="enc_unit_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"), test_filter=test_filter)


def test_enc_ci():
    run(False, "enc_ci")


@pytest.mark.long
def test_enc_full():
    run(True, "enc_full", test_filter="full_rate")
