import pytest

from dsc_tb.runner import ROOT, read_filelist, run
from dsc_tb.seeds import seeds

HARNESS = ROOT / "dv" / "tests" / "hdl" / "dsc_framer_pair.v"


def run_pair(P, N, seed=1):
    run(
        toplevel="dsc_framer_pair",
        filelist="dsc_cd_framer",
        test_module="tb_framer",
        build_name=f"framer_{P}_{N}" + (f"_seed{seed}" if seed != 1 else ""),
        parameters={"P": P, "N": N},
        extra_sources=read_filelist("dsc_cd_deframer") + [HARNESS],
        extra_env={"DSC_P": str(P), "DSC_N": str(N), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize(
    "P,N", [(16, 256), (20, 256), pytest.param(160, 2048, marks=pytest.mark.slow)]
)
@pytest.mark.parametrize("seed", seeds())
def test_framer(P, N, seed):
    run_pair(P, N, seed)
