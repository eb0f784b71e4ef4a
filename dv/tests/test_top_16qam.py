import re

import pytest

from dsc_tb.runner import run_cases

CASES = [
    "qam16_reference_channel",
    "qam16_burst_gaps",
    "qpsk_16qam_round_trip",
    "round_trip_differential",
    "qam16_resets_in_traffic",
]
FULL_CASES = ["qam16_reference_channel"]

CHECKER_ERROR = re.compile(r"%Error: \S+: Assertion failed in ([\w.]+)")


def run_case(p, n, seed, testcase):
    """Run one case of tb_top_16qam in a simulation of its own and return its failure text or None."""
    outcomes, crash = run_cases(
        "dsc_top",
        "dsc_top",
        "tb_top_16qam",
        f"qam16/top_16qam_p{p}_n{n}_s{seed}_{testcase}",
        parameters={"P": p, "N": n},
        testcase=testcase,
        extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": str(seed)},
        seed=seed,
    )
    if testcase not in outcomes:
        return f"{testcase} did not run: {crash}"
    return outcomes[testcase]


def check(p, n, seed, testcase, capfd):
    failure = run_case(p, n, seed, testcase)
    output = capfd.readouterr().out
    stops = {path.rsplit(".", 1)[-1] for path in CHECKER_ERROR.findall(output)}
    assert not stops, f"checker errors: {', '.join(sorted(stops))}; {failure}"
    assert failure is None, failure


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("testcase", CASES)
def test_top_16qam(testcase, seed, capfd):
    check(16, 256, seed, testcase, capfd)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_CASES)
def test_top_16qam_full(testcase, capfd):
    check(160, 2048, 1, testcase, capfd)
