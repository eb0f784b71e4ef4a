import pytest

from dsc_tb.runner import run

PASSING = ["ramp_across_quadrants", "slips_on_boundaries", "window_edges", "track_shift_in_flight", "reset_in_traffic"]
CONSECUTIVE_SLIPS = ["random_words", "back_to_back_slips"]
CHECKER_ISSUE = "known issue: slip_single_pulse in dsc_cpr_chk fails when slips fall on consecutive ticks"


def run_cpr(P, seed=1, testcase=None, assertions=True):
    checked = "" if assertions else "_unchecked"
    run(
        toplevel="dsc_cpr",
        filelist="dsc_cpr",
        test_module="tb_cpr",
        build_name=f"cpr_{P}_seed{seed}{checked}",
        parameters={"P": P},
        testcase=testcase,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
        assertions=assertions,
    )


@pytest.mark.parametrize("seed", [1, 2])
def test_cpr_16(seed):
    run_cpr(16, seed, testcase=PASSING)


@pytest.mark.xfail(strict=False, reason=CHECKER_ISSUE)
@pytest.mark.parametrize("seed", [1, 2])
def test_cpr_16_consecutive_slips(seed):
    run_cpr(16, seed, testcase=CONSECUTIVE_SLIPS)


@pytest.mark.parametrize("seed", [1, 2])
def test_cpr_16_consecutive_slips_unchecked(seed):
    # same cases without the bound checker, so the model comparison still runs
    run_cpr(16, seed, testcase=CONSECUTIVE_SLIPS, assertions=False)


@pytest.mark.slow
def test_cpr_160():
    run_cpr(160, testcase=PASSING)


@pytest.mark.slow
@pytest.mark.xfail(strict=False, reason=CHECKER_ISSUE)
def test_cpr_160_consecutive_slips():
    run_cpr(160, testcase=CONSECUTIVE_SLIPS)
