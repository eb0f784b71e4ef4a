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


@pytest.mark.parametrize("seed", seeds((1,), (2, 3, 4, 5)))
@pytest.mark.parametrize("testcase", CASES)
def test_top_llr(testcase, seed, capfd):
    check_top_case("tb_top_llr", "llr", 16, 256, seed, testcase, capfd)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_CASES)
def test_top_llr_full(testcase, capfd):
    check_top_case("tb_top_llr", "llr", 160, 2048, 1, testcase, capfd)
