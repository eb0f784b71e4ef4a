import pytest

from dsc_tb.runner import run


def run_mon_model(p, seed, testcase=None):
    run(
        toplevel="dsc_monitor",
        filelist="dsc_monitor",
        test_module="tb_mon_model",
        build_name=f"mon_model_{p}_seed{seed}",
        parameters={"P": p},
        testcase=testcase,
        extra_env={"DSC_P": str(p), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", [1, 2])
def test_mon_model_16(seed):
    run_mon_model(16, seed)


@pytest.mark.slow
def test_mon_model_160():
    run_mon_model(160, 1)
