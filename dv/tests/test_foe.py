import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

PASSING = [
    "nco_rotation",
    "tracking",
    "smoothed_tracking",
    "reset_in_traffic",
    "track_with_loads",
    "capture_edge",
    "longest_window",
    "track_set_on_untracked_window",
]


def run_foe(P, seed=1, testcase=None, build_name=None):
    run(
        toplevel="dsc_foe",
        filelist="dsc_foe",
        test_module="tb_foe",
        build_name=build_name or f"foe_{P}_seed{seed}",
        parameters={"P": P},
        testcase=testcase,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_foe_16(seed):
    run_foe(16, seed, testcase=PASSING)


def test_foe_16_load_meets_estimate():
    run_foe(16, 1, testcase="load_meets_estimate", build_name="foe_16_load")


@pytest.mark.slow
def test_foe_160():
    run_foe(160, testcase=PASSING)
