import pytest

from dsc_tb.runner import run


def run_coef(P, N):
    run(
        toplevel="dsc_cd_coef",
        filelist="dsc_cd_coef",
        test_module="tb_coef",
        build_name=f"coef_{N}",
        parameters={"P": P, "N": N},
        extra_env={"DSC_P": str(P), "DSC_N": str(N)},
    )


def test_coef_reduced():
    run_coef(16, 256)


@pytest.mark.slow
def test_coef_full():
    run_coef(160, 2048)
