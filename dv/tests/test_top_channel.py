import fcntl

import pytest

from dsc_tb.runner import BUILD, run_cases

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
        outcomes, crash = run_cases(
            "dsc_top",
            "dsc_top",
            "tb_top_channel",
            f"channel/{name}",
            parameters={"P": p, "N": n},
            extra_env={"DSC_P": str(p), "DSC_N": str(n)},
            seed=1,
        )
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
