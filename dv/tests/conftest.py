import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE.parent, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


def pytest_collection_modifyitems(items):
    """Put the first test of dsc_top ahead of all others and the rest of them last.

    Every test of dsc_top has "top" in its file or test name, and the tests of
    one size share a single build that takes most of a run. One worker starts
    that build at once while the other workers run the unit tests, and the
    remaining tests of dsc_top find the build done instead of waiting for it.
    """
    top = [item for item in items if "top" in item.nodeid]
    rest = [item for item in items if "top" not in item.nodeid]
    items[:] = top[:1] + rest + top[1:]
