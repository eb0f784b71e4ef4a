import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_top(P, N, testcase=None, seed=1):
    run(
        toplevel="dsc_top",
        filelist="dsc_top",
        test_module="tb_top_cd",
        build_name=f"top_cd_{P}_{N}",
        parameters={"P": P, "N": N},
        testcase=testcase,
        extra_env={"DSC_P": str(P), "DSC_N": str(N), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds(test=(1,), slow=(2, 3, 4, 5)))
@pytest.mark.parametrize(
    "testcase",
    [
        "commits_under_traffic",
        "commits_back_to_back",
        "hard_reset_under_traffic",
        "soft_reset_under_traffic",
        "front_end_saturation",
    ],
)
def test_top_cd_reduced(testcase, seed):
    run_top(16, 256, testcase, seed)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", ["commits_under_traffic", "hard_reset_under_traffic", "soft_reset_under_traffic"])
def test_top_cd_full(testcase):
    run_top(160, 2048, testcase)
