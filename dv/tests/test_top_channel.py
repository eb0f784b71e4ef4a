import fcntl
import xml.etree.ElementTree as ElementTree

import pytest

from dsc_tb.runner import BUILD, run

SIZES = [
    pytest.param(16, 256, id="p16_n256"),
    pytest.param(160, 2048, id="p160_n2048", marks=pytest.mark.slow),
]

_outcomes = {}


def top_outcomes(p, n):
    """Run every test of tb_top_channel on one size once and return name -> failure text."""
    if (p, n) in _outcomes:
        return _outcomes[(p, n)]
    name = f"top_channel_p{p}_n{n}"
    build = BUILD / "channel" / name
    build.mkdir(parents=True, exist_ok=True)
    # the results of one size are read back from its own folder, so runs of
    # one size take turns
    with open(build.parent / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        for stale in build.glob("*result*.xml"):
            stale.unlink()
        crash = None
        try:
            run(
                "dsc_top",
                "dsc_top",
                "tb_top_channel",
                f"channel/{name}",
                parameters={"P": p, "N": n},
                extra_env={"DSC_P": str(p), "DSC_N": str(n)},
                seed=1,
            )
        except (AssertionError, RuntimeError) as error:
            # failed cases are reported by their own tests below
            crash = str(error)
        outcomes = {}
        for results in build.glob("*result*.xml"):
            for case in ElementTree.parse(results).iter("testcase"):
                problems = [child for child in case if child.tag in ("failure", "error")]
                outcomes[case.get("name")] = "; ".join(
                    (child.get("message") or child.text or child.tag) for child in problems
                ) or None
    outcomes["_crash"] = crash
    _outcomes[(p, n)] = outcomes
    return outcomes


def check(p, n, testcase):
    outcomes = top_outcomes(p, n)
    assert testcase in outcomes, f"{testcase} did not run: {outcomes['_crash']}"
    assert outcomes[testcase] is None, outcomes[testcase]


@pytest.mark.parametrize("p,n", SIZES)
def test_cd_sign(p, n):
    check(p, n, "cd_sign")


@pytest.mark.parametrize("p,n", SIZES)
def test_cd_against_float(p, n):
    check(p, n, "cd_against_float")


@pytest.mark.parametrize("p,n", SIZES)
def test_frontend_correction(p, n):
    check(p, n, "frontend_correction")
