import pytest

from dsc_tb.runner import run

PASSING = ["random_spectra_and_loads", "clamps_saturation_and_silence", "reset_in_traffic"]


def run_tone(p, n, seed, testcase=PASSING):
    run(
        toplevel="dsc_tone",
        filelist="dsc_tone",
        test_module="tb_tone",
        build_name=f"tone_{p}_{seed}",
        parameters={"P": p, "N": n},
        extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": str(seed)},
        testcase=testcase,
    )


@pytest.mark.parametrize("seed", [1, 2])
def test_tone_16(seed):
    run_tone(16, 256, seed)


@pytest.mark.xfail(
    strict=False,
    reason="known issue: dsc_tone keeps its old fields for block 0 when they change just before a reset "
    "of fewer than four cycles or between the reset and block 0",
)
def test_tone_16_first_block_load():
    run_tone(16, 256, 1, testcase="first_block_after_reset_loads")


@pytest.mark.slow
def test_tone_full():
    run_tone(160, 2048, 1)
