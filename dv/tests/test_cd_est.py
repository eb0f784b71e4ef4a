import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

CASES = [
    "sweep_matches_model",
    "reset_fields_and_block_wrap",
    "ties_and_saturated_candidates",
    "abort_restart_and_reset",
    "index_names_last_request",
    "vertex_between_candidates",
    "vertex_clamp_and_window_edge",
]


def run_cd_est(seed, testcase):
    run(
        toplevel="dsc_cd_est",
        filelist="dsc_cd_est",
        test_module="tb_cd_est",
        build_name=f"cd_est_{seed}",
        extra_env={"DSC_SEED": str(seed)},
        testcase=testcase,
    )


@pytest.mark.parametrize("seed", seeds())
def test_cd_est(seed):
    run_cd_est(seed, CASES)
