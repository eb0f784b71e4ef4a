import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_seq(p, n, seed):
    run(
        toplevel="dsc_ctrl_seq",
        filelist="dsc_ctrl_seq",
        test_module="tb_seq",
        build_name=f"seq_{p}_{n}_seed{seed}",
        parameters={"P": p, "N": n},
        extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_seq_16(seed):
    run_seq(16, 256, seed)


def test_seq_160():
    run_seq(160, 2048, 1)
