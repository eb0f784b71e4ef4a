import resource
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for path in (HERE.parent, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# tests listed by CPU time at the end of a run
CPU_REPORT_LENGTH = 40


def shares_results(item):
    """True where a test takes results that other tests of its file also use.

    Those are a module-scoped fixture or a cached function of the module, which
    each worker would compute again for its own share of the file.
    """
    module = getattr(item, "module", None)
    if module is not None and any(hasattr(value, "cache_info") for value in vars(module).values()):
        return True
    definitions = getattr(item, "_fixtureinfo", None)
    if definitions is None:
        return False
    return any(fixture.scope == "module" for fixtures in definitions.name2fixturedefs.values() for fixture in fixtures)


def pytest_collection_modifyitems(items):
    """Put the first test of dsc_top ahead of all others and the rest of them last.

    Every test of dsc_top has "top" in its file or test name, and the tests of
    one size share a single build that takes most of a run. One worker starts
    that build at once while the other workers run the unit tests, and the
    remaining tests of dsc_top find the build done instead of waiting for it.

    The tests of a file that share results go to one worker when pytest-xdist
    runs with --dist loadgroup.
    """
    for item in items:
        if shares_results(item):
            item.add_marker(pytest.mark.xdist_group(item.path.stem))
    top = [item for item in items if "top" in item.nodeid]
    rest = [item for item in items if "top" not in item.nodeid]
    items[:] = top[:1] + rest + top[1:]


def cpu_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


cpu_start = pytest.StashKey[float]()
cpu_spent = []


def pytest_runtest_setup(item):
    item.stash[cpu_start] = cpu_seconds()


# Builds and simulations run in child processes of the worker, which counts
# them once they have exited, so the figure holds both.
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    if call.when == "call" and cpu_start in item.stash:
        outcome.get_result().user_properties.append(("cpu_s", cpu_seconds() - item.stash[cpu_start]))


def pytest_runtest_logreport(report):
    for name, value in report.user_properties:
        if name == "cpu_s" and report.when == "call":
            cpu_spent.append((value, report.nodeid))


def pytest_terminal_summary(terminalreporter):
    if not cpu_spent:
        return
    cpu_spent.sort(reverse=True)
    terminalreporter.section(f"most CPU time, {len(cpu_spent)} tests, {sum(s for s, _ in cpu_spent):.0f} s in all")
    for seconds, nodeid in cpu_spent[:CPU_REPORT_LENGTH]:
        terminalreporter.write_line(f"{seconds:8.1f}s cpu  {nodeid}")
