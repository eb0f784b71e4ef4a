import numpy as np
import pytest

from dsc_model import cpr
from test_cpr_model import track_from_text

GROUPS = 20
RANGE = 1 << cpr.PHI_W
QUARTER = 1024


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
    assert track.limited >= 1
    assert slips == 0
    assert max(distances) <= 256


def spread_slip(rng, groups, words, start, length, slope, noise, sign):
    """Phi of a carrier at ``slope`` per word that turns by a quarter turn over ``length`` groups from group ``start``."""
    g = np.arange(words * groups)
    ramp = np.clip((g - start + 1) / length, 0.0, 1.0)
    phi = slope / groups * g + sign * QUARTER * ramp + rng.normal(0.0, noise, g.size)
    return np.round(phi).astype(np.int64) % RANGE


@pytest.mark.parametrize("groups, lengths", [(20, (1, 10, 20, 40, 80, 120)), (2, (1, 4, 10, 20))])
@pytest.mark.parametrize("shift", [3, 4])
def test_spread_slip_counted_once(groups, lengths, shift):
    """A quarter turn spread over up to six words, at offsets of up to 20 MHz at full size, is one slip.

    The track never meets the slope limit and never stays outside long enough to be seeded again.
    """
    rng = np.random.default_rng(40 + groups + shift)
    for length in lengths:
        for slope in (0, 150, -200):
            for sign in (1, -1):
                for offset in (0, groups // 2, groups - 1):
                    phi = spread_slip(rng, groups, 260, 120 * groups + offset, length, slope, 8.0, sign)
                    track = cpr.Polarization(4 * groups)
                    slips = []
                    longest = 0
                    for word in range(260):
                        slips.append(track.follow(phi[word * groups : (word + 1) * groups], shift))
                        longest = max(longest, track.lost)
                    case = f"length {length}, slope {slope}, sign {sign}, offset {offset}"
                    assert sum(slips[2:]) == 1, f"{case}: slips at words {np.flatnonzero(slips).tolist()}"
                    assert track.limited == 0, case
                    assert longest < cpr.LOST_WORDS // 2, f"{case}: outside for {longest} words"


def lost_then_slip(rng, groups, lost_words, gap, length, sign):
    """Phi of a still carrier whose first group is a turn away for ``lost_words`` words from word 40, then a slip.

    The last group of word 40 is a turn away as well and sets the outside flag. After it the last group stays on
    the carrier, so the track settles again while the first group holds the flag set; the quarter turn starts
    ``gap`` words after the word that seeds the track again and spreads over ``length`` groups.
    """
    words = 40 + lost_words + gap + 100
    phi = spread_slip(rng, groups, words, (40 + lost_words + gap) * groups, length, 0, 6.0, sign)
    for word in range(40, 40 + lost_words):
        phi[word * groups] = (phi[word * groups] + 4 * QUARTER) % RANGE
    phi[41 * groups - 1] = (phi[41 * groups - 1] + 4 * QUARTER) % RANGE
    return [(phi[word * groups : (word + 1) * groups], 0) for word in range(words)]


@pytest.mark.parametrize("groups", [20, 2])
@pytest.mark.parametrize("gap", [0, 1, 3])
def test_spread_slip_right_after_seed(groups, gap):
    """A quarter turn spread over several words right after the track is seeded again is counted once.

    The first group of words 40 to 167 and the last group of word 40 are a turn away, so the outside flag is set
    at word 40 (one slip) and the 128th word in a row, 167, seeds the phase of the track again. The model must equal the track written from the
    text, which must have seeded at word 167.
    """
    rng = np.random.default_rng(60 + gap)
    for length in (groups, 3 * groups, 6 * groups):
        for sign in (1, -1):
            words = lost_then_slip(rng, groups, cpr.LOST_WORDS, gap + 1, length, sign)
            seeds = []
            expected, state = track_from_text(words, 3, 4 * groups, seeds=seeds)
            track = cpr.Polarization(4 * groups)
            seen = [track.follow(phi, 3) for phi, _ in words]
            case = f"length {length}, sign {sign}"
            assert seen == expected, case
            assert (track.track, track.slope, track.error) == state, case
            assert seeds == [40 + cpr.LOST_WORDS - 1], f"{case}: seeded at {seeds}"
            assert track.seeds == 1, case
            assert np.flatnonzero(seen).tolist()[0] == 40, case
            assert sum(seen) == 2, f"{case}: slips at words {np.flatnonzero(seen).tolist()}"


def test_outside_one_word_short_of_seed():
    """127 words in a row outside do not seed the track again; the 128th does."""
    rng = np.random.default_rng(7)
    for lost_words, seeded in ((cpr.LOST_WORDS - 1, []), (cpr.LOST_WORDS, [40 + cpr.LOST_WORDS - 1])):
        words = lost_then_slip(rng, GROUPS, lost_words, 20, 1, 1)
        seeds = []
        expected, _ = track_from_text(words, 3, 4 * GROUPS, seeds=seeds)
        track = cpr.Polarization(4 * GROUPS)
        assert [track.follow(phi, 3) for phi, _ in words] == expected
        assert seeds == seeded
        assert track.seeds == len(seeded)


@pytest.mark.parametrize("groups", [20, 2])
def test_outlier_groups_before_the_last_count_no_slip(groups):
    """Runs of one to three groups up to a third of a turn off, never the last group of a word, count no slip.

    The phase search puts such runs into the unwrapped phase when the coarse winner of a few groups flips to a
    trial far from that of their neighbours.
    """
    rng = np.random.default_rng(70 + groups)
    words = 400
    phi = spread_slip(rng, groups, words, words * groups, 1, 60, 8.0, 1)
    placed = 0
    for word in range(20, words - 2, 3):
        size = int(rng.integers(1, min(3, groups - 1) + 1))
        start = word * groups + int(rng.integers(0, groups - size))
        offset = int(rng.choice([-1, 1])) * int(rng.integers(560, 1366))
        phi[start : start + size] = (phi[start : start + size] + offset) % RANGE
        placed += 1
    track = cpr.Polarization(4 * groups)
    slips = [track.follow(phi[word * groups : (word + 1) * groups], 3) for word in range(words)]
    assert placed > 100
    assert sum(slips) == 0, f"slips at words {np.flatnonzero(slips).tolist()}"


@pytest.mark.parametrize("lengths", [(1, 10, 20, 40, 80, 120)])
def test_spread_slip_counted_once_with_fast_track(lengths):
    """With K = 2 at full size a quarter turn spread over up to six words is still one slip."""
    rng = np.random.default_rng(45)
    groups = 20
    for length in lengths:
        for slope in (0, 150, -200):
            for sign in (1, -1):
                for offset in (0, groups // 2, groups - 1):
                    phi = spread_slip(rng, groups, 260, 120 * groups + offset, length, slope, 8.0, sign)
                    track = cpr.Polarization(4 * groups)
                    slips = [track.follow(phi[word * groups : (word + 1) * groups], 2) for word in range(260)]
                    case = f"length {length}, slope {slope}, sign {sign}, offset {offset}"
                    assert sum(slips[2:]) == 1, f"{case}: slips at words {np.flatnonzero(slips).tolist()}"
