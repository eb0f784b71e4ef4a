import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_mon(p, seed, testcase=None):
    run(
        toplevel="dsc_monitor",
        filelist="dsc_monitor",
        test_module="tb_mon",
        build_name=f"mon_{p}_seed{seed}",
        parameters={"P": p},
        testcase=testcase,
        extra_env={"DSC_P": str(p), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_mon_16(seed):
    run_mon(16, seed)


@pytest.mark.slow
def test_mon_160():
    run_mon(160, 1)
