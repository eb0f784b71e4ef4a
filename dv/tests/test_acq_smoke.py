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


def test_tone_smoke():
    run(
        toplevel="dsc_tone",
        filelist="dsc_tone",
        test_module="tb_tone_smoke",
        build_name="tone_smoke_16",
        parameters={"P": 16, "N": 256},
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": "1"},
    )
