"""Shared Verilator builds for the pytest runners"""

import fcntl
import hashlib
import os
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator, VerilatorControlFile


ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build"))
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))


def rtl_sources():
    """Design sources with the packages first, or the file list where one exists."""
    for listing in (RTL / "anf_top_ci.f", RTL / "anf_top.f"):
        if listing.exists():
            names = [line.split("//")[0].split("#")[0].strip() for line in listing.read_text().splitlines()]
            return [RTL / Path(name).name for name in names if name and name[0] not in "-+"]
    files = sorted(RTL.glob("*.sv"))
    packages = [path for path in files if path.stem.endswith("_pkg")]
    packages.sort(key=lambda path: path.stem != "anf_pkg")
    return packages + [path for path in files if path not in packages]


class ScopedVerilator(Verilator):
    """Verilator runner that leaves the design's own signals private.

    The stock runner makes every signal public, which keeps Verilator from
    optimizing the design's combinational logic and slows the top level down
    by orders of magnitude. Testbench signals are made public by anf_tb.vlt.
    """

    native_sources = ()

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [argument for argument in commands[0] if argument != "--public-flat-rw"]
        # Size both build steps to the cores this process may use, which taskset can limit
        commands[0] += ["-j", str(build_jobs())] + [str(path) for path in self.native_sources]
        make = commands[1]
        make[make.index("-j") + 1] = str(build_jobs())
        # Lower C++ optimization halves the compile time and runs no slower here
        commands[1] = commands[1] + ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
        return commands


def build_jobs():
    return max(1, min(4, len(os.sched_getaffinity(0))))


def control_files(toplevel):
    names = ["anf_tb.vlt"] + (["anf_tb_phy_top.vlt"] if toplevel == "anf_tb_phy" else []) \
        + (["anf_tb_pair.vlt"] if toplevel == "anf_tb_pair" else [])
    return [ROOT / "dv" / "tb" / name for name in names]


_builds = {}


def _stamp(sources, arguments):
    digest = hashlib.sha256(repr(arguments).encode())
    for path in sources:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def build(toplevel, sources, name, parameters=None, extra_args=(), defines=None):
    """Build once for each build name, whichever test file or pytest worker asks first."""
    if name in _builds:
        return _builds[name]
    # Bind the plan's cover points into every build of the top in a coverage run
    if os.environ.get("ANF_COVERAGE_DIR") and any(Path(path).name == "anf_top.sv" for path in sources):
        sources = [*sources, ROOT / "dv" / "tb" / "anf_tb_cover.sv"]
    # Bind the SVA forms of the formal proofs and the staging bit flip into every build of the top
    if any(Path(path).name == "anf_top.sv" for path in sources):
        sources = [*sources, ROOT / "dv" / "tb" / "anf_tb_props.sv", ROOT / "dv" / "tb" / "anf_tb_inject.sv"]
    runner = ScopedVerilator()
    build_dir = BUILD_ROOT / name
    build_dir.mkdir(parents=True, exist_ok=True)
    native = [str(path) for path in sources if Path(path).suffix == ".cpp"]
    sources = [str(path) for path in sources if Path(path).suffix != ".cpp"]
    runner.native_sources = native
    arguments = dict(
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                    "--x-initial", "unique", "-O2", *extra_args],
        parameters=parameters or {},
        defines=defines or {},
        timescale=("1ns", "1ps"),
    )
    controls = [str(path) for path in control_files(toplevel)]
    stamp = _stamp(controls + sources + native, arguments)
    stamp_file = build_dir / "anf_build.stamp"
    # Let one pytest worker build while the others wait, then reuse its build
    with open(BUILD_ROOT / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp_file.exists() and stamp_file.read_text() == stamp:
            runner.build_dir = build_dir
            runner.hdl_toplevel = toplevel
            runner.hdl_toplevel_lang = "verilog"
            runner.timescale = arguments["timescale"]
        else:
            stamp_file.unlink(missing_ok=True)
            runner.build(sources=[VerilatorControlFile(path) for path in controls] + sources, **arguments)
            stamp_file.write_text(stamp)
    _builds[name] = (runner, build_dir)
    return runner, build_dir


def run(runner, build_dir, toplevel, module, testcase, seed=1, extra_env=None, rand_reset=2, plusargs=()):
    # The runner passes this process's sys.path on as PYTHONPATH
    for path in (str(ROOT / "dv" / "tests"), str(ROOT)):
        if path not in sys.path:
            sys.path.insert(0, path)
    environment = dict(extra_env or {})
    results = runner.test(
        test_module=module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir / "run" / testcase,
        seed=seed,
        extra_env=environment,
        plusargs=["+verilator+seed+1", f"+verilator+rand+reset+{rand_reset}", *plusargs],
        log_file=build_dir / "run" / f"{testcase}.log",
    )
    return results


def testbench_sources():
    names = ("anf_tb_axi_mem.cpp", "anf_tb_axi_mem.sv", "anf_tb_stall.sv", "anf_tb_phy_meter.sv", "anf_tb_phy.sv",
             "anf_tb.sv")
    return [ROOT / "dv" / "tb" / name for name in names]
