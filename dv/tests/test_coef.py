import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_coef(P, N, seed=1):
    run(
        toplevel="dsc_cd_coef",
        filelist="dsc_cd_coef",
        test_module="tb_coef",
        build_name=f"coef_{N}" + (f"_seed{seed}" if seed != 1 else ""),
        parameters={"P": P, "N": N},
        extra_env={"DSC_P": str(P), "DSC_N": str(N), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_coef_reduced(seed):
    run_coef(16, 256, seed)


@pytest.mark.slow
def test_coef_full():
    run_coef(160, 2048)
