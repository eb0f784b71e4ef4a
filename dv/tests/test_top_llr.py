import pytest

from dsc_tb.seeds import seeds
from dsc_tb.topcase import check_top_case

CASES = [
    "qpsk_reference_channel",
    "cma_to_dd_burst_gaps",
    "hard_reset_in_traffic",
    "soft_reset_in_traffic",
    "frequency_offset_edge",
    "cma_singular_reseed",
    "slip_differential",
]
FULL_CASES = ["qpsk_reference_channel"]


# cases that fail on a seed, with the reason; they stay in as expected failures
KNOWN = {}


def params(test=(1,), slow=(2, 3, 4, 5), kept=(2, 3)):
    """Every case on every seed, those of `slow` marked slow and the known failures marked xfail.

    A known failure on a seed of `kept` stays in make test, so that it is run on every change.
    """
    cases = []
    for seed in seeds(test, slow):
        value = seed.values[0] if hasattr(seed, "values") else seed
        marks = list(seed.marks) if hasattr(seed, "marks") else []
        for testcase in CASES:
            reason = KNOWN.get((testcase, value))
            case_marks = [mark for mark in marks if not (reason and value in kept and mark.name == "slow")]
            extra = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
            cases.append(pytest.param(testcase, value, marks=case_marks + extra, id=f"{testcase}-{value}"))
    return cases


@pytest.mark.parametrize("testcase, seed", params())
def test_top_llr(testcase, seed, capfd):
    check_top_case("tb_top_llr", "llr", 16, 256, seed, testcase, capfd)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_CASES)
def test_top_llr_full(testcase, capfd):
    check_top_case("tb_top_llr", "llr", 160, 2048, 1, testcase, capfd)
