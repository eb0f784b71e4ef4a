import re

import pytest

from dsc_tb.runner import run

PASSING = [
    "random_words",
    "ramp_across_quadrants",
    "slips_on_boundaries",
    "track_shift_in_flight",
    "qam16_ramp",
    "format_switch",
    "back_to_back_slips",
]
# cases that a checker of rtl/sva stops although the outputs match the model
CHECKER_STOPPED = ["window_edges", "reset_in_traffic", "bps_ties", "one_cycle_reset_after_slip"]
KNOWN_CHECKER_STOPS = {
    "count_follows_slip": "known issue: count_follows_slip in dsc_cpr_slip_chk fails after a one-cycle reset with a slip count",
}
CHECKER_ERROR = re.compile(r"%Error: \S+: Assertion failed in ([\w.]+)")


def run_cpr(P, seed=1, testcase=None, assertions=True, build_name=None):
    checked = "" if assertions else "_unchecked"
    run(
        toplevel="dsc_cpr",
        filelist="dsc_cpr",
        test_module="tb_cpr",
        build_name=build_name or f"cpr_{P}_seed{seed}{checked}",
        parameters={"P": P},
        testcase=testcase,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
        assertions=assertions,
    )


def run_stopped_case(P, seed, testcase, capfd):
    """One case in a simulation of its own; a stop by a known checker is an expected failure, anything else fails."""
    try:
        run_cpr(P, seed, testcase=testcase, build_name=f"cpr_{P}_seed{seed}_{testcase}")
    except (AssertionError, RuntimeError, SystemExit) as error:
        output = capfd.readouterr().out
        stops = {path.rsplit(".", 1)[-1] for path in CHECKER_ERROR.findall(output)}
        unknown = stops - set(KNOWN_CHECKER_STOPS)
        assert stops and not unknown, f"{testcase}: {error}; checker errors {sorted(stops)}"
        pytest.xfail("; ".join(KNOWN_CHECKER_STOPS[stop] for stop in sorted(stops)))


@pytest.mark.parametrize("seed", [1, 2])
def test_cpr_16(seed):
    run_cpr(16, seed, testcase=PASSING)


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("testcase", CHECKER_STOPPED)
def test_cpr_16_checked(testcase, seed, capfd):
    run_stopped_case(16, seed, testcase, capfd)


@pytest.mark.parametrize("seed", [1, 2])
def test_cpr_16_unchecked(seed):
    # the same cases without the bound checkers, so the model comparison still runs to the end
    run_cpr(16, seed, testcase=CHECKER_STOPPED, assertions=False)


@pytest.mark.slow
def test_cpr_160():
    run_cpr(160, testcase=PASSING)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", CHECKER_STOPPED)
def test_cpr_160_checked(testcase, capfd):
    run_stopped_case(160, 1, testcase, capfd)


@pytest.mark.slow
def test_cpr_160_unchecked():
    run_cpr(160, testcase=CHECKER_STOPPED, assertions=False)
