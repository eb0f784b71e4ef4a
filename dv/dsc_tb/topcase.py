"""Run one case of a dsc_top bench in a simulation of its own and fail on its outcome or any checker error."""

import re

from dsc_tb.runner import run_cases

CHECKER_ERROR = re.compile(r"%Error: \S+: Assertion failed in ([\w.]+)")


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


def check_top_case(bench, folder, p, n, seed, testcase, capfd):
    """Run the case and assert that no bound checker fired and the case passed."""
    failure = run_top_case(bench, folder, p, n, seed, testcase)
    output = capfd.readouterr().out
    stops = {path.rsplit(".", 1)[-1] for path in CHECKER_ERROR.findall(output)}
    assert not stops, f"checker errors: {', '.join(sorted(stops))}; {failure}"
    assert failure is None, failure
