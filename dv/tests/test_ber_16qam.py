import functools

import numpy as np
import pytest

from dsc_model import channel, cpr, demap, floatchain

P = 160
WORDS = 600
LEVEL = 80
SCALE = 0x0400_0400
SKIP_SYMBOLS = 400


@functools.lru_cache(maxsize=None)
def carrier_path(esn0_db):
    """16QAM over AWGN through the CPR (blind phase search) and demapper models.

    Returns the sent bits, the bits decided from the LLR signs (a zero LLR by a
    fair coin) and the received symbols at unit mean energy.
    """
    rng = np.random.default_rng(int(esn0_db * 100))
    syms = P // 2
    count = WORDS * syms
    bits = rng.integers(0, 2, (2, count, 4)).astype(np.uint8)
    sent = channel.map_bits(bits, "16qam") * np.sqrt(10.0) * LEVEL
    sigma = np.sqrt(10.0 * LEVEL**2 / (2.0 * 10.0 ** (esn0_db / 10.0)))
    received = sent + sigma * (rng.standard_normal(sent.shape) + 1j * rng.standard_normal(sent.shape))
    re = np.clip(np.round(received.real), -511, 511).astype(np.int64)
    im = np.clip(np.round(received.imag), -511, 511).astype(np.int64)

    carrier = cpr.CprModel(P, cpr.CTRL_RESET, 1, LEVEL)
    demapper = demap.DemapModel(P)
    demapper.reset(1, SCALE, LEVEL)
    zero = np.zeros(syms, dtype=np.int64)
    llrs = []
    for tick in range(WORDS + carrier.latency):
        valid = int(tick < WORDS)
        if valid:
            span = slice(tick * syms, (tick + 1) * syms)
            x, y = (re[0, span], im[0, span]), (re[1, span], im[1, span])
        else:
            x = y = (zero, zero)
        out = carrier.step(valid, 0, 0, x, y, 0, 0, cpr.CTRL_RESET, 1, LEVEL)
        if out.valid:
            _, word = demapper.step(1, 0, 0, out.x, out.y, 1, SCALE, LEVEL)
            llrs.append(word.reshape(2, syms, 4))
    llr = np.concatenate(llrs, axis=1)
    decided = np.where(llr == 0, rng.integers(0, 2, llr.shape), (llr < 0).astype(np.int64))
    return bits, decided, received / (LEVEL * np.sqrt(10.0))


def error_count(bits, decided):
    kept = slice(SKIP_SYMBOLS, -SKIP_SYMBOLS)
    return int(np.count_nonzero(bits[:, kept] != decided[:, kept])), bits[:, kept].size


@pytest.mark.parametrize("esn0_db", [14.0, 16.0])
def test_carrier_path_16qam_ber_matches_float_chain(esn0_db):
    """The float two-stage search and max-log chain on the same samples lands in the 99 % interval of the bit-accurate BER."""
    bits, decided, received = carrier_path(esn0_db)
    errors, trials = error_count(bits, decided)
    phase = floatchain.blind_phase_search(received)
    float_bits = floatchain.decided_bits(floatchain.maxlog_llrs(received * np.exp(-1j * phase), "16qam", 1.0), "16qam")
    float_errors, _ = error_count(bits, float_bits)
    low, high = floatchain.binomial_interval(errors, trials)
    assert errors > 500
    assert low <= float_errors / trials <= high, (
        f"bit-accurate {errors}, float {float_errors} errors in {trials} bits, interval {low:.3e} to {high:.3e}"
    )
