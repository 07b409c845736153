"""Runner for the open-stripe rebuild start tests"""

from cocotb_tools import runner as cocotb_runner

from test_rebuild import BUILD, BUILD_JOBS, HERE, RTL, SOURCES


def test_rebuild_start_ci():
    runner = cocotb_runner.get_runner("verilator")
    build = BUILD / "start_ci"
    jobs = cocotb_runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        runner.build(
            sources=[RTL / s for s in SOURCES] + [HERE / "anf_recov_rebuild_tb.sv"],
            hdl_toplevel="anf_recov_rebuild_tb",
            build_dir=build,
            parameters={"FULL": 0},
            build_args=["--assert", "-O2"],
            always=True,
        )
    finally:
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner.test(hdl_toplevel="anf_recov_rebuild_tb", test_module="rebuild_start_tests", test_dir=HERE,
                build_dir=build, results_xml=str(build / "results.xml"))
