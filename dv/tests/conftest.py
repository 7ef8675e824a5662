import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

TESTS = Path(__file__).resolve().parent


def _is_top(item):
    return Path(item.path).parent == TESTS / "top"


def _is_model(item):
    return Path(item.path).parent == TESTS / "model"


def _order(item, firsts):
    if item in firsts:
        return 0
    if not _is_top(item):
        return 1
    return 2 if item.get_closest_marker("slow") else 3


# Under --dist loadgroup every simulation runs on its own, so that the entries of a long file
# spread over the workers, and the model's tests stay together by file. The first test of each
# shared top-level build starts at once, the slow one first, so that both builds are made while
# the other workers run the unit testbenches and the model. The remaining top-level tests follow,
# slow ones first.
def pytest_collection_modifyitems(config, items):
    firsts = []
    for build in ("default", "reduced"):
        same = [item for item in items
                if _is_top(item) and ("reduced" in item.name) == (build == "reduced")]
        same.sort(key=lambda item: item.get_closest_marker("slow") is None)
        firsts += same[:1]
    items.sort(key=lambda item: _order(item, firsts))
    for item in items:
        group = Path(item.path).relative_to(TESTS).as_posix() if _is_model(item) else item.nodeid
        item.add_marker(pytest.mark.xdist_group(group))
