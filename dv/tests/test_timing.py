import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


@pytest.mark.parametrize("seed", seeds())
def test_timing(seed):
    run(
        toplevel="dsc_timing",
        filelist="dsc_timing",
        test_module="tb_timing",
        build_name=f"timing_{seed}",
        extra_env={"DSC_SEED": str(seed)},
    )
