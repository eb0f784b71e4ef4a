import pytest

from dsc_tb.runner import run


def run_adapt(P, seed=1, testcase=None, build_name=None):
    run(
        toplevel="dsc_adapt",
        filelist="dsc_adapt",
        test_module="tb_adapt",
        build_name=build_name or f"adapt_{P}_seed{seed}",
        parameters={"P": P, "PH_DELAY": 12},
        testcase=testcase,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed), "DSC_PH_DELAY": "12"},
    )


@pytest.mark.parametrize("seed", [1, 2])
def test_adapt_16(seed):
    run_adapt(16, seed)


@pytest.mark.slow
def test_adapt_160():
    run_adapt(160, testcase=["modes_by_epoch", "tap_commands", "forced_singularity", "reset_in_traffic"])
