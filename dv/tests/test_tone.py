import pytest

from dsc_tb.runner import run

CASES = [
    "random_spectra_and_loads",
    "clamps_saturation_and_silence",
    "reset_in_traffic",
    "short_resets_and_later_sets",
    "new_epoch_at_block_zero",
]


def run_tone(p, n, seed, testcase=CASES):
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


@pytest.mark.slow
def test_tone_full():
    run_tone(160, 2048, 1)
