import re

import pytest

from dsc_model.seq import TRACK
from dsc_tb.runner import run_cases
from dsc_tb.topcase import KnownFailure, check_outcome

CASES = [
    "qpsk:provisioned:150e6",
    "16qam:provisioned:150e6",
    "qpsk:sweep:150e6",
    "16qam:sweep:150e6",
    "qpsk:provisioned:3e9",
    "qpsk:provisioned:-3e9",
    "qpsk:provisioned:0",
]


def run_top_seq(capfd, case, testcases, words, seed=1, known=None, **env):
    """Run one case of tb_top_seq, or a list of cases in one simulation, and check the outcome of each."""
    names = [testcases] if isinstance(testcases, str) else list(testcases)
    outcomes, crash = run_cases(
        "dsc_top",
        "dsc_top",
        "tb_top_seq",
        "_".join(["top_seq", case, *names, f"seed{seed}", *env.values()]).replace(":", "_"),
        parameters={"P": 16, "N": 256},
        testcase=testcases,
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": str(seed), "DSC_CASE": case,
                   "DSC_WORDS": str(words), **env},
        seed=seed,
    )
    output = capfd.readouterr().out
    for name in names:
        check_outcome(outcomes.get(name, f"{name} did not run: {crash}"), output, known)


def marks(case, seed):
    # a sweep takes about 41,000 words at the reduced size, several minutes of simulation, and
    # 0 and -3 GHz repeat the provisioned path that 150 MHz and +3 GHz already take in make test
    slow = seed != 1 or "sweep" in case or case.endswith((":0", ":-3e9"))
    return [pytest.mark.slow] if slow else []


@pytest.mark.parametrize("case, seed", [pytest.param(c, s, marks=marks(c, s)) for s in (1, 2) for c in CASES])
def test_top_seq_acquisition(case, seed, capfd):
    run_top_seq(capfd, case, "acquisition_from_reset", 9000 if "provisioned" in case else 50000, seed)


def test_top_seq_loss_of_lock(capfd):
    run_top_seq(capfd, "qpsk:provisioned:150e6", "loss_of_lock_and_reacquisition", 20000)


# the bench compares every word with the model before it checks the loss of lock, so only
# a run that stays in TRACK without a loss is expected
NO_LOSS_AFTER_PHASE_JUMPS = KnownFailure(
    "known issue: with the 29-group carrier window of the reset CPR_CTRL no loss of lock is declared "
    "in 18,000 words after six phase jumps of 3π/8 from word 9,000, and the receiver stays in TRACK from "
    "word 6,394. Every word equals the model, which declares no loss either. A jump of 3π/8 reaches the "
    "fourth-power estimate as a step of −π/8, which the slip detector does not count",
    re.compile(rf"loss of lock at \[\]: \[(\(\d+, \d+\), )*\(\d+, {TRACK}\)\]\n"),
)

JUMPS = [
    pytest.param("polarization:1.5708:1:0", 18000, None, id="polarization"),
    pytest.param("phase:1.1781:6:500", 18000, NO_LOSS_AFTER_PHASE_JUMPS, id="phase"),
]


@pytest.mark.parametrize("seed", [1, pytest.param(2, marks=pytest.mark.slow)])
@pytest.mark.parametrize("jump, words, known", JUMPS)
def test_top_seq_loss_of_lock_jump(jump, words, known, seed, capfd):
    run_top_seq(capfd, "qpsk:provisioned:150e6", "loss_of_lock_by_jump", words, seed, known, DSC_JUMP=jump)


def test_top_seq_timeouts(capfd):
    run_top_seq(capfd, "qpsk:provisioned:150e6", "timeouts_with_fallback", 3000)


def test_top_seq_timeout_retry(capfd):
    run_top_seq(capfd, "qpsk:provisioned:150e6", "timeout_retry_to_lock", 12000)


@pytest.mark.parametrize("modulation, words", [("qpsk", 20_000), ("16qam", 26_000)])
def test_top_seq_reset_values(modulation, words, capfd):
    """Acquisition from the register reset values, with firmware writing only the format, the CD and ENABLE."""
    run_top_seq(capfd, f"{modulation}:provisioned:150e6", "acquisition_from_reset", words, DSC_FIRMWARE="targets")


@pytest.mark.parametrize("sequencer, words", [("off", 4000), ("on", 9000)])
def test_top_seq_qam_dd_commit(sequencer, words, capfd):
    run_top_seq(capfd, "16qam:provisioned:150e6", "qam_dd_commit_in_cma", words, DSC_SEQUENCER=sequencer)


def test_top_seq_soft_reset_wait_states(capfd):
    run_top_seq(capfd, "qpsk:provisioned:150e6", "soft_reset_wait_states", 3000)


def test_top_seq_soft_reset(capfd):
    """The soft reset in CLOCK and TRACK, then the first access after each reset, in one simulation."""
    run_top_seq(capfd, "qpsk:provisioned:150e6", ["soft_reset_in_states", "soft_reset_first_access"], 14000)


def test_top_seq_firmware_commit(capfd):
    run_top_seq(capfd, "qpsk:provisioned:150e6", "firmware_commit_during_acquisition", 9000)
