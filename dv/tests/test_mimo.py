import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_mimo(P, testcase=None, seed=1):
    run(
        toplevel="dsc_mimo",
        filelist="dsc_mimo",
        test_module="tb_mimo",
        build_name=f"mimo_{P}_seed{seed}",
        parameters={"P": P},
        testcase=testcase,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_mimo_16(seed):
    run_mimo(16, seed=seed)


@pytest.mark.slow
def test_mimo_160():
    run_mimo(160)
