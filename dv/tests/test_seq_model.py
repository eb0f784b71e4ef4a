import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

MATCHING = ["timeout_in_each_state", "reset_in_each_state", "firmware_commits_during_acquisition", "random_traffic",
            "fallback_from_each_state", "reset_in_idle"]


def run_seq_model(p, n, seed, testcase=MATCHING):
    run(
        toplevel="dsc_ctrl_seq",
        filelist="dsc_ctrl_seq",
        test_module="tb_seq_model",
        build_name=f"seq_model_{p}_{n}_seed{seed}",
        parameters={"P": p, "N": n},
        testcase=testcase,
        extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_seq_model_16(seed):
    run_seq_model(16, 256, seed)


def test_seq_model_timeout_lowered():
    run_seq_model(16, 256, 1, testcase="timeout_lowered_in_state")


@pytest.mark.slow
def test_seq_model_160():
    run_seq_model(160, 2048, 1)


# 65,535 timeouts at one per step tick take about 18 minutes of simulation
@pytest.mark.slow
def test_seq_model_timeout_count_saturates():
    run_seq_model(16, 256, 1, testcase="timeout_count_saturates")
