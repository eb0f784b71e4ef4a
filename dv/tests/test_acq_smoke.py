import pytest

from dsc_tb.runner import run


def test_timing_smoke():
    run(
        toplevel="dsc_timing",
        filelist="dsc_timing",
        test_module="tb_timing_smoke",
        build_name="timing_smoke",
        extra_env={"DSC_SEED": "1"},
    )


def test_cd_est_smoke():
    run(
        toplevel="dsc_cd_est",
        filelist="dsc_cd_est",
        test_module="tb_cd_est_smoke",
        build_name="cd_est_smoke",
        extra_env={"DSC_SEED": "1"},
    )


def run_tone(p, n):
    run(
        toplevel="dsc_tone",
        filelist="dsc_tone",
        test_module="tb_tone_smoke",
        build_name=f"tone_smoke_{p}",
        parameters={"P": p, "N": n},
        extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": "1"},
    )


def test_tone_smoke():
    run_tone(16, 256)


@pytest.mark.slow
def test_tone_smoke_full():
    run_tone(160, 2048)


@pytest.mark.parametrize("offset", ["2e9", "-3e9"])
def test_top_offset_estimate(offset):
    run(
        toplevel="dsc_top",
        filelist="dsc_top",
        test_module="tb_top_tone",
        build_name=f"top_tone_16_{offset}",
        parameters={"P": 16, "N": 256},
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_OFFSET_HZ": offset},
        seed=1,
    )
