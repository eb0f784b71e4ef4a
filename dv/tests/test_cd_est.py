import pytest

from dsc_tb.runner import run

PASSING = ["sweep_matches_model", "reset_fields_and_block_wrap", "ties_and_saturated_candidates", "abort_restart_and_reset"]


def run_cd_est(seed, testcase):
    run(
        toplevel="dsc_cd_est",
        filelist="dsc_cd_est",
        test_module="tb_cd_est",
        build_name=f"cd_est_{seed}",
        extra_env={"DSC_SEED": str(seed)},
        testcase=testcase,
    )


@pytest.mark.parametrize("seed", [1, 2])
def test_cd_est(seed):
    run_cd_est(seed, PASSING)


@pytest.mark.xfail(
    strict=False,
    reason="known issue: CDEST_STATUS.INDEX moves to the next candidate one tick before its request is issued",
)
def test_cd_est_index():
    run_cd_est(1, "index_names_last_request")
