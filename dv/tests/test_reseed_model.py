import numpy as np
import pytest

from dsc_model import adapt, eqchain, fixed, foe
from dsc_model import channel as ch
from dsc_model.chain import reset_values

P = 16
N = 256
SYMS = P // 2
OVL = N - 10 * P
# llr symbol m carries transmitted symbol m - SYMBOL_LAG, as in the top-level LLR tests
SYMBOL_LAG = (OVL // 2 + 7 + 1) // 2
CD = float(int(ch.max_cd_for_overlap(OVL) // 100) * 100)
OFFSET_HZ = 150e6
WORDS = 700
DD_BLOCK = 40
DD_FIELDS = {"EQ_CTRL": 2, "FOE_CTRL": 0x0A01}
WINDOW_CTRL = {7: 0x003, 15: 0x103, 29: 0x203}
SER_LIMIT = 1e-2


def nco_word(offset_hz):
    return int(round(offset_hz * 2**20 / 32e9)) & 0xF_FFFF


def reseed_stimulus(seed, words=WORDS):
    """ADC words, firmware set and tap commands of the top-level case cma_singular_reseed.

    The channel comes from the same generator seed as in the top-level case,
    and both outputs are put on X by tap writes in the first 30 words.
    """
    rng = np.random.default_rng(seed + 50)
    config = ch.reference_channel(
        "qpsk", esn0_db=16.0, cd_ps_nm=CD, random_polarization=False, dgd_ps=0.0, sampling_phase=1.0
    )
    out = ch.generate(config, words, P, seed=int(rng.integers(1 << 30)))
    provision = {
        "CD_VALUE": int(CD) & 0x3FFFF,
        "CD_DELTA": int(round(OFFSET_HZ * N / 64e9)) & 0xFFF,
        "FOE_NCO": nco_word(OFFSET_HZ),
        "FOE_CTRL": 0x0602,
        "EQ_CTRL": 1,
        "FE_GAIN_X": 0x2000,
        "FE_GAIN_Y": 0x2000,
    }
    start = adapt.start_taps()[0][0]
    commands = []
    for tap in range(15):
        commands.append((2 * tap, adapt.CMD_WRITE, 2 * 15 + tap, (int(start[tap]), 0)))
        commands.append((2 * tap + 1, adapt.CMD_WRITE, 3 * 15 + tap, (0, 0)))
    return out, provision, commands


def reseed_configs(provision, cpr_ctrl, dd=None):
    base = {**reset_values(N), **provision, "CPR_CTRL": cpr_ctrl}
    return {0: base, DD_BLOCK: {**base, **(dd or DD_FIELDS)}}


def symbol_error_rates(result, out, first_word):
    """Symbol error rates per polarization from LLR word `first_word` on, the best quarter turn taken out."""
    rates = []
    for pol in range(2):
        hard = (result.llr[:, pol * SYMS : (pol + 1) * SYMS, :2] < 0).reshape(-1, 2)
        m = np.arange(first_word * SYMS, hard.shape[0])
        k = m - SYMBOL_LAG
        rates.append(min(
            float(np.mean(np.any(hard[m] != np.stack([s.real < 0, s.imag < 0], axis=1), axis=1)))
            for s in (out.symbols[pol][k] * 1j**r for r in range(4))
        ))
    return rates


def reseed_run(seed, cpr_ctrl, words=WORDS, dd=None):
    out, provision, commands = reseed_stimulus(seed, words)
    result = eqchain.ChainModel(P, N).run(out.adc, reseed_configs(provision, cpr_ctrl, dd), commands=commands)
    reinit = [tick for tick, name in result.events if name == "EQ_REINIT"]
    timing = eqchain.Timing(P, N)
    # as in the top-level case, from 100 words after the first word filtered with the re-seeded taps
    first_word = reinit[0] + 3 - timing.cd_take + 100
    return result, out, reinit, symbol_error_rates(result, out, first_word)


@pytest.mark.parametrize("window", sorted(WINDOW_CTRL))
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_singular_reseed_recovers_at_every_window(seed, window):
    """The top-level case cma_singular_reseed on the chain model decodes both polarizations after the re-seed."""
    result, out, reinit, rates = reseed_run(seed, WINDOW_CTRL[window])
    assert len(reinit) == 1, reinit
    freqs = {status["FOE_FREQ"] for _, status in result.status}
    # the DD commit sets TRACK, and the in-flight estimate of the untracked window must not reach F
    assert freqs == {nco_word(OFFSET_HZ)}, sorted(freqs)
    assert max(rates) < SER_LIMIT, rates


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_singular_reseed_follows_tracked_steps_with_the_longest_window(seed):
    """Run long enough for two tracked 1024-word estimates to step F with SMOOTH 0; the 29-group window keeps the carrier."""
    result, out, reinit, rates = reseed_run(seed, WINDOW_CTRL[29], words=2600)
    freqs = [status["FOE_FREQ"] for _, status in result.status]
    steps = [t for t in range(1, len(freqs)) if freqs[t] != freqs[t - 1]]
    assert len(steps) == 2, steps
    assert max(rates) < SER_LIMIT, rates


def offset_words(rng, words, offset):
    """QPSK words on a carrier of `offset` (2^-20 turn per symbol) with light noise."""
    n = np.arange(words * (P // 2))
    phase = 2 * np.pi * offset * n / 2**20 + np.pi / 2 * rng.integers(0, 4, n.size) + np.pi / 4
    z = 220 * np.exp(1j * phase) + rng.normal(0, 4, n.size) + 1j * rng.normal(0, 4, n.size)
    re = np.round(z.real).astype(np.int64).reshape(words, -1)
    im = np.round(z.imag).astype(np.int64).reshape(words, -1)
    return re, im


def ctrl_word(track, preload, avg, smooth=0):
    return track | (preload << 1) | (avg << 8) | (smooth << 12)


@pytest.mark.parametrize("avg", [0, 2])
def test_track_switch_waits_for_a_tracked_window(avg):
    """A load that sets TRACK leaves F alone until the estimate of the first window taken with TRACK set.

    Windows of 1 or 4 words keep estimates of untracked windows in flight at
    the load. The first tracked window ends at the load word plus 2^avg - 1,
    and its estimate reaches F ESTIMATE_TICKS + 1 ticks after that word.
    """
    rng = np.random.default_rng(avg + 7)
    model = foe.FoeModel(P)
    untracked = ctrl_word(0, 1, avg)
    tracked = ctrl_word(1, 0, avg)
    preload = 1000
    model.reset(untracked, preload)
    re, im = offset_words(rng, 80, 9000)
    load_tick = 40
    freqs = []
    estimates = []
    for tick in range(80):
        loading = tick == load_tick
        epoch = 1 if tick >= load_tick else 0
        cfg = (tracked, 0) if tick >= load_tick else (untracked, preload)
        model.step(1, int(loading or tick == 0), epoch, (re[tick], im[tick]), (re[tick], im[tick]), *cfg)
        estimates.append(model.status()[0])
        freqs.append(model.status()[1])
    first_tracked_end = load_tick + (1 << avg) - 1
    lands = first_tracked_end + foe.FREQ_TICKS
    in_flight = {e for e in estimates[load_tick : load_tick + foe.ESTIMATE_TICKS] if e >> 31}
    assert len(in_flight) > 1, "no estimate of an untracked window was written after the load"
    assert all(f == preload for f in freqs[:lands]), freqs[: lands + 1]
    # with SMOOTH 0 F takes the estimate written one tick earlier
    assert freqs[lands] == estimates[lands - 1] & 0xF_FFFF != preload, (freqs[lands], estimates[lands - 1])
