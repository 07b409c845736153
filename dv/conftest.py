"""Markers, test order and processor time shared by the unit and top-level tests"""

import fcntl
import hashlib
import itertools
import os
import re
import resource
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner

# Slowest tests first, by test name or case, so that the workers of a parallel run end together
FIRST = [
    "test_gc_steady_writes",
    "test_gc_random_mix",
    "test_recov_ci",
    "test_bf_ci",
    "test_dsched_ci",
    "test_ms",
    "test_stripe_frozen_bad_row",
    "test_stream_shifted_host_read_minimum",
    "test_stripe_order_two_streams",
    "test_gc_cas_loses",
    "test_gc_basic",
    "test_program_fail_queued_jobs",
    "test_sweep_during_program_suspend",
    "test_xor_out_refetch_fail",
    "test_gc_undecodable_victim",
    "test_read_flood_write_progress",
    "test_parity_die_fail_open_stripe",
    "test_gc_refresh",
    "test_join_around_last_slot",
    "test_rw_basic",
    "test_gc_erase_fail",
    "test_chan[1]",
    "test_gc_under_host_read_minimum",
    "test_gc_read_timeout",
    "test_sweep_overlap_own_setting",
    "test_gc_crc_only_codeword",
    "test_gc_even_members",
    "test_read_wait",
    "test_free_count_after_restore",
    "test_map_writeback_eviction",
    "test_gc_restored_written",
    "test_random_mix",
    "test_gc_rebuild_fails",
    "test_erase_suspend_budget",
    "test_gc_epoch_cam_wait",
    "test_program_fail_mid_stripe",
    "test_die_timeout_program",
    "test_bad_die_table",
]

# Coverage runs and planted-fault runs, set by make coverage and scripts/mutants.py
COVERAGE_DIR = os.environ.get("ANF_COVERAGE_DIR", "")
MUTANT = os.environ.get("ANF_MUTANT", "")
ROOT = Path(__file__).resolve().parents[1]
COVERAGE_CONTROL = ROOT / "dv" / "coverage" / "anf_cover.vlt"

# Split the generated C++ into small functions and files. A coverage build otherwise spends
# most of its time in the optimizer on a few very large functions.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split", "4000", "--output-split-cfuncs", "400",
                 str(COVERAGE_CONTROL)]

# Compile unit and coverage models at -O1, as the top-level builds are. The stock -Os takes
# twice as long to compile anf_ms, and its test runs no faster for it.
LOW_OPTIMIZATION = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

_verilator_build = cocotb_runner.Verilator.build
_verilator_test = cocotb_runner.Verilator.test
_run_numbers = itertools.count()


def _source_digest(arguments):
    settings = {key: value for key, value in arguments.items() if key != "build_dir"}
    digest = hashlib.sha256(repr(sorted(settings.items())).encode())
    for source in arguments.get("sources", []):
        digest.update(Path(getattr(source, "value", source)).read_bytes())
    return digest.hexdigest()


# Unit testbenches whose tests touch only the signals of their top module. The stock runner
# makes every signal public, which keeps Verilator from optimizing the design, so these are
# built with only the top module public.
PRIVATE_TOPS = ("anf_ms", "anf_recov_tb")


def _commands(runner, private):
    commands = type(runner)._build_command(runner)
    if private:
        control = Path(runner.build_dir) / "anf_private.vlt"
        control.parent.mkdir(parents=True, exist_ok=True)
        control.write_text(f'`verilator_config\npublic_flat_rw -module "{runner.hdl_toplevel}" -var "*"\n')
        verilate = [argument for argument in commands[0] if argument != "--public-flat-rw"]
        first = next(index for index, argument in enumerate(verilate) if argument.endswith("verilator.cpp"))
        commands[0] = [*verilate[:first], str(control), *verilate[first:]]
    if COVERAGE_DIR or type(runner) is cocotb_runner.Verilator:
        commands[-1] = [*commands[-1], *LOW_OPTIMIZATION]
    return commands


def _build(self, *args, **kwargs):
    unit = type(self) is cocotb_runner.Verilator
    private = unit and kwargs.get("hdl_toplevel") in PRIVATE_TOPS
    if COVERAGE_DIR:
        # The control file goes first, because it applies only to files read after it
        kwargs["build_args"] = [*COVERAGE_ARGS[-1:], *kwargs.get("build_args", []), *COVERAGE_ARGS[:-1]]
    if unit or COVERAGE_DIR:
        self._build_command = lambda: _commands(self, private)
    if not MUTANT and not unit:
        return _verilator_build(self, *args, **kwargs)

    # Share one model per testbench, keyed by its sources and settings. A planted-fault run shares it
    # between all faults, because the fault copy carries every fault behind a run-time selector. A test
    # run shares it between the unit tests that build the same testbench, and the next pytest run builds it again.
    digest = _source_digest({**kwargs, "runner": type(self).__name__})
    if MUTANT:
        models, stamp = Path(os.environ["ANF_MUTANT_MODELS"]), digest
    else:
        models = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "models"
        stamp = f"{digest} {os.environ.get('PYTEST_XDIST_TESTRUNUID', os.getpid())}"
    shared = models.resolve() / digest[:16]
    shared.mkdir(parents=True, exist_ok=True)
    kwargs["build_dir"] = shared
    self.shared_model = True
    stamp_file = shared / "anf_model.stamp"
    with open(shared / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp_file.exists() and stamp_file.read_text() == stamp:
            print(f"reusing the model in {shared}", flush=True)
            self.build_dir = shared
            self.hdl_toplevel = kwargs.get("hdl_toplevel")
            self.timescale = kwargs.get("timescale")
            self._set_verilog_sources(kwargs.get("verilog_sources", []))
            self._set_vhdl_sources(kwargs.get("vhdl_sources", []))
            self._set_sources(kwargs.get("sources", []))
            return None
        stamp_file.unlink(missing_ok=True)
        kwargs["always"] = True
        result = _verilator_build(self, *args, **kwargs)
        stamp_file.write_text(stamp)
        return result


def _test(self, *args, **kwargs):
    plusargs = list(kwargs.get("plusargs", []))
    if getattr(self, "shared_model", False):
        # Run the shared model, with results and logs still in the caller's own folders
        kwargs["build_dir"] = self.build_dir
        if kwargs.get("results_xml"):
            Path(kwargs["results_xml"]).parent.mkdir(parents=True, exist_ok=True)
    if MUTANT:
        plusargs.append(f"+anf_mutant={MUTANT}")
    if COVERAGE_DIR:
        name = f"{kwargs.get('testcase') or kwargs.get('test_module')}"
        name = re.sub(r"[^A-Za-z0-9_.-]", "_", f"{os.getpid()}-{next(_run_numbers)}-{name}")
        plusargs.append(f"+verilator+coverage+file+{Path(COVERAGE_DIR).resolve() / name}.dat")
    kwargs["plusargs"] = plusargs
    return _verilator_test(self, *args, **kwargs)


cocotb_runner.Verilator.build = _build
cocotb_runner.Verilator.test = _test

PROCESSOR_TIME = pytest.StashKey[float]()
SUMMARY_LENGTH = 15
processor_times = {}


def pytest_configure(config):
    config.addinivalue_line("markers", "long: runs outside CI, from its own make target")


def pytest_collection_modifyitems(config, items):
    def rank(item):
        case = item.callspec.id if hasattr(item, "callspec") else item.name
        for index, name in enumerate(FIRST):
            if name in (item.name, case):
                return index
        return len(FIRST)

    # A planted-fault run stops at its first failing test, so there the quick tests go first
    items.sort(key=rank, reverse=bool(MUTANT))


def processor_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


# Count setup with the test, because a shared build runs in the setup of its first test
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_setup(item):
    item.stash[PROCESSOR_TIME] = processor_seconds()
    yield


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    if call.when == "call" and PROCESSOR_TIME in item.stash:
        item.user_properties.append(("processor_seconds", processor_seconds() - item.stash[PROCESSOR_TIME]))
    yield


def pytest_runtest_logreport(report):
    if report.when == "call":
        for name, value in report.user_properties:
            if name == "processor_seconds":
                processor_times[report.nodeid] = value


def pytest_terminal_summary(terminalreporter):
    if not processor_times:
        return
    terminalreporter.section("processor time")
    for nodeid, seconds in sorted(processor_times.items(), key=lambda entry: -entry[1])[:SUMMARY_LENGTH]:
        terminalreporter.write_line(f"{seconds:8.1f} s  {nodeid}")
    terminalreporter.write_line(f"{sum(processor_times.values()):8.1f} s  total of {len(processor_times)} tests")
