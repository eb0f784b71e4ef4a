import pytest

from dsc_tb.topcase import check_top_case
from dsc_tb.seeds import seeds

CASES = [
    "qam16_reference_channel",
    "qam16_grid_decisions",
    "qam16_burst_gaps",
    "qpsk_16qam_round_trip",
    "round_trip_differential",
    "qam16_resets_in_traffic",
]
FULL_CASES = ["qam16_reference_channel", "qam16_grid_decisions"]


@pytest.mark.parametrize("seed", seeds(test=(1,), slow=(2, 3, 4, 5)))
@pytest.mark.parametrize("testcase", CASES)
def test_top_16qam(testcase, seed, capfd):
    check_top_case("tb_top_16qam", "qam16", 16, 256, seed, testcase, capfd)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_CASES)
def test_top_16qam_full(testcase, capfd):
    check_top_case("tb_top_16qam", "qam16", 160, 2048, 1, testcase, capfd)
