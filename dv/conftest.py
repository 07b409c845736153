"""Markers, test order and processor time shared by the unit and top-level tests"""

import resource

import pytest

# Slowest tests first, by test name or case, so that the workers of a parallel run end together
FIRST = [
    "test_erase_suspend_budget",
    "test_gc_cas_loses",
    "test_gc_steady_writes",
    "test_gc_random_mix",
    "test_gc_victim_pending_commits",
    "test_gc_even_members",
    "test_gc_undecodable_victim",
    "test_read_stream_throughput",
    "test_bf_ci",
    "test_ms",
    "test_read_wait",
    "test_gc_refresh",
    "test_gc_erase_fail",
    "test_gc_restored_written",
    "test_gc_epoch_cam_wait",
    "test_gc_read_timeout",
    "test_stripe_frozen_bad_row",
    "test_stripe_order_two_streams",
    "test_recov_ci",
    "test_bad_die_table",
    "test_read_flood_write_progress",
    "test_rw_basic",
    "test_random_mix",
    "test_map_writeback_eviction",
    "test_chan[1]",
    "test_dsched_ci",
]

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

    items.sort(key=rank)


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
