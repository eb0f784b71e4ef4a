from dsc_tb.runner import run


def test_top_wiring_reduced():
    run(
        toplevel="dsc_top",
        filelist="dsc_top",
        test_module="tb_top_wiring",
        build_name="top_wiring_16_256",
        parameters={"P": 16, "N": 256},
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": "1"},
    )
