import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


@pytest.mark.parametrize("seed", seeds(test=(1,), slow=(2, 3, 4, 5)))
def test_top_smoke_reduced(seed):
    run(
        toplevel="dsc_top",
        filelist="dsc_top",
        test_module="tb_top_smoke",
        build_name=f"top_smoke_16_256_{seed}",
        parameters={"P": 16, "N": 256},
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": str(seed)},
    )
