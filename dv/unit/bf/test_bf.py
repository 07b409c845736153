"""Runner for the level-1 decoder unit tests."""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import VerilatorControlFile, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import anf_sim  # noqa: E402

RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "ldpc"


def run(top, sources, module, name):
    runner = get_runner("verilator")
    build = BUILD / name
    runner.build(
        sources=[RTL / s for s in sources],
        hdl_toplevel=top,
        build_dir=build,
        build_args=["--assert", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel=top, test_module=module, test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"))


@pytest.mark.long
def test_bf_dec():
    """Decoder core alone at six error rates. anf_bf's own test repeats the bit-exact check."""
    run("anf_bf_dec", ["anf_pkg.sv", "anf_ldpc_pkg.sv", "anf_ram_1r1w.sv", "anf_bf_fold.sv", "anf_bf_dec.sv"],
        "bf_dec_tests", "bf_dec")


UNIT_SOURCES = ["anf_pkg.sv", "anf_ldpc_pkg.sv", "anf_ram_1r1w.sv", "anf_fifo.sv",
                "anf_bf_fold.sv", "anf_crc_pkg.sv", "anf_crc.sv", "anf_bf_dec.sv", "anf_bf_pool.sv", "anf_bf_out.sv", "anf_bf.sv"]


def run_unit(full, name, test_filter=None, extra_env=None):
    # Keep the design private apart from the signals in anf_bf_tb.vlt. With every signal public
    # the model is three times larger and the test takes three times the processor time.
    runner = anf_sim.ScopedVerilator()
    build = BUILD / name
    runner.build(
        sources=[VerilatorControlFile(HERE / "anf_bf_tb.vlt")] + [RTL / s for s in UNIT_SOURCES]
        + [HERE / "anf_bf_tb.sv"],
        hdl_toplevel="anf_bf_tb",
        build_dir=build,
        parameters={"FULL": int(full)},
        build_args=["--assert", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_bf_tb", test_module="bf_unit_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"), test_filter=test_filter, extra_env=extra_env or {})


# The kinds repeat every 23 codewords, so 46 hold each kind twice and every rate among the data
def test_bf_ci():
    """The bit-exact check on 46 codewords, every error rate and codeword kind among them."""
    run_unit(False, "bf_ci", extra_env={"BF_UNIT_CODEWORDS": "46"})


@pytest.mark.long
def test_bf_ci_long():
    """The bit-exact check on 100 codewords."""
    run_unit(False, "bf_ci_long", test_filter="bit_exact", extra_env={"BF_UNIT_CODEWORDS": "100"})


@pytest.mark.long
def test_bf_full():
    """Eight channels at 0.3%: decoder load, iterations, failures and latency."""
    run_unit(True, "bf_full", test_filter="streaming|idle_latency|failure_handoff",
             extra_env={"BF_STREAM_CODEWORDS": os.environ.get("BF_STREAM_CODEWORDS", "1000")})
