import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

# PH_DELAY of dsc_params.vh at each built size, and the module default
TOP_DELAY = {16: 49, 160: 37}
DEFAULT_DELAY = 12


def run_adapt(P, seed=1, ph_delay=None, testcase=None):
    ph_delay = TOP_DELAY[P] if ph_delay is None else ph_delay
    run(
        toplevel="dsc_adapt",
        filelist="dsc_adapt",
        test_module="tb_adapt",
        build_name=f"adapt_{P}_delay{ph_delay}_seed{seed}",
        parameters={"P": P, "PH_DELAY": ph_delay},
        testcase=testcase,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed), "DSC_PH_DELAY": str(ph_delay)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_adapt_16(seed):
    run_adapt(16, seed)


def test_adapt_16_default_delay():
    run_adapt(16, 3, ph_delay=DEFAULT_DELAY)


@pytest.mark.slow
def test_adapt_160():
    run_adapt(160, testcase=["modes_by_epoch", "tap_commands", "start_setting", "leak_shifts", "forced_singularity", "rde_levels", "qam_dd_levels", "reset_in_traffic"])
