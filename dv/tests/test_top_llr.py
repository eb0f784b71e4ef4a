import fcntl
import xml.etree.ElementTree as ElementTree

import pytest

from dsc_tb.runner import BUILD, run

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

_outcomes = {}


def top_outcomes(p, n, seed, cases):
    """Run tests of tb_top_llr in one simulation and return name -> failure text.

    An assertion of a bound checker stops the simulation, so each case runs
    in a simulation of its own on the shared build.
    """
    key = (p, n, seed, tuple(cases))
    if key in _outcomes:
        return _outcomes[key]
    name = f"top_llr_p{p}_n{n}_s{seed}_{'_'.join(cases)}"
    folder = BUILD / "llr" / name
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder.parent / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        for stale in folder.glob("*result*.xml"):
            stale.unlink()
        crash = None
        try:
            run(
                "dsc_top",
                "dsc_top",
                "tb_top_llr",
                f"llr/{name}",
                parameters={"P": p, "N": n},
                extra_env={"DSC_P": str(p), "DSC_N": str(n), "DSC_SEED": str(seed)},
                testcase=cases,
                seed=seed,
            )
        except (AssertionError, RuntimeError) as error:
            # failed cases are reported by their own tests below
            crash = str(error)
        outcomes = {}
        for results in folder.glob("*result*.xml"):
            for case in ElementTree.parse(results).iter("testcase"):
                problems = [child for child in case if child.tag in ("failure", "error")]
                outcomes[case.get("name")] = "; ".join(
                    (child.get("message") or child.text or child.tag) for child in problems
                ) or None
    outcomes["_crash"] = crash
    _outcomes[key] = outcomes
    return outcomes


def check(p, n, seed, testcase):
    outcomes = top_outcomes(p, n, seed, [testcase])
    assert testcase in outcomes, f"{testcase} did not run: {outcomes['_crash']}"
    assert outcomes[testcase] is None, outcomes[testcase]


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("testcase", CASES)
def test_top_llr(testcase, seed):
    check(16, 256, seed, testcase)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_CASES)
def test_top_llr_full(testcase):
    check(160, 2048, 1, testcase)
