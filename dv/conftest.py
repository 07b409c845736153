"""Markers shared by the unit and top-level tests"""


def pytest_configure(config):
    config.addinivalue_line("markers", "long: runs outside CI, from its own make target")
