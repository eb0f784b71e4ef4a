import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds

CASES = [
    "random_words",
    "ramp_across_quadrants",
    "slips_on_boundaries",
    "window_edges",
    "track_shift_in_flight",
    "reset_in_traffic",
    "qam16_ramp",
    "qam16_gain",
    "bps_ties",
    "format_switch",
    "back_to_back_slips",
    "one_cycle_reset_after_slip",
]


def run_cpr(P, seed=1):
    run(
        toplevel="dsc_cpr",
        filelist="dsc_cpr",
        test_module="tb_cpr",
        build_name=f"cpr_{P}_seed{seed}",
        parameters={"P": P},
        testcase=CASES,
        extra_env={"DSC_P": str(P), "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
def test_cpr_16(seed):
    run_cpr(16, seed)


@pytest.mark.slow
def test_cpr_160():
    run_cpr(160)
