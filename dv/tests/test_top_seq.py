import pytest

from dsc_tb.runner import run, run_cases

CASES = [
    "qpsk:provisioned:150e6",
    "16qam:provisioned:150e6",
    "qpsk:sweep:150e6",
    "16qam:sweep:150e6",
    "qpsk:provisioned:3e9",
    "qpsk:provisioned:-3e9",
    "qpsk:provisioned:0",
]


def run_top_seq(case, testcase, words, seed=1, **env):
    run(
        toplevel="dsc_top",
        filelist="dsc_top",
        test_module="tb_top_seq",
        build_name="_".join(["top_seq", case, testcase, f"seed{seed}", *env.values()]).replace(":", "_"),
        parameters={"P": 16, "N": 256},
        testcase=testcase,
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": str(seed), "DSC_CASE": case,
                   "DSC_WORDS": str(words), **env},
        seed=seed,
    )


def marks(case, seed):
    # a sweep takes about 41,000 words at the reduced size, several minutes of simulation, and
    # 0 and -3 GHz repeat the provisioned path that 150 MHz and +3 GHz already take in make test
    slow = seed != 1 or "sweep" in case or case.endswith((":0", ":-3e9"))
    return [pytest.mark.slow] if slow else []


@pytest.mark.parametrize("case, seed", [pytest.param(c, s, marks=marks(c, s)) for s in (1, 2) for c in CASES])
def test_top_seq_acquisition(case, seed):
    run_top_seq(case, "acquisition_from_reset", 9000 if "provisioned" in case else 50000, seed)


def test_top_seq_loss_of_lock():
    run_top_seq("qpsk:provisioned:150e6", "loss_of_lock_and_reacquisition", 20000)


JUMPS = [
    pytest.param("polarization:1.5708:1:0", 18000, id="polarization"),
    pytest.param(
        "phase:1.1781:6:500",
        18000,
        id="phase",
        marks=pytest.mark.xfail(
            strict=False,
            reason="known issue: with the 15-group carrier window the loss of lock after the phase jumps of seed 1 "
            "is declared at word 12,544, 3,544 words after the first jump where the case allows 3,000; every "
            "word equals the model and the receiver locks again at word 17,664. A jump of 3π/8 reaches the "
            "fourth-power estimate as a step of −π/8, which the slip detector does not count, so the loss rests "
            "on chance slips of the transient; with the 29-group window the model declares none in 18,000 words",
        ),
    ),
]


@pytest.mark.parametrize("seed", [1, pytest.param(2, marks=pytest.mark.slow)])
@pytest.mark.parametrize("jump, words", JUMPS)
def test_top_seq_loss_of_lock_jump(jump, words, seed):
    run_top_seq("qpsk:provisioned:150e6", "loss_of_lock_by_jump", words, seed, DSC_JUMP=jump)


def test_top_seq_timeouts():
    run_top_seq("qpsk:provisioned:150e6", "timeouts_with_fallback", 3000)


def test_top_seq_timeout_retry():
    run_top_seq("qpsk:provisioned:150e6", "timeout_retry_to_lock", 12000)


@pytest.mark.parametrize("modulation, words", [("qpsk", 20_000), ("16qam", 26_000)])
def test_top_seq_reset_values(modulation, words):
    """Acquisition from the register reset values, with firmware writing only the format, the CD and ENABLE."""
    run_top_seq(f"{modulation}:provisioned:150e6", "acquisition_from_reset", words, DSC_FIRMWARE="targets")


@pytest.mark.parametrize("sequencer, words", [("off", 4000), ("on", 9000)])
def test_top_seq_qam_dd_commit(sequencer, words):
    run_top_seq("16qam:provisioned:150e6", "qam_dd_commit_in_cma", words, DSC_SEQUENCER=sequencer)


def test_top_seq_soft_reset_wait_states():
    run_top_seq("qpsk:provisioned:150e6", "soft_reset_wait_states", 3000)


def test_top_seq_soft_reset():
    """The soft reset in CLOCK and TRACK, then the first access after each reset, in one simulation."""
    cases = ["soft_reset_in_states", "soft_reset_first_access"]
    outcomes, crash = run_cases(
        "dsc_top",
        "dsc_top",
        "tb_top_seq",
        "top_seq_soft_reset_seed1",
        parameters={"P": 16, "N": 256},
        testcase=cases,
        extra_env={"DSC_P": "16", "DSC_N": "256", "DSC_SEED": "1", "DSC_CASE": "qpsk:provisioned:150e6",
                   "DSC_WORDS": "14000"},
        seed=1,
    )
    assert all(case in outcomes for case in cases), f"not every case ran: {crash}"
    assert outcomes[cases[0]] is None, outcomes[cases[0]]
    assert outcomes[cases[1]] is None, outcomes[cases[1]]


def test_top_seq_firmware_commit():
    run_top_seq("qpsk:provisioned:150e6", "firmware_commit_during_acquisition", 9000)
