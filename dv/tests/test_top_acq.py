import pytest

from dsc_tb.runner import run

TONE_CASES = {
    "minus_3ghz": ("-3e9", "1"),
    "zero": ("0", "1"),
    "plus_3ghz": ("3e9", "1"),
    "zero_negative_cd": ("0", "-1"),
}


# one case of each kind runs in make test, the others in make test-slow, to keep
# the number of top-level simulations in the default target small
def case_marks(name, quick):
    marks = [] if name in quick else [pytest.mark.slow]
    return pytest.param(name, marks=marks)


def run_top(name, testcase, p=16, n=256, env=None):
    extra = {"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": "1"}
    extra.update(env or {})
    run(
        toplevel="dsc_top",
        filelist="dsc_top",
        test_module="tb_top_acq",
        build_name=f"top_acq_{p}_{name}",
        parameters={"P": p, "N": n},
        extra_env=extra,
        testcase=testcase,
        seed=1,
    )


@pytest.mark.parametrize("case", [case_marks(name, {"plus_3ghz"}) for name in sorted(TONE_CASES)])
def test_top_tone(case):
    offset, cd_sign = TONE_CASES[case]
    run_top(f"tone_{case}", "tone_matches_model", env={"DSC_OFFSET_HZ": offset, "DSC_CD_SIGN": cd_sign})


LOCK_CASES = {"plus_20ppm_state1": ("20", "1"), "minus_20ppm_state2": ("-20", "2"), "plus_20ppm_state3": ("20", "3")}


@pytest.mark.parametrize("case", [case_marks(name, {"plus_20ppm_state1"}) for name in sorted(LOCK_CASES)])
def test_top_clock_lock(case):
    ppm, seed = LOCK_CASES[case]
    run_top(f"lock_{case}", "clock_lock", env={"DSC_PPM": ppm, "DSC_SEED": seed, "DSC_WORDS": "3000"})


@pytest.mark.slow
@pytest.mark.parametrize("ppm", ["20", "-20"])
def test_top_clock_lock_full(ppm):
    run_top(f"lock_full_{ppm}", "clock_lock", p=160, n=2048, env={"DSC_PPM": ppm, "DSC_WORDS": "4000"})


@pytest.mark.parametrize("target", [case_marks(name, {"random"}) for name in ("max", "min", "zero", "random")])
def test_top_sweep(target):
    run_top(f"sweep_{target}", "sweep", env={"DSC_SWEEP_CD": target, "DSC_SWEEP_ACC": "3", "DSC_WORDS": "9000"})


@pytest.mark.slow
@pytest.mark.parametrize("target", ["max", "min", "zero", "random"])
def test_top_sweep_reset_fields(target):
    run_top(f"sweep_reset_fields_{target}", "sweep", env={"DSC_SWEEP_CD": target, "DSC_SWEEP_ACC": "-1", "DSC_WORDS": "60000"})


def test_top_sweep_soft_reset():
    run_top("sweep_soft_reset", "sweep_soft_reset", env={"DSC_SWEEP_ACC": "3", "DSC_WORDS": "12000"})


def test_top_sweep_firmware_commit():
    run_top("sweep_firmware_commit", "sweep_firmware_commit", env={"DSC_SWEEP_ACC": "3", "DSC_WORDS": "9000"})


@pytest.mark.slow
@pytest.mark.parametrize("target", ["max", "min"])
def test_top_sweep_full(target):
    run_top(f"sweep_full_{target}", "sweep", p=160, n=2048, env={"DSC_SWEEP_CD": target, "DSC_SWEEP_ACC": "-1", "DSC_WORDS": "60000"})
