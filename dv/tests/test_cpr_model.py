import math

import numpy as np
import pytest

from dsc_model import cpr, foe

TURN = 4096


def qpsk_words(rng, phase, P, amplitude=200.0, noise=0.0):
    """Quantized QPSK words at the carrier phase of each symbol (radians)."""
    syms = P // 2
    data = rng.integers(0, 4, phase.size)
    z = amplitude * np.exp(1j * (np.pi / 4 + np.pi / 2 * data + phase))
    z = z + noise * (rng.standard_normal(z.size) + 1j * rng.standard_normal(z.size))
    re = np.clip(np.round(z.real), -511, 511).astype(np.int64).reshape(-1, syms)
    im = np.clip(np.round(z.imag), -511, 511).astype(np.int64).reshape(-1, syms)
    return data.reshape(-1, syms), list(zip(re, im))


def run(model, words, valid=None, ctrl=cpr.CTRL_RESET, flush=True):
    """Feed words on consecutive ticks and collect the valid outputs in order."""
    zero = np.zeros(model.syms, dtype=np.int64)
    outputs = []
    valid = [1] * len(words) if valid is None else valid
    for word, v in zip(words, valid):
        outputs.append(model.step(v, 0, 0, word, word, 0, 0, ctrl))
    if flush:
        for _ in range(model.latency):
            outputs.append(model.step(0, 0, 0, (zero, zero), (zero, zero), 0, 0, ctrl))
    return [o for o in outputs if o.valid]


def decisions(out):
    re, im = out.x
    return np.where(re >= 0, np.where(im >= 0, 0, 3), np.where(im >= 0, 1, 2))


def test_vector_cordic_matches_scalar():
    rng = np.random.default_rng(3)
    x = rng.integers(-2048, 2048, 3000)
    y = rng.integers(-2048, 2048, 3000)
    vector = cpr.cordic(x, y)
    scalar = [foe.cordic(int(a), int(b), cpr.CORDIC_Z, cpr.CORDIC_ITERATIONS) for a, b in zip(x, y)]
    assert np.array_equal(vector, scalar)


@pytest.mark.parametrize("P", [16, 160])
def test_latency_and_phase_delay(P):
    assert cpr.lookahead(P) == {16: 7, 160: 1}[P]
    assert cpr.ph_delay(P) == {16: 49, 160: 37}[P]
    model = cpr.CprModel(P)
    rng = np.random.default_rng(1)
    _, words = qpsk_words(rng, np.zeros(P // 2 * 3), P)
    zero = np.zeros(P // 2, dtype=np.int64)
    seen = []
    for t in range(60):
        word = words[0] if t == 5 else (zero, zero)
        seen.append(model.step(int(t == 5), 1, 0, word, word, 0, 0, 3).valid)
    assert seen.index(1) == 5 + cpr.latency(P) - 1
    assert sum(seen) == 1


@pytest.mark.parametrize("degrees", [-44, -30, -7, 0, 12, 29, 44])
def test_estimate_of_static_phase(degrees):
    """theta of a clean window is the carrier phase in 1/4096 turn."""
    rng = np.random.default_rng(degrees + 100)
    phase = np.full(8 * 12, np.radians(degrees))
    _, words = qpsk_words(rng, phase, 16)
    outputs = run(cpr.CprModel(16), words)
    expected = degrees / 360 * TURN
    for out in outputs[3:-3]:
        for phi in out.unwrapped:
            error = cpr.fixed.wrap(phi - round(expected), cpr.PHI_W)
            assert np.all(np.abs(error) <= 3), f"{phi} for {expected:.1f}"


@pytest.mark.parametrize("P, degrees_per_group", [(16, 10.0), (16, -11.0), (160, 11.0), (160, -9.5)])
def test_ramp_unwrapped_continuously(P, degrees_per_group):
    """A ramp over several quadrants, several inside one word at P = 160, is followed without a quadrant error."""
    rng = np.random.default_rng(7)
    words_count = 40 if P == 16 else 8
    n = np.arange(P // 2 * words_count)
    phase = np.radians(degrees_per_group) / cpr.GROUP * n
    data, words = qpsk_words(rng, phase, P)
    # the seven-group window, because 29 groups span more than a turn of the fourth power
    outputs = run(cpr.CprModel(P, ctrl=3), words, ctrl=3)
    assert len(outputs) == words_count
    crossings = 0
    for index, out in enumerate(outputs):
        groups = phase[index * P // 2 :][: P // 2].reshape(-1, cpr.GROUP).mean(axis=1)
        expected = groups / (2 * np.pi) * TURN
        error = cpr.fixed.wrap(out.unwrapped[0] - np.round(expected).astype(np.int64), cpr.PHI_W)
        if index >= 2 and index < words_count - 2:
            assert np.all(np.abs(error) <= 12), f"word {index}: error {error}"
            assert np.array_equal(decisions(out), data[index])
        crossings += int(np.count_nonzero(np.diff(np.floor(expected / 1024 + 0.5))))
    assert crossings >= 4


@pytest.mark.parametrize("boundary", ["position", "group", "word"])
def test_quarter_turn_staircase_on_boundary(boundary):
    """Steps of 30 degrees to a quarter turn, the 45 degree step on a chosen boundary, give one slip."""
    P = 16
    rng = np.random.default_rng(11)
    edge = {"position": 20 * 8 + 6, "group": 20 * 8 + 4, "word": 20 * 8}[boundary]
    n = np.arange(8 * 60)
    phase = np.radians(30.0) * ((n >= edge - 24).astype(int) + (n >= edge) + (n >= edge + 24))
    data, words = qpsk_words(rng, phase, P, noise=3.0)
    model = cpr.CprModel(P, ctrl=4)
    outputs = run(model, words, ctrl=4)
    for index, out in enumerate(outputs[:-1]):
        assert np.array_equal(decisions(out), data[index]), f"quadrant error in word {index}"
    phi = np.concatenate([out.unwrapped[0] for out in outputs])
    crossing = int(np.argmax((phi >= 512) & (phi < 8192)))
    assert crossing == edge // cpr.GROUP, f"first quadrant jump at group {crossing}"
    assert model.slip_count == [1, 1]
    assert model.slips == 1
    assert outputs[-1].unwrapped[0][-1] in range(1024 - 20, 1024 + 20)


def test_slow_track_follows_without_slip():
    """A residual offset that the track follows within an eighth of a turn raises no slip."""
    rng = np.random.default_rng(13)
    n = np.arange(8 * 200)
    data, words = qpsk_words(rng, 2 * np.pi * 0.004 / cpr.GROUP * n, 16, noise=4.0)
    model = cpr.CprModel(16, ctrl=2)
    run(model, words, ctrl=2)
    assert model.slip_count == [0, 0]


def test_total_phase_is_phase_removed():
    """The CPR output is the EQ word rotated back by phi, up to the two rotations' rounding."""
    P = 16
    rng = np.random.default_rng(17)
    foe_model = foe.FoeModel(P)
    foe_model.reset(0x0002, 2345)
    cpr_model = cpr.CprModel(P)
    n = np.arange(8 * 30)
    _, words = qpsk_words(rng, 0.01 * n + 0.5, P, noise=2.0)
    inputs = []
    checked = 0
    for t in range(30 + cpr_model.latency):
        word = words[t] if t < 30 else (np.zeros(8, np.int64), np.zeros(8, np.int64))
        inputs.append(word)
        x, y, nco, freq = foe_model.step(int(t < 30), 0, 0, word, word, 0x0002, 2345)
        out = cpr_model.step(int(t < 30), 0, 0, x, y, nco, freq, 3)
        if out.valid:
            source = inputs[t - cpr_model.latency + 1]
            z = (source[0] + 1j * source[1]) * np.exp(-2j * np.pi * out.ph_x / TURN) * (511 / 512) ** 2
            got = out.x[0] + 1j * out.x[1]
            assert np.max(np.abs(got - z)) < 3.0
            checked += 1
    assert checked == 30


def test_invalid_words_count_as_zero_in_window():
    """An invalid word's symbols never reach the estimate of its neighbours."""
    rng = np.random.default_rng(19)
    _, words = qpsk_words(rng, np.full(8 * 10, 0.2), 16)
    junk = [(rng.integers(-512, 512, 8), rng.integers(-512, 512, 8)) for _ in words]
    zero = [(np.zeros(8, np.int64), np.zeros(8, np.int64)) for _ in words]
    valid = [1, 1, 1, 0, 1, 1, 0, 0, 1, 1]
    mixed = [w if v else j for w, j, v in zip(words, junk, valid)]
    clean = [w if v else z for w, z, v in zip(words, zero, valid)]
    first = run(cpr.CprModel(16), mixed, valid)
    second = run(cpr.CprModel(16), clean, valid)
    for a, b in zip(first, second):
        assert np.array_equal(a.unwrapped[0], b.unwrapped[0])
    assert len(first) == sum(valid)


def direct_thetas(words, valid, codes, P):
    """theta of every valid word from window sums taken straight over the group stream."""
    groups = P // 8
    sums_re, sums_im = [], []
    for word, v in zip(words, valid):
        if v:
            re, im = cpr.group_sums(*word)
        else:
            re = im = np.zeros(groups, dtype=np.int64)
        sums_re.append(re)
        sums_im.append(im)
    line_re = np.concatenate(sums_re)
    line_im = np.concatenate(sums_im)
    thetas = []
    for w, (v, code) in enumerate(zip(valid, codes)):
        if not v:
            continue
        half = {0: 3, 1: 7, 2: 14, 3: 14}[code]
        total_re, total_im = [], []
        for n in range(groups * w, groups * (w + 1)):
            low, high = max(0, n - half), n + half + 1
            total_re.append(line_re[low:high].sum())
            total_im.append(line_im[low:high].sum())
        thetas.append(cpr.estimate(-np.array(total_re), -np.array(total_im)))
    return thetas


@pytest.mark.parametrize("P", [16, 160])
@pytest.mark.parametrize("codes", [(0, 0), (1, 1), (2, 2), (3, 3), (0, 2), (2, 1)])
def test_window_field_lengths(P, codes):
    """VV_WINDOW selects 7, 15 or 29 groups, from the block boundary on, across gaps and word edges."""
    rng = np.random.default_rng(29 + P + 4 * codes[0] + codes[1])
    count = 40 if P == 16 else 12
    phase = np.cumsum(rng.normal(0.0, 0.03, P // 2 * count))
    _, words = qpsk_words(rng, phase, P, noise=40.0)
    valid = [int(rng.random() > 0.2) for _ in words]
    valid[0] = 1
    switch = count // 2
    while not valid[switch]:
        switch += 1
    controls = [codes[0] << 8 | 3 if w < switch else codes[1] << 8 | 3 for w in range(count)]
    model = cpr.CprModel(P, ctrl=controls[0])
    assert model.latency == cpr.latency(P) == 28 + 2 * -(-14 // (P // 8))
    zero = np.zeros(P // 2, dtype=np.int64)
    outputs = []
    epoch = 0
    for w, (word, v) in enumerate(zip(words, valid)):
        first = int(w == switch)
        epoch = (epoch + first) % 4
        outputs.append(model.step(v, first, epoch, word if v else (zero, zero), word if v else (zero, zero), 0, 0, controls[w]))
    for _ in range(model.latency):
        outputs.append(model.step(0, 0, epoch, (zero, zero), (zero, zero), 0, 0, controls[-1]))
    seen = [o for o in outputs if o.valid]
    expected = direct_thetas(words, valid, [c >> 8 & 3 for c in controls], P)
    assert len(seen) == len(expected) == sum(valid)
    for out, theta in zip(seen, expected):
        for phi in out.unwrapped:
            assert np.array_equal(((phi + 512) % 1024) - 512, theta)


def test_window_reset_value():
    assert cpr.CTRL_RESET >> 8 & 3 == cpr.VV_WINDOW_RESET == 2
    assert cpr.vv_half(cpr.CTRL_RESET) == 14


def test_reset_restarts_quadrant_and_track():
    rng = np.random.default_rng(23)
    n = np.arange(8 * 40)
    _, words = qpsk_words(rng, np.radians(9.0) / 4 * n, 16)
    model = cpr.CprModel(16)
    run(model, words)
    model.reset()
    again = run(model, words)
    reference = cpr.CprModel(16)
    fresh = run(reference, words)
    assert [o.unwrapped[0].tolist() for o in again] == [o.unwrapped[0].tolist() for o in fresh]
    assert model.slip_count == reference.slip_count


def qam16_words(rng, phase, P, level, noise=0.0):
    syms = P // 2
    points = rng.choice([-3, -1, 1, 3], phase.size) + 1j * rng.choice([-3, -1, 1, 3], phase.size)
    z = level * points * np.exp(1j * phase)
    z = z + noise * (rng.standard_normal(z.size) + 1j * rng.standard_normal(z.size))
    re = np.clip(np.round(z.real), -511, 511).astype(np.int64).reshape(-1, syms)
    im = np.clip(np.round(z.imag), -511, 511).astype(np.int64).reshape(-1, syms)
    return points.reshape(-1, syms), list(zip(re, im))


def run_16qam(model, words, level):
    model.reset(3, 1, level)
    zero = np.zeros(model.syms, dtype=np.int64)
    outputs = []
    for word in words + [(zero, zero)] * model.latency:
        valid = int(len(outputs) < len(words))
        outputs.append(model.step(valid, 0, 0, word, word, 0, 0, 3, 1, level))
    return [o for o in outputs if o.valid]


def signed_bits(value, bits):
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def bps_reference(words, valid, levels, P, half):
    """BPS estimates of every valid word, straight from the formulas over the whole group stream."""
    groups = P // 8
    coarse = [64 * signed_bits(i, 4) for i in range(16)]
    fine = [8 * signed_bits(j, 3) for j in range(8)]
    entry = lambda phase: (round(256 * math.cos(2 * math.pi * phase / 4096)), round(256 * math.sin(2 * math.pi * phase / 4096)))

    def rot(xr, xi, c, s):
        return (xr * c + xi * s + 128) >> 8, (xi * c - xr * s + 128) >> 8

    def dist(wr, wi, d):
        def part(x):
            x = abs(x)
            return min(abs(x - d) if x < 2 * d else abs(x - 3 * d), 255)
        return (part(wr) ** 2 + part(wi) ** 2) >> 4

    symbols = []
    for (re, im), v, d in zip(words, valid, levels):
        for k in range(P // 2):
            symbols.append((int(re[k]), int(im[k]), d) if v else None)
    count = len(symbols) // 4
    C = np.zeros((count, 16), dtype=np.int64)
    for n in range(count):
        for z in symbols[4 * n : 4 * n + 4]:
            if z is not None:
                C[n] += [dist(*rot(z[0], z[1], *entry(phase)), z[2]) for phase in coarse]
    M = np.array([C[max(0, n - half) : n + half + 1].sum(axis=0) for n in range(count)])
    b = np.argmin(M, axis=1)
    F = np.zeros((count, 8), dtype=np.int64)
    for n in range(count):
        for z in symbols[4 * n : 4 * n + 4]:
            if z is not None:
                u = rot(z[0], z[1], *entry(coarse[b[n]]))
                F[n] += [dist(*rot(*u, *entry(phase)), z[2]) for phase in fine]
    thetas = []
    for w, v in enumerate(valid):
        if not v:
            continue
        word = []
        for n in range(groups * w, groups * (w + 1)):
            near = [m for m in range(max(0, n - half), min(count, n + half + 1)) if b[m] == b[n]]
            f = int(np.argmin(F[near].sum(axis=0)))
            word.append((coarse[b[n]] + fine[f] + 512) % 1024 - 512)
        thetas.append(np.array(word))
    return thetas


@pytest.mark.parametrize("P, half", [(16, None), (160, None), (16, 4), (160, 9)])
def test_bps_window_against_formulas(P, half, monkeypatch):
    """Coarse and shared fine windows of 2·HB + 1 groups across word edges, gaps and a level change."""
    if half is not None:
        monkeypatch.setattr(cpr, "BPS_HALF", half)
    half = cpr.BPS_HALF
    rng = np.random.default_rng(41 + P + half)
    count = 24 if P == 16 else 6
    phase = np.cumsum(rng.normal(0.0, 0.04, P // 2 * count))
    _, words = qam16_words(rng, phase, P, 60, noise=9.0)
    valid = [int(rng.random() > 0.2) for _ in words]
    valid[0] = 1
    switch = count // 2
    valid[switch] = 1
    levels = [60 if w < switch else 64 for w in range(count)]
    model = cpr.CprModel(P, 3, 1, 60)
    assert model.latency == cpr.latency(P) == 28 + 2 * -(-max(14, half) // (P // 8))
    zero = np.zeros(P // 2, dtype=np.int64)
    outputs = []
    for w, (word, v) in enumerate(zip(words, valid)):
        first = int(w == switch)
        word = word if v else (zero, zero)
        outputs.append(model.step(v, first, first, word, word, 0, 0, 3, 1, levels[w]))
    for _ in range(model.latency):
        outputs.append(model.step(0, 0, 1, (zero, zero), (zero, zero), 0, 0, 3, 1, levels[-1]))
    seen = [o for o in outputs if o.valid]
    expected = bps_reference(words, valid, levels, P, half)
    assert len(seen) == len(expected) == sum(valid)
    shared = 0
    for out, theta in zip(seen, expected):
        for phi in out.unwrapped:
            assert np.array_equal(((phi + 512) % 1024) - 512, theta)
        shared += len(set(((theta + 512) // 64).tolist()))
    assert shared > len(seen), "every word has one coarse winner, so the shared fine window is not exercised"


def test_bps_window_constants():
    assert cpr.BPS_HALF == 6
    assert {P: cpr.bps_lookahead(P) for P in (16, 160)} == {16: 3, 160: 1}
    assert {P: cpr.lookahead(P) for P in (16, 160)} == {16: 7, 160: 1}
    assert {P: cpr.latency(P) for P in (16, 160)} == {16: 42, 160: 30}
    # largest window metric, 13 groups of 4·(255² + 255²) >> 4 each
    assert (2 * cpr.BPS_HALF + 1) * 4 * ((2 * 255 ** 2) >> 4) == 422_656


def test_bps_tables_match_the_listed_entries():
    assert cpr.COARSE_COS[:8].tolist() == [256, 255, 251, 245, 237, 226, 213, 198]
    assert cpr.COARSE_SIN[:8].tolist() == [0, 25, 50, 74, 98, 121, 142, 162]
    assert (cpr.COARSE_COS[8], cpr.COARSE_SIN[8]) == (181, -181)
    for i in range(9, 16):
        assert cpr.COARSE_COS[i] == cpr.COARSE_COS[16 - i]
        assert cpr.COARSE_SIN[i] == -cpr.COARSE_SIN[16 - i]
    assert cpr.FINE_COS.tolist() == [256] * 8
    assert cpr.FINE_SIN.tolist() == [0, 3, 6, 9, -13, -9, -6, -3]
    for phases in (cpr.COARSE_PHASE, cpr.FINE_PHASE):
        for part in (np.cos, np.sin):
            exact = 256 * part(2 * np.pi * phases / 4096)
            assert np.all(np.abs(np.abs(exact - np.floor(exact)) - 0.5) > 1e-6), "a table entry is a rounding tie"


def test_fine_trials_tile_the_quarter_turn():
    phases = (cpr.COARSE_PHASE[:, None] + cpr.FINE_PHASE[None, :]).ravel()
    classes = np.sort((phases + 512) % 1024 - 512)
    assert np.array_equal(classes, np.arange(-512, 512, 8))


def test_distance_is_squared_distance_to_nearest_point():
    rng = np.random.default_rng(29)
    for level in (1, 20, 64, 100, 200):
        re = rng.integers(-724, 725, 2000)
        im = rng.integers(-724, 725, 2000)
        levels = np.array([-3, -1, 1, 3]) * level
        nearest_re = np.min(np.abs(re[:, None] - levels), axis=1)
        nearest_im = np.min(np.abs(im[:, None] - levels), axis=1)
        expected = (np.minimum(nearest_re, 255) ** 2 + np.minimum(nearest_im, 255) ** 2) >> 4
        assert np.array_equal(cpr.distance(re, im, level), expected)


@pytest.mark.parametrize("units", [0, 37, -200, 500, -511, 260])
def test_bps_estimate_of_static_phase(units):
    """theta of clean 16QAM is the carrier phase within one fine step."""
    rng = np.random.default_rng(units + 1000)
    level = 80
    _, words = qam16_words(rng, np.full(8 * 12, 2 * np.pi * units / 4096), 16, level)
    for out in run_16qam(cpr.CprModel(16), words, level)[3:-3]:
        for phi in out.unwrapped:
            error = cpr.fixed.wrap(phi - units, 10)
            assert np.all(np.abs(error) <= 8), f"{phi} for {units}"


def test_bps_ties_take_the_least_index():
    """All-zero words tie every trial, so the estimate is coarse 0 with fine 0."""
    model = cpr.CprModel(16)
    zero = np.zeros(8, dtype=np.int64)
    outputs = run_16qam(model, [(zero, zero)] * 10, 64)
    assert all(np.all(o.unwrapped[0] == 0) for o in outputs)
    assert model.ties[0] > 0 and model.ties[1] > 0


RAMP_LIMIT = pytest.mark.xfail(
    strict=True,
    reason="6 degrees per group (133 MHz at 32 GBd) leaves the edges of the 13-group window 36 degrees off, "
    "which the search does not follow; the nine-group window did",
)


@pytest.mark.parametrize("P, degrees_per_group", [
    (16, 4.0), (160, -4.0),
    pytest.param(16, 6.0, marks=RAMP_LIMIT), pytest.param(160, -6.0, marks=RAMP_LIMIT),
])
def test_bps_ramp_unwrapped_continuously(P, degrees_per_group):
    """A ramp that crosses the quarter turns, 24 degrees from the centre at the window edges at 4 degrees per group."""
    rng = np.random.default_rng(31)
    words_count = 40 if P == 16 else 8
    n = np.arange(P // 2 * words_count)
    phase = np.radians(degrees_per_group) / cpr.GROUP * n
    points, words = qam16_words(rng, phase, P, 80, noise=1.5)
    outputs = run_16qam(cpr.CprModel(P), words, 80)
    for index, out in enumerate(outputs[2:-2], 2):
        re, im = out.x
        decided = np.clip(2 * np.floor(re / (2 * 80 * 511 / 512)) + 1, -3, 3) + 1j * np.clip(
            2 * np.floor(im / (2 * 80 * 511 / 512)) + 1, -3, 3
        )
        assert np.array_equal(decided, points[index]), f"symbol error in word {index}"


def test_bps_matches_float_search_on_clean_phase():
    """The fixed-point and floating-point searches agree on a clean static phase."""
    from dsc_model import floatchain

    rng = np.random.default_rng(37)
    level = 80
    phase = 0.3
    points, words = qam16_words(rng, np.full(8 * 12, phase), 16, level, noise=2.0)
    outputs = run_16qam(cpr.CprModel(16), words, level)
    fixed_phase = np.concatenate([o.unwrapped[0] for o in outputs]) * 2 * np.pi / 4096
    received = np.concatenate([w[0] + 1j * w[1] for w in words]) / (level * np.sqrt(10))
    float_phase = floatchain.blind_phase_search(received[None, :])[0].reshape(-1, 4).mean(axis=1)
    quarter = np.pi / 2
    difference = (fixed_phase - float_phase + quarter / 2) % quarter - quarter / 2
    assert np.max(np.abs(difference[6:-6])) < 0.03


def grid_words(rng, count, P, level, noise=0.0):
    syms = P // 2
    points = rng.choice([-3, -1, 1, 3], (count, syms)) + 1j * rng.choice([-3, -1, 1, 3], (count, syms))
    z = level * points + noise * (rng.standard_normal(points.shape) + 1j * rng.standard_normal(points.shape))
    re = np.clip(np.round(z.real), -511, 511).astype(np.int64)
    im = np.clip(np.round(z.imag), -511, 511).astype(np.int64)
    return list(zip(re, im))


@pytest.mark.parametrize("P", [16, 160])
def test_gain_leaves_qpsk_unscaled(P):
    rng = np.random.default_rng(7)
    words = [(rng.integers(-512, 512, P // 2), rng.integers(-512, 512, P // 2)) for _ in range(40)]
    plain = run(cpr.CprModel(P, 0x3, 0, 80), words, ctrl=0x3)
    gained = run(cpr.CprModel(P, 0x13, 0, 80), words, ctrl=0x13)
    for a, b in zip(plain, gained):
        assert np.array_equal(a.x[0], b.x[0]) and np.array_equal(a.x[1], b.x[1])


def test_gain_update_lands_five_ticks_later():
    P = 16
    level = 40
    ctrl = 0x3 | 1 << 4
    model = cpr.CprModel(P, ctrl, 1, level)
    zero = np.zeros(P // 2, dtype=np.int64)
    word = (np.full(P // 2, 100), np.full(P // 2, -30))
    gains = []
    for t in range(8):
        x = word if t == 0 else (zero, zero)
        model.step(int(t == 0), 0, 0, x, x, 0, 0, ctrl, 1, level)
        gains.append(model.gains[0].acc)
    # two groups, each measured at its first symbol
    error = 10 * 2 * level**2 - 2 * (100**2 + 30**2)
    start = 1024 << 12
    assert gains[:5] == [start] * 5
    assert gains[5:] == [start + (error >> 1)] * 3


@pytest.mark.parametrize("P", [16, 160])
def test_gain_brings_16qam_to_grid_power(P):
    rng = np.random.default_rng(11)
    level, actual, noise = 80, 68, 8.0
    ctrl = 0x3 | 3 << 4
    model = cpr.CprModel(P, ctrl, 1, level)
    outputs = run(model, grid_words(rng, 1500, P, actual, noise), ctrl=ctrl)
    wanted = np.sqrt(10 * level**2 / (10 * actual**2 + 2 * noise**2))
    for gain in model.gains:
        assert abs(gain.gain / 1024 - wanted) < 0.03 * wanted
    tail = outputs[-200:]
    power = np.mean([np.mean(o.x[0].astype(float) ** 2 + o.x[1].astype(float) ** 2) for o in tail])
    assert abs(power / (10 * level**2) - 1) < 0.05


def test_gain_saturates_and_holds():
    P = 16
    ctrl = 0x3 | 1 << 4
    model = cpr.CprModel(P, ctrl, 1, 511)
    tiny = (np.full(P // 2, 1), np.full(P // 2, 0))
    run(model, [tiny] * 40, ctrl=ctrl)
    assert all(gain.acc == (1 << 24) - 1 for gain in model.gains)
    hold = 0x3
    model.step(1, 1, 1, tiny, tiny, 0, 0, hold, 1, 511)
    run(model, [tiny] * 20, ctrl=hold)
    assert all(gain.acc == (1 << 24) - 1 for gain in model.gains)


def track_from_text(words, shift, P, feed_forward=True, seeds=None):
    """Slip track of one polarization written from the slip detection section with plain integers.

    ``words`` holds (PHI of the groups, signed NCO frequency) per valid word.
    Returns the slip of every word and the final T, S and E; the words that seed
    the phase again are appended to ``seeds``.
    """
    modulus = 1 << 22

    def signed(value, bits):
        value %= 1 << bits
        return value - (1 << bits) if value >= 1 << (bits - 1) else value

    def rsh(value, s):
        return value if s == 0 else (value + (1 << (s - 1))) >> s

    def lim(value):
        return min(max(value, -(1 << 17)), (1 << 17) - 1)

    T = S = E = W = 0
    previous = 0
    outside = False
    slips = []
    for k, (phi, freq) in enumerate(words):
        if k >= 2 and feed_forward:
            c = (P // 2) * (freq - previous) % modulus
            T = (T - c) % modulus
            S = (S - c) % modulus
        previous = freq
        last = 256 * int(phi[-1])
        e = signed(last - T, 22)
        slip = 0
        seed = False
        if k >= 2:
            distances = [signed(int(p) - (T >> 8), 14) for p in phi]
            if abs(distances[-1]) > 512:
                slip = int(not outside)
                outside = True
            elif all(-256 <= d <= 256 for d in distances):
                outside = False
            W = W + 1 if outside else 0
            if W == 128:
                seed, W = True, 0
                if seeds is not None:
                    seeds.append(k)
        slips.append(slip)
        if k == 0:
            T, S, E = last % modulus, 0, 0
        elif k == 1:
            S = lim(e) % modulus
            T, E = (last + S) % modulus, 0
        else:
            S = lim(signed(S + rsh(E, 2 * shift + 1), 22)) % modulus
            if seed:
                T, E = (last + S) % modulus, 0
            else:
                T = (T + S + rsh(E, shift)) % modulus
                E = e
    return slips, (T, S, E)


@pytest.mark.parametrize("P", [16, 160])
def test_track_feed_forward_matches_text(P):
    """Random phases and NCO frequencies of both signs, the frequency given as a 20-bit word."""
    rng = np.random.default_rng(29)
    groups = cpr.groups_per_word(P)
    words = []
    phase = 0
    for _ in range(300):
        phase += int(rng.integers(-300, 301))
        phi = (phase + np.cumsum(rng.integers(-200, 201, groups))) % (1 << cpr.PHI_W)
        freq = int(rng.integers(-(1 << 19), 1 << 19)) if rng.random() < 0.2 else (words[-1][1] if words else 0)
        words.append((phi, freq))
    for shift in (2, 3, 4):
        track = cpr.Polarization(P // 2)
        seen = [track.follow(phi, shift, freq % (1 << 20)) for phi, freq in words]
        expected, state = track_from_text(words, shift, P)
        assert seen == expected
        assert (track.track, track.slope, track.error) == state
        assert sum(expected) > 0
        assert track.limited > 0


def stepped_nco_words(rng, P, offset, frequencies, noise=3.0):
    """QPSK words on a carrier of ``offset`` turns per symbol, rotated by an NCO with frequency F per word."""
    syms = P // 2
    accumulator = 0
    words, ncos = [], []
    for w, freq in enumerate(frequencies):
        k = np.arange(syms)
        n = w * syms + k
        angle = ((accumulator + k * freq + 512) >> 10) % 1024
        residual = 2 * np.pi * (offset * n - angle / 1024)
        _, word = qpsk_words(rng, residual, P, noise=noise)
        words.append(word[0])
        ncos.append(accumulator)
        accumulator = (accumulator + syms * freq) % (1 << foe.PHASE_W)
    return words, ncos


WIDE_WINDOW_STEP = (
    "known issue: at P = 16 the 29-group reset window spans 14.5 words and bends the estimate before a "
    "step of 2,000 (61 MHz), so the track counts a slip that the feed-forward cannot remove"
)


@pytest.mark.parametrize(
    "P, step",
    [pytest.param(16, 2000, marks=pytest.mark.xfail(strict=True, reason=WIDE_WINDOW_STEP)), (160, 420)],
)
def test_nco_steps_raise_no_slip(P, step):
    """NCO steps up and down under a carrier at a constant offset count no slip, where the track without the feed-forward would."""
    rng = np.random.default_rng(31)
    offset = 2 * step / (1 << foe.PHASE_W)
    base = 2 * step
    frequencies = [base] * 40 + [base + step] * 60 + [base - step] * 60 + [base + 2 * step] * 60 + [base] * 60
    words, ncos = stepped_nco_words(rng, P, offset, frequencies)
    model = cpr.CprModel(P)
    zero = np.zeros(P // 2, dtype=np.int64)
    outputs = []
    for word, nco, freq in zip(words, ncos, frequencies):
        outputs.append(model.step(1, 0, 0, word, word, nco, freq % (1 << 20), cpr.CTRL_RESET))
    for _ in range(model.latency):
        outputs.append(model.step(0, 0, 0, (zero, zero), (zero, zero), 0, 0, cpr.CTRL_RESET))
    outputs = [o for o in outputs if o.valid]
    assert len(outputs) == len(words)

    shift = cpr.CTRL_RESET & 0xF
    track_words = [(o.unwrapped[0], freq) for o, freq in zip(outputs, frequencies)]
    expected, state = track_from_text(track_words, shift, P)
    track = model.polarizations[0]
    assert (track.track, track.slope, track.error) == state
    assert model.slip_count == [sum(expected)] * 2
    assert sum(expected) == 0

    without, _ = track_from_text(track_words, shift, P, feed_forward=False)
    assert sum(without) >= 3
