import numpy as np
import pytest

from dsc_model import cpr

GROUPS = 20
RANGE = 1 << cpr.PHI_W


# The error of the track is taken modulo the 4-turn range, so a slope off by
# 4/m of the range can alias to a zero mean error and never decay. At the full
# size QPSK seed 2 of targets_acq.py held such a slope from CMA to the end.
@pytest.mark.xfail(strict=True, reason="cpr.rst: a track slope off by 4/m of the range is kept (false lock)")
@pytest.mark.parametrize("m", [3, 5])
def test_track_returns_after_one_wild_word(m):
    """A single wild word after the seed word, then a clean phase: the track must lock again and count nothing."""
    rng = np.random.default_rng(m)
    track = cpr.Polarization(80)
    slips = 0
    distances = []
    for word in range(3000):
        if word == 1:
            phi = np.full(GROUPS, 4 * RANGE // m % RANGE, dtype=np.int64)
        else:
            phi = rng.integers(-16, 17, GROUPS).astype(np.int64) % RANGE
        slip = track.follow(phi, 3, 0)
        if word >= 2000:
            slips += slip
            distances.append(track.distance)
    assert slips == 0
    assert max(distances) <= 256
