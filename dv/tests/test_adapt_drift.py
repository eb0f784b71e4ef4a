"""Tap drift of the adaptation in the directions that the matched filter leaves undriven.

Run as a script, the module prints the table of LEAK against the out-of-band
tap norm and the equalizer output SNR (``--table``).
"""

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dsc_model import adapt, channel, cpr, mimo  # noqa: E402

P = 16
SYMS = P // 2
LEVEL = 57
RADIUS = 42_886
ROLLOFF = 0.1
# the 16QAM threshold of the floating-point chain at 16/256
THRESHOLD_DB = 14.25
# 20 ps of DGD in samples at 64 GSa/s
DGD_SAMPLES = 1.28
ROTATION = (0.5, 0.9)
CMA_WORDS = 3000
# eigenvalues this far below the largest count as undriven
UNDRIVEN_DB = -25.0
LEAK_RESET = adapt.Fields.from_words(adapt.CFG_RESET).leak
MU_DD = adapt.Fields.from_words(adapt.CFG_RESET).mu_dd
MU_CMA = adapt.Fields.from_words(adapt.CFG_RESET).mu_cma


def band_limited_words(words, seed, esn0_db=THRESHOLD_DB):
    """CD words of two 16QAM polarizations through the raised-cosine response (transmit RRC times A) and
    rotated with DGD, plus noise through A, quantized to 10 bits; symbol m sits on sample 2m + 1.

    Returns the words ((x re, x im), (y re, im)) of shape (words, P) and the sent symbols."""
    rng = np.random.default_rng(seed)
    count = words * SYMS
    freqs = np.fft.fftfreq(2 * count, d=0.5)
    response = channel.raised_cosine(freqs, 1.0, ROLLOFF)
    peak = np.real(np.fft.ifft(response))[0]
    sent = []
    spectra = []
    for _ in range(2):
        symbols = rng.choice([-3, -1, 1, 3], count) + 1j * rng.choice([-3, -1, 1, 3], count)
        upsampled = np.zeros(2 * count, dtype=complex)
        upsampled[::2] = symbols
        spectra.append(np.fft.fft(upsampled) * response / peak)
        sent.append(symbols)

    delay = np.exp(1j * np.pi * freqs * DGD_SAMPLES / 2)
    spectra = [spectra[0] * delay, spectra[1] / delay]
    theta, phase = ROTATION
    jones = np.array([[np.cos(theta), -np.sin(theta) * np.exp(-1j * phase)],
                      [np.sin(theta) * np.exp(1j * phase), np.cos(theta)]])
    spectra = [jones[p, 0] * spectra[0] + jones[p, 1] * spectra[1] for p in range(2)]

    noise_power = 10.0 / 10 ** (esn0_db / 10)
    words_out = []
    for spectrum in spectra:
        noise = np.fft.ifft(np.fft.fft(rng.standard_normal(2 * count) + 1j * rng.standard_normal(2 * count))
                            * np.sqrt(response))
        noise *= np.sqrt(noise_power / np.mean(np.abs(noise[::2]) ** 2))
        z = np.roll(np.fft.ifft(spectrum) + noise, 1) * LEVEL
        re = np.clip(np.round(z.real), -512, 511).astype(np.int64).reshape(words, P)
        im = np.clip(np.round(z.imag), -512, 511).astype(np.int64).reshape(words, P)
        words_out.append((re, im))
    return words_out, sent


def undriven_directions(cd_words):
    """Per input polarization, the eigenvectors of the 15x15 window correlation with small eigenvalues,
    and all eigenvalues relative to the largest in dB."""
    bases = []
    for re, im in cd_words:
        x = (re + 1j * im).ravel().astype(complex)
        ends = np.arange(adapt.HISTORY, x.size, 2)
        windows = np.stack([x[ends - j] for j in range(adapt.NUM_TAPS)], axis=1)
        correlation = windows.T @ windows.conj() / len(ends)
        values, vectors = np.linalg.eigh(correlation)
        relative = 10 * np.log10(values / values.max())
        bases.append((vectors[:, relative < UNDRIVEN_DB], relative))
    return bases


def undriven_norm(bank, bases, start=None):
    """Norm of the taps (1.0 = 1024) in the undriven directions of each filter's input, over the 4 filters."""
    h = (bank[0] + 1j * bank[1]) / 2.0 ** adapt.TAP_SHIFT
    if start is not None:
        h = h - (start[0] + 1j * start[1]) / 2.0 ** adapt.TAP_SHIFT
    total = 0.0
    for f in range(adapt.FILTERS):
        basis = bases[adapt.FILTER_INPUT[f]][0]
        total += np.sum(np.abs(basis.T @ h[f]) ** 2)
    return float(np.sqrt(total))


def output_snr_db(outputs, sent, first_word):
    """SNR of the EQ outputs from a least-squares fit to the sent symbols of both polarizations."""
    worst = np.inf
    for pol in range(2):
        y = np.concatenate([o[pol] for o in outputs[first_word:]])
        k = np.arange(first_word * SYMS, first_word * SYMS + y.size)
        best = -np.inf
        for lag in range(2, 7):
            regressors = np.stack([sent[0][k - lag], sent[1][k - lag]], axis=1)
            fit, *_ = np.linalg.lstsq(regressors, y, rcond=None)
            error = y - regressors @ fit
            signal = regressors @ fit
            best = max(best, 10 * np.log10(np.mean(np.abs(signal) ** 2) / np.mean(np.abs(error) ** 2)))
        worst = min(worst, best)
    return float(worst)


@dataclass
class DriftRun:
    words: int
    leak: int
    mu_dd: int
    eigen_db: np.ndarray
    norm: float
    drift: float
    walk: float
    trace: list
    snr_db: float
    saturated: int


def run_drift(words, leak, mu_dd=MU_DD, mu_cma=MU_CMA, seed=1, esn0_db=THRESHOLD_DB, samples=16,
              cma_words=CMA_WORDS):
    """Closed loop of the MIMO and adaptation models on band-limited 16QAM: CMA from the centre spike,
    then RDE with QAM_DD, phase words of zero with the loop delay of dsc_top."""
    cd_words, sent = band_limited_words(words, seed, esn0_db)
    (xr, xi), (yr, yi) = cd_words
    bases = undriven_directions(cd_words)
    step = leak << 16 | mu_dd << 8 | mu_cma
    cma = (adapt.MODE_CMA, step, RADIUS, LEVEL, 0)
    track = (adapt.MODE_RDE | 1 << 2, step, RADIUS, LEVEL, 0)
    model = adapt.AdaptModel(P, ph_delay=cpr.ph_delay(P), cfg=cma)
    start = (model.bank[0].copy(), model.bank[1].copy())
    mixer = mimo.MimoModel(P)
    zero = np.zeros(SYMS, dtype=np.int64)
    eq_line = [(0, 0, 0, (zero, zero), (zero, zero))] * mimo.LATENCY
    ph_line = [0] * model.ph_delay
    outputs = []
    trace = []
    saturated = 0
    settled = None
    settle_word = cma_words + 2000
    for t in range(words):
        x = (xr[t], xi[t])
        y = (yr[t], yi[t])
        out_x, out_y = mixer.step(1, x, y, model.mimo_taps())
        switch = int(t == cma_words)
        eq_line.append((1, switch, int(t >= cma_words), out_x, out_y))
        eq = eq_line.pop(0)
        ph_line.append(eq[0])
        cfg = track if eq[2] else cma
        result = model.step((1, x, y), eq, (ph_line.pop(0), zero, zero), cfg)
        saturated += int(result.saturated)
        if eq[0]:
            outputs.append((eq[3][0] + 1j * eq[3][1], eq[4][0] + 1j * eq[4][1]))
        if t + 1 == settle_word:
            settled = (model.bank[0].copy(), model.bank[1].copy())
        if (t + 1) % max(1, words // samples) == 0:
            walk = undriven_norm(model.bank, bases, settled) if settled is not None else 0.0
            trace.append((t + 1, undriven_norm(model.bank, bases), walk))
    snr = output_snr_db(outputs, sent, max(settle_word, words // 2))
    walk = undriven_norm(model.bank, bases, settled) if settled is not None else 0.0
    return DriftRun(words, leak, mu_dd, bases[0][1], undriven_norm(model.bank, bases),
                    undriven_norm(model.bank, bases, start), walk, trace, snr, saturated)


def test_undriven_directions_of_the_matched_filter():
    """About 45 % of the band carries rounding only, which leaves five of the 15 eigenvalues 25 dB down."""
    cd_words, _ = band_limited_words(400, 3)
    for basis, relative in undriven_directions(cd_words):
        assert basis.shape[1] == 5, np.round(relative, 1)
        assert np.sort(relative)[4] < -25.0 and np.sort(relative)[5] > -25.0


# a quarter of the centre tap; the undriven part of the centre spike alone is about 975
UNDRIVEN_BOUND = 256.0
LONG_WORDS = 1 << 17
# the short run takes a leak time constant 16 times shorter over 16 times fewer words
SHORT_SHIFT = 4


@pytest.mark.slow
@pytest.mark.parametrize("leak", [LEAK_RESET, 0])
def test_leak_bounds_undriven_taps(leak):
    """At the reset steps over 2^17 words: the leak at its reset value brings the undriven taps below the
    bound, and without it they keep the undriven part of the centre spike and walk from there."""
    run = run_drift(LONG_WORDS, leak)
    assert run.saturated == 0
    if leak:
        assert run.norm < UNDRIVEN_BOUND, f"undriven norm {run.norm:.1f} with LEAK {leak}"
    else:
        assert run.norm > UNDRIVEN_BOUND, f"undriven norm {run.norm:.1f} without a leak"
        walks = [walk for _, _, walk in run.trace]
        assert walks[-1] > 1.5 * walks[len(walks) // 4], f"the undriven taps stopped walking: {walks}"


@pytest.mark.parametrize("leak", [LEAK_RESET - SHORT_SHIFT, 0])
def test_leak_bounds_undriven_taps_short(leak):
    """The run above with the leak shift four smaller over 2^13 words. The walk is not scaled, because a
    step two shifts larger makes the loop unstable (MU_DD 0 saturates the bank at 14.25 dB)."""
    run = run_drift(LONG_WORDS >> SHORT_SHIFT, leak)
    assert run.saturated == 0
    if leak:
        assert run.norm < UNDRIVEN_BOUND, f"undriven norm {run.norm:.1f} with LEAK {leak}"
    else:
        assert run.norm > UNDRIVEN_BOUND, f"undriven norm {run.norm:.1f} without a leak"


def table(words, leaks, mu_dd, seed, jobs):
    from concurrent.futures import ProcessPoolExecutor

    with ProcessPoolExecutor(jobs) as pool:
        runs = list(pool.map(run_drift, [words] * len(leaks), leaks, [mu_dd] * len(leaks), [MU_CMA] * len(leaks),
                             [seed] * len(leaks)))
    print(f"{words} words at 16/256, MU_DD {mu_dd}, Es/N0 {THRESHOLD_DB} dB, seed {seed}")
    print("LEAK  undriven norm  change from start  change in tracking  output SNR (dB)  saturated updates")
    for run in runs:
        print(f"{run.leak:4d}  {run.norm:13.1f}  {run.drift:17.1f}  {run.walk:18.1f}  {run.snr_db:15.3f}"
              f"  {run.saturated:17d}")
    for run in runs:
        print(run.leak, " ".join(f"{t}:{v:.1f}/{w:.1f}" for t, v, w in run.trace))


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", action="store_true", help="print the LEAK table")
    parser.add_argument("--words", type=int, default=1 << 17)
    parser.add_argument("--leaks", type=int, nargs="+", default=[0, 12, 14, 16, 18, 20])
    parser.add_argument("--mu-dd", type=int, default=MU_DD)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.table:
        table(args.words, args.leaks, args.mu_dd, args.seed, args.jobs)
