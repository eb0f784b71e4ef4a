import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

CASES = [
    "bps_window_edges",
    "bps_trial_ties",
    "bps_ramp_across_quadrants",
    "slip_counted_once",
]


# cases that fail at a size and seed, run apart as expected failures, with the reason
KNOWN = {
    (16, 1, "slip_counted_once"): "the 13-group window spreads the 16QAM staircase at symbol 166 over about 25 "
    "groups of the unwrapped phase, which the track with K = 4 follows without passing the slip limit, so "
    "no slip is counted; every output equals the model",
}


def run_bps(P, seed=1, cases=None):
    cases = cases or [case for case in CASES if (P, seed, case) not in KNOWN]
    run(
        toplevel="dsc_cpr",
        filelist="dsc_cpr",
        test_module="tb_cpr_bps",
        build_name=f"cpr_bps_{P}_seed{seed}" + ("" if len(cases) > 1 else f"_{cases[0]}"),
        parameters={"P": P},
        testcase=cases,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_cpr_bps_16(seed):
    run_bps(16, seed)


@pytest.mark.parametrize(
    "P, seed, case", [pytest.param(P, seed, case, marks=pytest.mark.xfail(strict=True, reason=reason))
                      for (P, seed, case), reason in KNOWN.items()]
)
def test_cpr_bps_known(P, seed, case):
    run_bps(P, seed, [case])


# P = 32 has four groups per word, between the two shipped sizes
def test_cpr_bps_32():
    run_bps(32)


@pytest.mark.slow
def test_cpr_bps_160():
    run_bps(160)
