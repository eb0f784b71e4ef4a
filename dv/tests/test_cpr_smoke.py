import pytest

from dsc_tb.runner import run


def run_cpr(P, testcase, env, build_name):
    run(
        toplevel="dsc_cpr",
        filelist="dsc_cpr",
        test_module="tb_cpr_smoke",
        build_name=build_name,
        parameters={"P": P},
        testcase=testcase,
        extra_env={"DSC_P": str(P), **env},
    )


# 160 MHz at P = 16 moves the phase per word as much as 16 MHz at P = 160
@pytest.mark.parametrize("fmt, offset", [(0, "16e6"), (0, "160e6"), (1, "16e6"), (1, "40e6")])
def test_cpr_offset_no_false_slip(fmt, offset):
    run_cpr(16, "offset_no_false_slip", {"DSC_FORMAT": str(fmt), "DSC_OFFSET": offset},
            f"cpr_smoke_offset_{fmt}_{offset}")


MISSED_SLIP = pytest.mark.xfail(
    strict=True,
    reason="the 13-group search window (52 symbols) nearly spans the 64-symbol quarter turn, and the search "
    "of Y settles on the nearer quadrant: its unwrapped phase moves about 35 degrees and returns, so no "
    "quarter turn reaches the slip track and the symbols of Y stay a quarter turn off; X follows and is "
    "counted once, and the model counts the same",
)


@pytest.mark.parametrize("fmt, start", [(0, 2404), (0, 2400), pytest.param(1, 2404, marks=MISSED_SLIP), (1, 2400)])
def test_cpr_quarter_turn_counted_once(fmt, start):
    run_cpr(16, "quarter_turn_counted_once", {"DSC_FORMAT": str(fmt), "DSC_EXCURSION_AT": str(start)},
            f"cpr_smoke_slip_{fmt}_{start}")


@pytest.mark.slow
@pytest.mark.parametrize("fmt", [0, 1])
def test_cpr_160_offset_no_false_slip(fmt):
    run_cpr(160, "offset_no_false_slip", {"DSC_FORMAT": str(fmt), "DSC_OFFSET": "16e6"},
            f"cpr_smoke_160_offset_{fmt}")
