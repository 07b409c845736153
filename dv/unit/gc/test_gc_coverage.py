"""Runner for the GC read count edge tests"""

from test_gc import run


def test_gc_coverage_ci():
    run(False, "gc_coverage_ci", test_module="gc_coverage_tests")
