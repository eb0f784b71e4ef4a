from dsc_tb.runner import run


def test_timing_smoke():
    run(
        toplevel="dsc_timing",
        filelist="dsc_timing",
        test_module="tb_timing_smoke",
        build_name="timing_smoke",
        extra_env={"DSC_SEED": "1"},
    )
