import math

import numpy as np
import pytest

from dsc_model import demap, foe, mimo


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_mimo_words_match_direct_convolution(seed):
    rng = np.random.default_rng(seed)
    P = 16
    taps = (rng.integers(-2048, 2048, (4, 15)) // 8, rng.integers(-2048, 2048, (4, 15)) // 8)
    model = mimo.MimoModel(P)
    words = [[rng.integers(-512, 512, P) for _ in range(4)] for _ in range(12)]
    out_x, out_y = [], []
    for xr, xi, yr, yi in words:
        (oxr, oxi), (oyr, oyi) = model.step(1, (xr, xi), (yr, yi), taps)
        out_x.append(oxr + 1j * oxi)
        out_y.append(oyr + 1j * oyi)
    x = np.concatenate([w[0] + 1j * w[1] for w in words])
    y = np.concatenate([w[2] + 1j * w[3] for w in words])
    direct_x, direct_y = mimo.direct(x, y, taps, P)
    assert np.array_equal(np.concatenate(out_x), direct_x)
    assert np.array_equal(np.concatenate(out_y), direct_y)


def test_mimo_invalid_word_keeps_history():
    rng = np.random.default_rng(5)
    taps = (rng.integers(-300, 300, (4, 15)), rng.integers(-300, 300, (4, 15)))
    a = [rng.integers(-512, 512, 16) for _ in range(4)]
    b = [rng.integers(-512, 512, 16) for _ in range(4)]
    junk = [rng.integers(-512, 512, 16) for _ in range(4)]
    plain = mimo.MimoModel(16)
    gapped = mimo.MimoModel(16)
    plain.step(1, a[:2], a[2:], taps)
    gapped.step(1, a[:2], a[2:], taps)
    gapped.step(0, junk[:2], junk[2:], taps)
    first = plain.step(1, b[:2], b[2:], taps)
    second = gapped.step(1, b[:2], b[2:], taps)
    for u, v in zip(first, second):
        assert np.array_equal(u[0], v[0]) and np.array_equal(u[1], v[1])


@pytest.mark.parametrize("level", [1, 20, 64, 127, 255, 511])
def test_demap_16qam_metric_is_max_log(level):
    r = np.arange(-512, 512)
    points = np.array([-3, -1, 1, 3]) * level
    distance = (r[:, None] - points[None, :]) ** 2
    sign_zero = distance[:, points > 0].min(axis=1)
    sign_one = distance[:, points < 0].min(axis=1)
    amp_zero = distance[:, np.abs(points) == level].min(axis=1)
    amp_one = distance[:, np.abs(points) == 3 * level].min(axis=1)
    sign, amplitude = demap.metric_16qam(r, level)
    assert np.array_equal((sign_one - sign_zero), 4 * level * sign)
    assert np.array_equal((amp_one - amp_zero), 4 * level * amplitude)


def test_demap_differential_follows_phase_step():
    rng = np.random.default_rng(7)
    start = rng.integers(0, 4, 64)
    step = rng.integers(0, 4, 64)
    z_prev = 200 * np.exp(1j * (np.pi / 4 + np.pi / 2 * start))
    z = 200 * np.exp(1j * (np.pi / 4 + np.pi / 2 * (start + step)))
    wr, wi = demap.differential(
        np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64),
        np.round(z_prev.real).astype(np.int64), np.round(z_prev.imag).astype(np.int64),
    )
    # steps 0, 1, 2, 3 quarter turns carry the Gray bits of the points 1+j, -1+j, -1-j, 1-j
    expected = np.exp(1j * (np.pi / 4 + np.pi / 2 * step))
    assert np.array_equal(np.sign(wr), np.sign(np.round(expected.real, 6)))
    assert np.array_equal(np.sign(wi), np.sign(np.round(expected.imag, 6)))


def test_demap_llr_never_minus_16():
    metric = np.arange(-2048, 2048)
    for scale in (0, 1, 64, 1024, 4095):
        llr = demap.scale_llr(metric, scale)
        assert llr.min() >= -15 and llr.max() <= 15


def test_foe_table_has_no_ties_and_matches_quarter_wave():
    a = np.arange(1024)
    raw = 511 * np.sin(2 * np.pi * a / 1024)
    assert np.all(np.abs(raw - np.floor(raw) - 0.5) > 1e-6)
    quarter = foe.SIN[:257]
    assert np.array_equal(foe.SIN[256:513], quarter[::-1])
    assert np.array_equal(foe.COS, np.roll(foe.SIN, -256))


def test_foe_rotation_is_counter_rotation():
    rng = np.random.default_rng(3)
    re = rng.integers(-511, 512, 4096)
    im = rng.integers(-511, 512, 4096)
    angles = rng.integers(0, 1024, 4096)
    zr, zi = foe.rotate(re, im, angles)
    ideal = (re + 1j * im) * np.exp(-2j * np.pi * angles / 1024) * 511 / 512
    inside = (np.abs(ideal.real) < 510) & (np.abs(ideal.imag) < 510)
    assert np.max(np.abs(zr - ideal.real)[inside]) < 1.6
    assert np.max(np.abs(zi - ideal.imag)[inside]) < 1.6


def test_foe_cordic_angle():
    rng = np.random.default_rng(4)
    for _ in range(2000):
        x, y = (int(v) for v in rng.integers(-(1 << 15), 1 << 15, 2))
        # the estimator scales its input so that one component reaches 2^14
        if max(abs(x), abs(y)) < 1 << 14:
            continue
        z = foe.cordic(x, y)
        ideal = (math.atan2(y, x) / (2 * math.pi)) % 1.0 * (1 << 20)
        error = (z - ideal + (1 << 19)) % (1 << 20) - (1 << 19)
        assert abs(error) < 64, (x, y, z, ideal)


def test_foe_estimate_of_clean_offset():
    for offset in (-100000, -3000, 0, 5000, 120000):
        n = np.arange(4096)
        z = np.exp(2j * np.pi * offset * n / 2 ** 20)
        f = (z[1:] * np.conj(z[:-1])) ** 4
        total = np.sum(f) * 2 ** 20
        est = foe.angle_estimate(int(round(total.real)), int(round(total.imag)))
        assert abs(est - offset) <= 8, (offset, est)
