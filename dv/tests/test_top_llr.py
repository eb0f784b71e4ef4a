import re

import pytest

from dsc_tb.runner import run_cases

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

CHECKER_ERROR = re.compile(r"%Error: \S+: Assertion failed in ([\w.]+)")


def run_case(p, n, seed, testcase):
    """Run one case of tb_top_llr in a simulation of its own and return its failure text or None."""
    outcomes, crash = run_cases(
        "dsc_top",
        "dsc_top",
        "tb_top_llr",
        f"llr/top_llr_p{p}_n{n}_s{seed}_{testcase}",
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
def test_top_llr(testcase, seed, capfd):
    check(16, 256, seed, testcase, capfd)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_CASES)
def test_top_llr_full(testcase, capfd):
    check(160, 2048, 1, testcase, capfd)
