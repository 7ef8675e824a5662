import resource
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

TESTS = Path(__file__).resolve().parent


def pytest_configure(config):
    config.addinivalue_line("markers", "build(cfg): the shared top-level build, by its "
                            "configuration, that a top-level test runs on")


def _is_top(item):
    return Path(item.path).parent == TESTS / "top"


def _is_model(item):
    return Path(item.path).parent == TESTS / "model"


# a test without a build marker is placed by its name
def _is_reduced(item):
    marker = item.get_closest_marker("build")
    if marker is None:
        return "reduced" in item.name
    return marker.args[0] == "CFG_REDUCED"


def _order(item, firsts):
    if item in firsts:
        return 0, firsts.index(item)
    if not _is_top(item):
        return 1, 0
    if _is_reduced(item):
        return 2, 0
    return (3 if item.get_closest_marker("slow") else 4), 0


# Under --dist loadgroup every simulation runs on its own, so that the entries of a long file
# spread over the workers, and the model's tests stay together by file. The first test of each
# shared top-level build starts at once, the slow one first, so that both builds are made while
# the other workers run the unit testbenches and the model. The remaining tests of the reduced
# build go next, because that model is ready long before the full-size one and its tests would
# otherwise wait behind tests blocked on the full-size build. The full-size tests follow, slow
# ones first. The order is taken after -m has deselected tests, because a deselected release test
# would otherwise be chosen as the first full-size test and that build would start last.
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(config, items):
    firsts = []
    for reduced in (False, True):
        same = [item for item in items if _is_top(item) and _is_reduced(item) == reduced]
        same.sort(key=lambda item: item.get_closest_marker("slow") is None)
        firsts += same[:1]
    items.sort(key=lambda item: _order(item, firsts))
    for item in items:
        group = Path(item.path).relative_to(TESTS).as_posix() if _is_model(item) else item.nodeid
        item.add_marker(pytest.mark.xdist_group(group))


def _cpu_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


# The CPU time of a test, its builds and simulations included, goes into the JUnit file, because
# the wall time of a test that waits for a shared build says little about its cost.
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_call(item):
    started = _cpu_seconds()
    yield
    item.user_properties.append(("cpu_s", f"{_cpu_seconds() - started:.1f}"))
