import re

import pytest

from dsc_tb.runner import BUILD, run_cases
from dsc_tb.topcase import KnownFailure, check_outcome

# every case here shares the one full-size build of test_top_llr_full and test_top_16qam_full
SIZES = {"P": 160, "N": 2048}

# 20,000 cycles at the word density of 0.8 that tb_top_seq draws its gaps with
SEQ_WORDS = 16_000


def run_full(test_module, testcase, build_name, env):
    extra = {"DSC_P": str(SIZES["P"]), "DSC_N": str(SIZES["N"]), "DSC_SEED": "1"}
    extra.update(env)
    outcomes, crash = run_cases(
        "dsc_top",
        "dsc_top",
        test_module,
        f"full/{build_name}",
        parameters=SIZES,
        testcase=testcase,
        extra_env=extra,
        seed=1,
    )
    if testcase not in outcomes:
        return f"{testcase} did not run: {crash}"
    return outcomes[testcase]


def check(build_name, failure, capfd, known=None):
    output = capfd.readouterr().out
    (BUILD / "full" / build_name / "output.log").write_text(output)
    check_outcome(failure, output, known)


SEQ_CASES = ["qpsk:provisioned:150e6", "16qam:provisioned:150e6"]


@pytest.mark.slow
@pytest.mark.parametrize("case", SEQ_CASES, ids=[case.replace(":", "_") for case in SEQ_CASES])
def test_top_seq_full(case, capfd):
    name = f"top_seq_{case.replace(':', '_')}"
    failure = run_full("tb_top_seq", "acquisition_from_reset", name, {"DSC_CASE": case, "DSC_WORDS": str(SEQ_WORDS)})
    check(name, failure, capfd)


# the firmware set and channel record of scripts/targets_acq.py with words back to back, so
# the first 20,000 cycles are those of the full-size run that gives the acquisition figures
TARGET_WORDS = 20_000
TARGET_CASES = ["16qam:provisioned:150e6", "qpsk:provisioned:150e6", "16qam:sweep:150e6", "qpsk:sweep:150e6"]


@pytest.mark.slow
@pytest.mark.parametrize("case", TARGET_CASES, ids=[case.replace(":", "_") for case in TARGET_CASES])
def test_top_seq_targets_full(case, capfd):
    name = f"top_seq_targets_{case.replace(':', '_')}"
    env = {"DSC_CASE": case, "DSC_WORDS": str(TARGET_WORDS), "DSC_FIRMWARE": "targets"}
    failure = run_full("tb_top_seq", "acquisition_from_reset", name, env)
    check(name, failure, capfd)


TONE_CASES = {
    "minus_3ghz": ("-3e9", "1"),
    "zero": ("0", "1"),
    "plus_3ghz": ("3e9", "1"),
    "zero_negative_cd": ("0", "-1"),
}


# the bench compares every matrix and estimate with the model before it checks each
# estimate against the floating-point centroid, so only a miss of that check is expected
CENTROID_MISS = KnownFailure(
    "known issue: at full size the tone estimate at 3 GHz offset is more than one bin from its centroid",
    re.compile(r"\(\[[-\d, ]+\], \[[-\d., ]+\]\)\nassert "),
    strict=False,
)
TONE_MISSES = {"minus_3ghz": CENTROID_MISS, "plus_3ghz": CENTROID_MISS}


@pytest.mark.slow
@pytest.mark.parametrize("case", sorted(TONE_CASES))
def test_top_tone_full(case, capfd):
    offset, cd_sign = TONE_CASES[case]
    name = f"top_acq_tone_{case}"
    failure = run_full("tb_top_acq", "tone_matches_model", name, {"DSC_OFFSET_HZ": offset, "DSC_CD_SIGN": cd_sign})
    check(name, failure, capfd, TONE_MISSES.get(case))
