import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

MATCHING = ["snr_and_evm_at_three_levels", "dgd_and_pdl_of_known_taps", "snapshot_while_taps_update",
            "counters_fields_and_resets"]


def run_mon_model(p, seed, testcase=MATCHING):
    run(
        toplevel="dsc_monitor",
        filelist="dsc_monitor",
        test_module="tb_mon_model",
        build_name=f"mon_model_{p}_seed{seed}",
        parameters={"P": p},
        testcase=testcase,
        extra_env={"DSC_P": str(p), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_mon_model_16(seed):
    run_mon_model(16, seed)


def test_mon_model_saturation():
    run_mon_model(16, 1, testcase="counters_saturate_and_clear")


@pytest.mark.slow
def test_mon_model_160():
    run_mon_model(160, 1)
