"""Runner for the command pipeline stall tests"""

from cocotb_tools.runner import get_runner

from test_cmdq_ports import BUILD, HERE, sources


def test_cmdq_stall():
    runner = get_runner("verilator")
    build = BUILD.parent / "cmdq_stall"
    runner.build(
        sources=sources() + [HERE / "anf_cmdq_stall_tb.sv"],
        hdl_toplevel="anf_cmdq_stall_tb",
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_cmdq_stall_tb", test_module="cmdq_stall_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"))
