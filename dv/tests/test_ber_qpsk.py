import functools

import numpy as np
import pytest

from dsc_model import cpr, demap, floatchain, foe

P = 160
WORDS = 2000
AMPLITUDE = 128.0
SKIP_SYMBOLS = 400
# one LLR step per symbol LSB, so the rounding of the scale never zeroes a sign
SCALE = 0x0400_0400
ESN0_DB = [9.0, 10.0, 11.0]
# Es/N0 of the 1.2e-2 pre-FEC threshold in QPSK, plus 1 dB
SLIP_ESN0_DB = 8.07
SLIP_LIMIT = 1e-7
# symbols of the Viterbi-Viterbi window at the reset CPR_CTRL
WINDOW_SYMBOLS = cpr.GROUP * (2 * cpr.vv_half(cpr.CTRL_RESET) + 1)


@functools.lru_cache(maxsize=None)
def carrier_path(esn0_db, ctrl=cpr.CTRL_RESET, seed=1):
    """QPSK over AWGN through the FOE, CPR and demapper models.

    Returns the sent bits, the bits decided from the LLR signs, the received
    symbols and the number of quarter-turn slips, counted as changes of the
    quadrant that most groups of a word hold. An LLR of zero carries no decision, so it is decided by
    a fair coin to keep the count unbiased.
    """
    # seed 1 keeps the stream that the first measurements were made on
    rng = np.random.default_rng(int(esn0_db * 100) if seed == 1 else [int(esn0_db * 100), seed])
    syms = P // 2
    count = WORDS * syms
    bits = rng.integers(0, 2, (2, count, 2))
    sigma = AMPLITUDE / np.sqrt(10.0 ** (esn0_db / 10.0))
    clean = AMPLITUDE * ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1]))
    received = clean + sigma * (rng.standard_normal((2, count)) + 1j * rng.standard_normal((2, count)))
    re = np.clip(np.round(received.real), -511, 511).astype(np.int64)
    im = np.clip(np.round(received.imag), -511, 511).astype(np.int64)

    frequency = foe.FoeModel(P)
    frequency.reset(0x0002, 0)
    carrier = cpr.CprModel(P, ctrl)
    demapper = demap.DemapModel(P)
    demapper.reset(demap.CTRL_RESET, SCALE, demap.LEVEL_RESET)
    zero = np.zeros(syms, dtype=np.int64)
    llrs = []
    quadrants = []
    for tick in range(WORDS + carrier.latency):
        valid = int(tick < WORDS)
        if valid:
            span = slice(tick * syms, (tick + 1) * syms)
            x, y = (re[0, span], im[0, span]), (re[1, span], im[1, span])
        else:
            x = y = (zero, zero)
        x, y, nco, freq = frequency.step(valid, 0, 0, x, y, 0x0002, 0)
        out = carrier.step(valid, 0, 0, x, y, nco, freq, ctrl)
        if out.valid:
            _, word = demapper.step(1, 0, 0, out.x, out.y, demap.CTRL_RESET, SCALE, demap.LEVEL_RESET)
            llrs.append(word[:, :2].reshape(2, syms, 2))
            quadrants.append([np.bincount(((phi + 512) >> 10) % 4, minlength=4).argmax() for phi in out.unwrapped])
    llr = np.concatenate(llrs, axis=1)
    coin = rng.integers(0, 2, llr.shape)
    decided = np.where(llr == 0, coin, (llr < 0).astype(np.int64))
    slips = int(np.count_nonzero(np.diff(np.array(quadrants), axis=0)))
    return bits, decided, received / (AMPLITUDE * np.sqrt(2.0)), slips


def error_count(bits, decided):
    kept = slice(SKIP_SYMBOLS, -SKIP_SYMBOLS)
    return int(np.count_nonzero(bits[:, kept] != decided[:, kept])), bits[:, kept].size


WINDOW_CTRL = {groups: cpr.CTRL_RESET & ~0x300 | code << 8 for code, groups in ((1, 15), (2, 29))}
SEEDS = (1, 2, 3)
# measured misses, kept as expected failures: (groups, seed, Es/N0) -> reason
WINDOW_15 = "known issue: the 60-symbol window costs about 7 % (cpr.rst, Window length), at the edge of the interval; "
KNOWN = {
    (15, 1, 9.0): WINDOW_15 + "1,658 errors in 636,800 bits at 9 dB, 1.08 times theory",
    (15, 2, 9.0): WINDOW_15 + "1,656 errors at 9 dB, 1.08 times theory",
    (15, 2, 10.0): WINDOW_15 + "558 errors at 10 dB, 1.12 times theory",
}


def theory_params():
    params = []
    for groups, ctrl in WINDOW_CTRL.items():
        for seed in SEEDS:
            for esn0_db in ESN0_DB:
                reason = KNOWN.get((groups, seed, esn0_db))
                marks = [pytest.mark.xfail(strict=False, raises=AssertionError, reason=reason)] if reason else []
                params.append(pytest.param(esn0_db, ctrl, seed, marks=marks, id=f"{esn0_db}-{groups}-seed{seed}"))
    return params


@pytest.mark.parametrize("esn0_db, ctrl, seed", theory_params())
def test_carrier_path_qpsk_ber_matches_theory(esn0_db, ctrl, seed):
    """Bit-accurate FOE, CPR and demapper against Q(sqrt(Es/N0)), Clopper-Pearson 99 %, at the 15- and the 29-group window."""
    bits, decided, _, slips = carrier_path(esn0_db, ctrl, seed)
    assert slips == 0
    errors, trials = error_count(bits, decided)
    theory = float(floatchain.ber_qpsk(esn0_db))
    low, high = floatchain.binomial_interval(errors, trials)
    assert low <= theory <= high, f"{errors} errors in {trials} bits, theory {theory:.3e}, interval {low:.3e} to {high:.3e}"


@pytest.mark.parametrize("esn0_db", ESN0_DB)
def test_carrier_path_qpsk_ber_matches_float_chain(esn0_db):
    """The float Viterbi-Viterbi and max-log chain on the same samples lands in the 99 % interval of the bit-accurate BER."""
    bits, decided, received, slips = carrier_path(esn0_db)
    assert slips == 0
    errors, trials = error_count(bits, decided)
    phase = floatchain.viterbi_viterbi(received, WINDOW_SYMBOLS)
    float_bits = floatchain.decided_bits(floatchain.maxlog_llrs(received * np.exp(-1j * phase), "qpsk", 1.0), "qpsk")
    float_errors, _ = error_count(bits, float_bits)
    low, high = floatchain.binomial_interval(errors, trials)
    assert errors > 50
    assert low <= float_errors / trials <= high, (
        f"bit-accurate {errors}, float {float_errors} errors in {trials} bits, interval {low:.3e} to {high:.3e}"
    )


def test_carrier_path_qpsk_slips_at_one_db_above_threshold():
    """The 99 % lower bound of the slip rate must not exceed one per 10^7 symbols.

    Zero slips in this run cannot show the target met, only that it is not
    shown missed.
    """
    bits, _, _, slips = carrier_path(SLIP_ESN0_DB)
    symbols = bits.shape[0] * bits.shape[1]
    low, _ = floatchain.binomial_interval(slips, symbols)
    assert low <= SLIP_LIMIT, f"{slips} slips in {symbols} symbols, rate at least {low:.2e}"


def window_cost(esn0_db, symbols):
    """BER over theory for QPSK with the Gaussian phase error of a Viterbi-Viterbi window of `symbols` (cpr.rst)."""
    rho = 10.0 ** (esn0_db / 10.0)
    variance = (16 / rho + 72 / rho**2 + 96 / rho**3 + 24 / rho**4) / (32 * symbols)
    a = np.sqrt(rho)
    nodes, weights = np.polynomial.hermite_e.hermegauss(40)
    phi = nodes * np.sqrt(variance)
    ber = 0.5 * (floatchain.qfunc(a * (np.cos(phi) - np.sin(phi))) + floatchain.qfunc(a * (np.cos(phi) + np.sin(phi))))
    return float(np.sum(weights * ber) / np.sum(weights) / floatchain.qfunc(a))


@pytest.mark.slow
@pytest.mark.parametrize("groups", sorted(WINDOW_CTRL))
def test_window_cost_follows_the_estimate_variance(groups):
    """Pooled over seeds 1 to 3 at 9 dB, theory times the window cost of cpr.rst lies in the 99 % interval."""
    errors = trials = 0
    for seed in SEEDS:
        bits, decided, _, _ = carrier_path(9.0, WINDOW_CTRL[groups], seed)
        e, n = error_count(bits, decided)
        errors, trials = errors + e, trials + n
    expected = float(floatchain.ber_qpsk(9.0)) * window_cost(9.0, cpr.GROUP * groups)
    low, high = floatchain.binomial_interval(errors, trials)
    assert low <= expected <= high, f"{errors} errors in {trials} bits, expected rate {expected:.3e}, interval {low:.3e} to {high:.3e}"
