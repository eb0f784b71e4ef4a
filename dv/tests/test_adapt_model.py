import math
from fractions import Fraction

import numpy as np
import pytest

from dsc_model import adapt, mimo

P = 16
ZERO = np.zeros(P // 2, dtype=np.int64)
IDLE_EQ = (0, 0, 0, (ZERO, ZERO), (ZERO, ZERO))


def quantize(v):
    return (np.clip(np.round(v.real), -512, 511).astype(np.int64),
            np.clip(np.round(v.imag), -512, 511).astype(np.int64))


def run_loop(model, ticks, rng, rotation, switch_to_dd=None, cfg=adapt.CFG_RESET):
    """Closed loop of MimoModel and AdaptModel on rotated QPSK, with the chain's tick delays."""
    mixer = mimo.MimoModel(P)
    eq_line = [IDLE_EQ] * mimo.LATENCY
    ph_line = [0] * model.ph_delay
    cfg = list(cfg)
    spread = []
    for t in range(ticks):
        sx = np.repeat(rng.choice([-1, 1], P // 2) + 1j * rng.choice([-1, 1], P // 2), 2) * 110
        sy = np.repeat(rng.choice([-1, 1], P // 2) + 1j * rng.choice([-1, 1], P // 2), 2) * 110
        x = quantize(rotation[0, 0] * sx + rotation[0, 1] * sy)
        y = quantize(rotation[1, 0] * sx + rotation[1, 1] * sy)
        out_x, out_y = mixer.step(1, x, y, model.mimo_taps())
        eq_line.append((1, 0, 0, out_x, out_y))
        eq = eq_line.pop(0)
        if switch_to_dd is not None and t == switch_to_dd:
            cfg[0] = adapt.MODE_DD
            eq = (eq[0], 1, 1, eq[3], eq[4])
        ph_line.append(eq[0])
        ph = (ph_line.pop(0), ZERO, ZERO)
        model.step((1, x, y), eq, ph, cfg)
        if eq[0]:
            power = np.concatenate([eq[3][0] ** 2 + eq[3][1] ** 2, eq[4][0] ** 2 + eq[4][1] ** 2])
            spread.append(np.std(power) / np.mean(power))
    return spread


def rotation_matrix(theta, phase):
    return np.array([
        [np.cos(theta), -np.sin(theta) * np.exp(-1j * phase)],
        [np.sin(theta) * np.exp(1j * phase), np.cos(theta)],
    ])


def test_adapt_table_has_no_ties():
    a = np.arange(256)
    for values in (511 * np.cos(2 * np.pi * a / 256), 511 * np.sin(2 * np.pi * a / 256)):
        distance = np.abs(np.abs(values - np.floor(values)) - 0.5)
        assert distance.min() > 1e-6
    assert adapt.COS.max() == 511 and adapt.COS.min() == -511


def test_adapt_error_ranges():
    rng = np.random.default_rng(3)
    edges = np.array([-512, -511, -1, 0, 1, 510, 511])
    yr = np.concatenate([rng.integers(-512, 512, 200000), np.repeat(edges, len(edges))])
    yi = np.concatenate([rng.integers(-512, 512, 200000), np.tile(edges, len(edges))])
    phi = rng.integers(0, 256, yr.size)
    for level in (0, 1, 128, 511):
        er, ei = adapt.dd_error(yr, yi, phi, level)
        assert er.min() >= -1232 and er.max() <= 1233
        assert ei.min() >= -1232 and ei.max() <= 1233
    er, ei = adapt.cma_error(yr, yi, 0xFFFF)
    assert er.min() == -2048 and er.max() == 2047
    radius = 100 * 100 + 50 * 50
    er, ei = adapt.cma_error(np.array([100]), np.array([50]), radius)
    assert er[0] == 0 and ei[0] == 0


def test_adapt_dd_decision_is_nearest_rotated_point():
    rng = np.random.default_rng(4)
    yr = rng.integers(-512, 512, 20000)
    yi = rng.integers(-512, 512, 20000)
    phi = rng.integers(0, 256, yr.size)
    level = 181
    er, ei = adapt.dd_error(yr, yi, phi, level)
    a = phi
    angle = np.exp(1j * 2 * np.pi * a / 256)
    derotated = (yr + 1j * yi) / angle
    decided = (np.where(derotated.real >= 0, 1, -1) + 1j * np.where(derotated.imag >= 0, 1, -1)) * level
    target = decided * angle * (511 / 512)
    # a decision disagrees only where the derotated symbol sits on an axis within table rounding
    near_axis = (np.abs(derotated.real) < 2) | (np.abs(derotated.imag) < 2)
    close = np.abs((er + yr + 1j * (ei + yi)) - target) <= 2.5
    assert np.all(close | near_axis)


def test_adapt_dd16_decision_is_nearest_rotated_grid_point():
    rng = np.random.default_rng(8)
    yr = rng.integers(-512, 512, 40000)
    yi = rng.integers(-512, 512, 40000)
    phi = rng.integers(0, 256, yr.size)
    for level in (40, 57, 128):
        er, ei = adapt.dd16_error(yr, yi, phi, level)
        a = phi
        angle = np.exp(1j * 2 * np.pi * a / 256)
        derotated = (yr + 1j * yi) / angle
        grid = np.array([-3, -1, 1, 3]) * level
        nearest = lambda v: grid[np.argmin(np.abs(v[:, None] - grid[None, :]), axis=1)]
        target = (nearest(derotated.real) + 1j * nearest(derotated.imag)) * angle * (511 / 512)
        # a decision may differ only within table rounding of a decision boundary
        boundary = np.array([-2, 0, 2]) * level
        near = lambda v: np.min(np.abs(v[:, None] - boundary[None, :]), axis=1) < 3
        inside = (np.abs(target.real - yr) <= 2047) & (np.abs(target.imag - yi) <= 2047)
        close = np.abs((er + yr + 1j * (ei + yi)) - target) <= 2.5
        assert np.all(close | near(derotated.real) | near(derotated.imag) | ~inside)


def test_adapt_dd16_error_range():
    rng = np.random.default_rng(9)
    edges = np.array([-512, -511, -1, 0, 1, 510, 511])
    for level in range(512):
        yr = np.concatenate([rng.integers(-512, 512, 4000), np.repeat(edges, len(edges))])
        yi = np.concatenate([rng.integers(-512, 512, 4000), np.tile(edges, len(edges))])
        phi = np.concatenate([rng.integers(0, 256, 4000), rng.choice([0, 31, 32, 64, 128], len(edges) ** 2)])
        er, ei = adapt.dd16_error(yr, yi, phi, level)
        assert er.min() >= -726 and er.max() <= 726
        assert ei.min() >= -726 and ei.max() <= 726


def window_middle(part):
    """16·floor(s/16) + 8 in floating point."""
    return (16.0 * np.floor(np.asarray(part) / 16.0) + 8.0).astype(np.int64)


def test_adapt_window_samples_are_interval_middles():
    codes = np.arange(-512, 512)
    kept = adapt.window_samples(codes)
    assert np.array_equal(kept, window_middle(codes))
    for code, value in zip(codes, kept):
        upper = code // 16
        assert upper * 16 <= code < (upper + 1) * 16
        assert value == (upper * 16 + (upper + 1) * 16) / 2
    assert kept.min() == -504 and kept.max() == 504
    assert np.all(np.abs(kept) % 16 == 8)
    assert len(set(kept.tolist())) == 64
    assert np.array_equal(adapt.window_samples(codes, 10), codes)
    assert 2048 * int(np.abs(kept).max()) < 1 << 20

    # the conjugate as the unit forms it from the stored 6-bit parts
    stored = np.arange(-32, 32)
    qr, qi = np.meshgrid(stored, stored)
    middle = (16 * qr + 8) + 1j * (16 * qi + 8)
    unit = 8 * (2 * (qr + 1j * ~qi) + 1 + 1j)
    assert np.array_equal(unit, np.conj(middle))
    assert np.all((~qi >= -32) & (~qi <= 31))


def test_adapt_gradient_is_error_times_conjugate_input():
    rng = np.random.default_rng(5)
    model = adapt.AdaptModel(P)
    entry = adapt.EqEntry(True, False, model.fields,
                          (rng.integers(-512, 512, 2), rng.integers(-512, 512, 2)),
                          (rng.integers(-512, 512, 2), rng.integers(-512, 512, 2)), np.array([0, 4]))
    windows = tuple((rng.integers(-512, 512, (2, 15)), rng.integers(-512, 512, (2, 15))) for _ in range(2))
    word = adapt.Captured(entry, adapt.MODE_CMA, np.zeros(2, dtype=np.int64), np.zeros(2, dtype=np.int64), windows)
    g_re, g_im = model.gradient(word)
    ex = adapt.cma_error(*entry.out_x, model.fields.radius)
    ey = adapt.cma_error(*entry.out_y, model.fields.radius)
    for f, (out, src) in enumerate(((ex, 0), (ex, 1), (ey, 0), (ey, 1))):
        e = out[0] + 1j * out[1]
        s = window_middle(windows[src][0]) + 1j * window_middle(windows[src][1])
        expected = (e[:, None] * np.conj(s)).sum(axis=0)
        assert np.array_equal(g_re[f], expected.real.astype(np.int64))
        assert np.array_equal(g_im[f], expected.imag.astype(np.int64))


def test_adapt_step_rounding():
    g = np.array([-5, -4, -3, -1, 0, 1, 3, 4, 5, (1 << 24) - 1, -(1 << 24)])
    assert list(adapt.step_update(g, 1)) == [-2, -2, -1, 0, 0, 1, 2, 2, 3, 1 << 23, -(1 << 23)]
    assert list(adapt.step_update(g, 0)) == list(g)
    for mu in (25, 26, 31):
        assert not np.any(adapt.step_update(g, mu))
    assert list(adapt.step_update(g, 24)) == [0, 0, 0, 0, 0, 0, 0, 0, 0, 1, -1]


def test_adapt_reseed_of_singular_bank_is_regular():
    re, im = adapt.center_spike()
    re[2, 7] = adapt.BANK_ONE
    re[3, 7] = 0
    assert adapt.metric(re, im) == 0
    seeded = adapt.reseed(re, im)
    assert adapt.metric(*seeded) == 4096
    re[1] = adapt.BANK_MIN
    im[0] = adapt.BANK_MIN
    seeded_re, seeded_im = adapt.reseed(re, im)
    assert np.all(seeded_re[2] == adapt.BANK_MAX)
    assert np.all(seeded_im[3] == adapt.BANK_MAX)


def test_adapt_cma_separates_rotated_polarizations():
    rng = np.random.default_rng(6)
    model = adapt.AdaptModel(P)
    spread = run_loop(model, 2500, rng, rotation_matrix(0.6, 0.9), switch_to_dd=1800)
    assert np.mean(spread[:50]) > 0.2
    assert np.mean(spread[-300:]) < 0.01
    assert model.status_mode == adapt.MODE_DD
    assert model.reinits == 0
    assert adapt.metric(*model.bank) > 4096


def test_adapt_singular_preload_is_reseeded():
    model = adapt.AdaptModel(P, cfg=(adapt.MODE_CMA, 0x0403, 0x8000, 0x80, (1 << 16) | 0x400))
    # yx centre to one and every yy tap to zero, so the start bank turns singular
    commands = {2: (adapt.CMD_WRITE, 2 * 15 + 7, adapt.BANK_ONE)}
    commands.update({3 + j: (adapt.CMD_WRITE, 3 * 15 + j, 0) for j in range(adapt.NUM_TAPS)})
    events = []
    for t in range(120):
        valid = int(t >= mimo.LATENCY)
        word = (np.full(P // 2, 90), ZERO)
        result = model.step((1, (np.zeros(P), np.zeros(P)), (np.zeros(P), np.zeros(P))),
                            (valid, 0, 0, word, word), (valid, ZERO, ZERO), None, commands.get(t))
        if result.reinit:
            events.append(t)
    # first valid update at 6 + 12 + 9 = 27, check after ten valid updates
    assert events == [36]
    assert model.reinit_count == 1 and model.forced
    assert adapt.metric(*model.bank) > 0


def test_adapt_rde_target_is_nearest_radius():
    rng = np.random.default_rng(7)
    yr = rng.integers(-512, 512, 50000)
    yi = rng.integers(-512, 512, 50000)
    power = yr * yr + yi * yi
    for level in (1, 23, 40, 70, 128, 511):
        q = level * level
        radii = np.array([2 * q, 10 * q, 18 * q])
        nearest = radii[np.argmin(np.abs(power[:, None] - radii[None, :]), axis=1)]
        d = np.clip((nearest - power) >> 8, -2048, 2047)
        er, ei = adapt.rde_error(yr, yi, level)
        assert np.array_equal(er, np.clip((yr * d) >> 6, -2048, 2047))
        assert np.array_equal(ei, np.clip((yi * d) >> 6, -2048, 2047))
    # a symbol on a ring has no error
    er, ei = adapt.rde_error(np.array([30, 90, 90]), np.array([30, 30, 90]), 30)
    assert not np.any(er) and not np.any(ei)


def test_adapt_start_setting_is_centre_spike():
    model = adapt.AdaptModel(P)
    re, im = model.bank
    assert re[0, adapt.CENTER] == re[3, adapt.CENTER] == 1 << 22
    re_rest = re.copy()
    re_rest[0, adapt.CENTER] = re_rest[3, adapt.CENTER] = 0
    assert not np.any(re_rest) and not np.any(im)
    assert model.tap_next[0][0, adapt.CENTER] == 1024 and np.count_nonzero(model.tap_next[0]) == 2
    # tap sums of 1024 >> 4 = 64 give a determinant of 64^2
    assert adapt.metric(re, im) == 4096

    # a write, then INIT brings the start bank back
    model.step((0, (np.zeros(P), np.zeros(P)), (np.zeros(P), np.zeros(P))), (0, 0, 0, (ZERO, ZERO), (ZERO, ZERO)), (0, ZERO, ZERO), None,
               (adapt.CMD_WRITE, 7, 0))
    assert model.bank[0][0, adapt.CENTER] == 0
    model.step((0, (np.zeros(P), np.zeros(P)), (np.zeros(P), np.zeros(P))), (0, 0, 0, (ZERO, ZERO), (ZERO, ZERO)), (0, ZERO, ZERO), None,
               (adapt.CMD_INIT, 0, 0))
    assert np.array_equal(model.bank[0], re) and np.array_equal(model.bank[1], im)


def half_up(value, shift):
    """value·2^-shift rounded half up, from exact fractions."""
    return math.floor(Fraction(int(value), 1 << shift) + Fraction(1, 2))


def test_adapt_leak_rounds_half_up():
    rng = np.random.default_rng(11)
    edges = [adapt.BANK_MIN, adapt.BANK_MIN + 1, -(1 << 15) - 1, -3, -2, -1, 0, 1, 2, 3, 1 << 15, adapt.BANK_MAX]
    bank = np.array(edges + rng.integers(adapt.BANK_MIN, adapt.BANK_MAX + 1, 400).tolist(), dtype=np.int64)
    assert not np.any(adapt.leak(bank, 0))
    for shift in range(1, 32):
        got = adapt.leak(bank, shift)
        assert got.tolist() == [half_up(b, shift) for b in bank], shift


def test_adapt_leak_field_and_reset():
    fields = adapt.Fields.from_words(adapt.CFG_RESET)
    assert (fields.mu_cma, fields.mu_dd, fields.leak) == (3, 2, 16)
    assert adapt.Fields.from_words((1, 0x001F_0000, 0, 0, 0)).leak == 31
    assert adapt.Fields.from_words((1, 0xFFE0_FFFF, 0, 0, 0)).leak == 0


def idle_loop(mode, step_word, ticks, preload, ph_valid=0):
    """Zero EQ outputs give a zero error in every mode, so only the leak moves the taps."""
    model = adapt.AdaptModel(P, cfg=(mode, step_word, 0x8000, 0x80, 0))
    writes = {t: (adapt.CMD_WRITE, addr, word) for t, (addr, word) in enumerate(preload)}
    zero_cd = (np.zeros(P, dtype=np.int64), np.zeros(P, dtype=np.int64))
    banks, updates = [], 0
    for t in range(ticks):
        valid = int(t >= len(preload) + mimo.LATENCY)
        result = model.step((1, zero_cd, zero_cd), (valid, 0, 0, (ZERO, ZERO), (ZERO, ZERO)),
                            (valid & ph_valid, ZERO, ZERO), None, writes.get(t))
        updates += result.updated
        banks.append((model.bank[0].copy(), model.bank[1].copy()))
    return model, banks, updates


def packed(re, im):
    return (re & 0xFF_FFFF) | (im & 0xFF_FFFF) << 24


@pytest.mark.parametrize("shift", [1, 4, 16, 24])
def test_adapt_leak_applied_with_each_update(shift):
    rng = np.random.default_rng(12 + shift)
    values = [(int(a), int(b)) for a, b in rng.integers(adapt.BANK_MIN, adapt.BANK_MAX + 1, (4, 2))]
    values[0] = (adapt.BANK_MIN, adapt.BANK_MAX)
    addresses = [0, 22, 37, 59]
    preload = [(a, packed(*v)) for a, v in zip(addresses, values)]
    ticks = 120
    model, banks, updates = idle_loop(adapt.MODE_CMA, shift << 16 | 0x0203, ticks, preload)
    assert updates > 60
    expected = {a: v for a, v in zip(addresses, values)}
    expected.update({7: (adapt.BANK_ONE, 0), 52: (adapt.BANK_ONE, 0)})
    for _ in range(updates):
        expected = {a: tuple(p - half_up(p, shift) for p in v) for a, v in expected.items()}
    re, im = model.bank
    for a, (want_re, want_im) in expected.items():
        assert (re.flat[a], im.flat[a]) == (want_re, want_im), a
    others = np.ones(adapt.TAP_COUNT, dtype=bool)
    others[list(expected)] = False
    assert not np.any(re.ravel()[others]) and not np.any(im.ravel()[others])


@pytest.mark.parametrize("mode, step_word, ph_valid", [
    (adapt.MODE_HOLD, 0x0004_0203, 1),
    (adapt.MODE_DD, 0x0004_0203, 0),
    (adapt.MODE_CMA, 0x0000_0203, 1),
])
def test_adapt_no_leak_without_update_or_with_leak_off(mode, step_word, ph_valid):
    """HOLD, DD without a phase word and LEAK 0 leave a preloaded bank as written."""
    preload = [(3, packed(123_457, -98_765)), (40, packed(adapt.BANK_MAX, adapt.BANK_MIN))]
    model, banks, updates = idle_loop(mode, step_word, 100, preload, ph_valid)
    re, im = model.bank
    assert (re.flat[3], im.flat[3], re.flat[40], im.flat[40]) == (123_457, -98_765, adapt.BANK_MAX, adapt.BANK_MIN)
    assert re[0, adapt.CENTER] == re[3, adapt.CENTER] == adapt.BANK_ONE
    assert (updates > 0) == (mode == adapt.MODE_CMA)


def test_adapt_leak_with_zero_step_and_clamp_after_sum():
    """A step shift of 25 or more still leaks, and the clamp takes the sum of update and leak."""
    rng = np.random.default_rng(13)
    model = adapt.AdaptModel(P, cfg=(adapt.MODE_CMA, 20 << 16 | 0x0203, 0x8000, 0x80, 0))
    entry = adapt.EqEntry(True, False, model.fields,
                          (rng.integers(-512, 512, 2), rng.integers(-512, 512, 2)),
                          (rng.integers(-512, 512, 2), rng.integers(-512, 512, 2)), np.array([0, 4]))
    windows = tuple((rng.integers(-512, 512, (2, 15)), rng.integers(-512, 512, (2, 15))) for _ in range(2))
    word = adapt.Captured(entry, adapt.MODE_CMA, np.zeros(2, dtype=np.int64), np.zeros(2, dtype=np.int64), windows)
    g_re, g_im = model.gradient(word)
    start_re = np.where(g_re > 0, adapt.BANK_MAX, adapt.BANK_MIN)
    start_im = np.where(g_im > 0, adapt.BANK_MAX - 3, adapt.BANK_MIN + 3)
    model.bank = (start_re.copy(), start_im.copy())
    model._apply(word)
    clamped = 0
    for part, start, g in ((0, start_re, g_re), (1, start_im, g_im)):
        for b, grad, got in zip(start.ravel(), g.ravel(), model.bank[part].ravel()):
            u = half_up(grad, 3)
            want = min(max(int(b) + u - half_up(b, 20), adapt.BANK_MIN), adapt.BANK_MAX)
            assert got == want
            clamped += want != min(max(int(b) + u, adapt.BANK_MIN), adapt.BANK_MAX) - half_up(b, 20)
    assert clamped > 20

    frozen = adapt.Fields.from_words((adapt.MODE_CMA, 20 << 16 | 0x1F1F, 0x8000, 0x80, 0))
    word = adapt.Captured(adapt.EqEntry(True, False, frozen, entry.out_x, entry.out_y, entry.positions),
                          adapt.MODE_CMA, word.phi_x, word.phi_y, windows)
    bank = rng.integers(adapt.BANK_MIN, adapt.BANK_MAX + 1, (2, 4, 15))
    model.bank = (bank[0].copy(), bank[1].copy())
    model._apply(word)
    for part in range(2):
        assert model.bank[part].ravel().tolist() == [int(b) - half_up(b, 20) for b in bank[part].ravel()]
