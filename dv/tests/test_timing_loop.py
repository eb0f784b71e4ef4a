import numpy as np
import pytest

from dsc_model import clock_loop
from dsc_model import channel as ch
from dsc_model.frontend import FrontEnd
from dsc_model.regs import shadow_reset

# reset values of each size with ENABLE set, which firmware sets when it runs
# the loop without the sequencer (timing.rst)
REDUCED_LOCK = (16 << 16) | 16384
REDUCED_CTRL = 0x0008_C501
FULL_LOCK = 0x0010_1000
FULL_GAINS = 0x0005_A601


def wander_bound(lock_field):
    """The lock threshold as time, in symbol periods (θ is 2^-17 of a period)."""
    return (lock_field & 0xFFFF) / 2**17


def loop_run(P, N, words, ppm, seed, lock_field=None, ctrl=None, esn0_db=20.0):
    cd = 25_000.0 if N == 2048 else float(int(ch.max_cd_for_overlap(N - 10 * P) // 100) * 100)
    config = ch.ChannelConfig(
        modulation="qpsk",
        cd_ps_nm=cd,
        dgd_ps=20.0,
        random_polarization=True,
        rotation_rad_s=50e3,
        freq_offset_hz=150e6,
        linewidth_hz=100e3,
        esn0_db=esn0_db,
    )
    clock = ch.AdcClock(config, words, P, seed=seed, ppm=ppm)
    regs = {"CD_VALUE": int(cd) & 0x3_FFFF}
    if lock_field is not None:
        regs["TIMING_LOCK"] = lock_field
    if ctrl is not None:
        regs["TIMING_CTRL"] = ctrl
    loop = clock_loop.ClockLoop(P, N, clock, regs)
    for r in range(words):
        loop.word(r)
        loop.tick(r)
    return clock, loop


def check_lock(P, clock, loop, ppm, words, lock_field):
    bound = wander_bound(lock_field)
    lock = [s["lock"] for s in loop.status]
    assert 1 in lock, "no lock declared"
    first = lock.index(1)
    assert all(lock[words // 2 :]), "lock not held through the second half of the run"
    errors = np.array([clock.timing_error(w) for w in range(max(first, words // 2), words)])
    wander = np.max(np.abs(errors - np.mean(errors)))
    assert wander <= bound, (wander, bound)
    # in the second half the steps follow the clock offset to within the wander
    late = [d for r, d in loop.steps if r >= words // 2]
    advances = sum(late)
    delays = len(late) - advances
    drift_steps = ppm * 1e-6 * (words - words // 2) * P * 64
    assert abs((advances - delays) - drift_steps) <= 64 * 2 * bound + 2, (advances, delays, drift_steps)
    assert len({r for r, _ in loop.steps}) == len(loop.steps), "two steps on one word"
    return first


def test_front_end_passes_twice_the_codes():
    out = ch.generate(ch.ChannelConfig(esn0_db=20.0), 40, 16, seed=1)
    fe_x, fe_y = FrontEnd(16).run(out.adc, [shadow_reset(256)] * 40)
    x, y = clock_loop.fe_words(np.moveaxis(out.adc, 0, 1))
    assert np.array_equal(fe_x, x) and np.array_equal(fe_y, y)


def test_matrix_tick_follows_tone_timing():
    # t7(b) of tone.rst plus the ten words of the front end and its register, plus six
    assert clock_loop.matrix_tick(256, 0) == 36 + 10 + 6
    assert clock_loop.matrix_tick(2048, 3) == 30 + 40 + 10 + 6


@pytest.mark.parametrize("ppm", [20.0, -20.0])
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_loop_locks_reduced(ppm, seed):
    words = 3000
    clock, loop = loop_run(16, 256, words, ppm, seed, REDUCED_LOCK, REDUCED_CTRL)
    first = check_lock(16, clock, loop, ppm, words, REDUCED_LOCK)
    assert first < 2000, first


def test_reset_values_lock_reduced():
    words = 3000
    clock, loop = loop_run(16, 256, words, -20.0, 4, ctrl=shadow_reset(256)["TIMING_CTRL"] | 1)
    first = check_lock(16, clock, loop, -20.0, words, shadow_reset(256)["TIMING_LOCK"])
    assert first < 2000, first


@pytest.mark.xfail(
    strict=False,
    reason="the full-size gains slip on the detector scatter at the reduced size and the loop runs off after "
    "about 2,400 words, so the reduced size resets to its own gains",
)
def test_full_size_gains_hold_lock_reduced():
    words = 3000
    clock, loop = loop_run(16, 256, words, 20.0, 2, REDUCED_LOCK, FULL_GAINS)
    check_lock(16, clock, loop, 20.0, words, REDUCED_LOCK)


def test_full_size_threshold_never_met_at_reduced_size():
    clock, loop = loop_run(16, 256, 2000, 20.0, 4, FULL_LOCK, FULL_GAINS)
    assert not any(s["lock"] for s in loop.status)


@pytest.mark.slow
@pytest.mark.parametrize("ppm", [20.0, -20.0])
def test_loop_locks_full(ppm):
    words = 4000
    clock, loop = loop_run(160, 2048, words, ppm, 5, ctrl=shadow_reset(2048)["TIMING_CTRL"] | 1)
    first = check_lock(160, clock, loop, ppm, words, shadow_reset(2048)["TIMING_LOCK"])
    assert first < 2000, first
