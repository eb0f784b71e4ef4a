import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_demap(P, seed=1):
    run(
        toplevel="dsc_demap",
        filelist="dsc_demap",
        test_module="tb_demap",
        build_name=f"demap_{P}_seed{seed}",
        parameters={"P": P},
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_demap_16(seed):
    run_demap(16, seed)


@pytest.mark.slow
def test_demap_160():
    run_demap(160)
