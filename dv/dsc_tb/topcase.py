"""Run one case of a dsc_top bench in a simulation of its own and fail on its outcome or any checker error."""

import re
from dataclasses import dataclass

import pytest

from dsc_tb.runner import run_cases

CHECKER_ERROR = re.compile(r"%Error: \S+: Assertion failed in ([\w.]+)")


@dataclass(frozen=True)
class KnownFailure:
    """A failure that a case is expected to show, with its reason and the start of its failure text.

    The pattern must match only the check that the bench makes after its model
    comparison. A strict one fails the test when the case passes, so that the
    entry is removed.
    """

    reason: str
    failure: re.Pattern
    strict: bool = True


def run_top_case(bench, folder, p, n, seed, testcase):
    """Return the failure text of `testcase` of `bench` at size P=p, N=n, or None where it passed."""
    outcomes, crash = run_cases(
        "dsc_top",
        "dsc_top",
        bench,
        f"{folder}/{bench.removeprefix('tb_')}_p{p}_n{n}_s{seed}_{testcase}",
        parameters={"P": p, "N": n},
        testcase=testcase,
        extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": str(seed)},
        seed=seed,
    )
    if testcase not in outcomes:
        return f"{testcase} did not run: {crash}"
    return outcomes[testcase]


def check_outcome(failure, output, known=None):
    """Fail on any checker error in `output`, take a failure that `known` names as expected, and fail on any other."""
    stops = {path.rsplit(".", 1)[-1] for path in CHECKER_ERROR.findall(output)}
    assert not stops, f"checker errors: {', '.join(sorted(stops))}; {failure}"
    if known and failure and known.failure.match(failure):
        pytest.xfail(f"{known.reason}: {failure.splitlines()[0]}")
    assert failure is None, failure
    assert not (known and known.strict), f"passed where it is expected to fail: {known.reason}"


def check_top_case(bench, folder, p, n, seed, testcase, capfd):
    """Run the case and assert that no bound checker fired and the case passed."""
    failure = run_top_case(bench, folder, p, n, seed, testcase)
    check_outcome(failure, capfd.readouterr().out)
