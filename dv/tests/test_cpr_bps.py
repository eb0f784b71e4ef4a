import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

CASES = [
    "bps_window_edges",
    "bps_trial_ties",
    "bps_ramp_across_quadrants",
    "slip_counted_once",
]


def run_bps(P, seed=1):
    run(
        toplevel="dsc_cpr",
        filelist="dsc_cpr",
        test_module="tb_cpr_bps",
        build_name=f"cpr_bps_{P}_seed{seed}",
        parameters={"P": P},
        testcase=CASES,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_cpr_bps_16(seed):
    run_bps(16, seed)


# P = 32 has four groups per word, between the two shipped sizes
def test_cpr_bps_32():
    run_bps(32)


@pytest.mark.slow
def test_cpr_bps_160():
    run_bps(160)
