"""Checks of the closed-loop acquisition model against the chain model and the sequencer rules."""

import numpy as np
import pytest

from dsc_model import channel as ch
from dsc_model.acq import AcqModel
from dsc_model.chain import reset_values
from dsc_model.eqchain import ChainModel
from dsc_model.regs import overlay
from dsc_model.seq import CARRIER, CD_SET, CMA, COARSE, CTRL_CD_PROV, CTRL_ENABLE, DD, IDLE, TRACK, SeqInputs, SeqModel

P, N = 16, 256
CD = 5_300.0


def adc_words(words, seed=3, **changes):
    config = ch.reference_channel("qpsk", esn0_db=14.0, cd_ps_nm=CD, **changes)
    return ch.generate(config, words, P, seed=seed).adc


def test_disabled_sequencer_gives_the_chain_model():
    """With SEQ_CTRL clear the sequencer owns nothing, so every LLR word equals ChainModel's."""
    regs = reset_values(N)
    regs.update({"CD_VALUE": int(CD), "FE_GAIN_X": 0x2000, "FE_GAIN_Y": 0x2000})
    adc = adc_words(400)
    chain = ChainModel(P, N).run(adc, {0: regs})
    acq = AcqModel(P, N, regs).run(adc, len(adc), stop_at_track=False, keep=True)
    assert len(acq.llr) == len(chain.llr) == 400 - 127
    for index, mode, llr in acq.llr:
        assert mode == chain.mode[index]
        assert np.array_equal(llr, chain.llr[index]), index
    assert acq.states == [(0, 0)]


def test_llrs_zero_until_track():
    """With the sequencer enabled in the committed set the scale is zero from block 0 until TRACK."""
    regs = reset_values(N)
    regs.update({"CD_VALUE": int(CD), "SEQ_CTRL": CTRL_ENABLE | CTRL_CD_PROV, "SEQ_CD": int(CD),
                 "FE_GAIN_X": 0x2000, "FE_GAIN_Y": 0x2000})
    adc = adc_words(1100)
    acq = AcqModel(P, N, regs).run(adc, len(adc), stop_at_track=False, keep=True)
    assert all(state != TRACK for _, state in acq.states)
    first_commit = [block for _, name, block in acq.events if name == "COMMIT"][0]
    assert first_commit == 2
    assert acq.llr and all(not np.any(llr) for _, _, llr in acq.llr)
    # the provisioned path, still waiting for the clock
    assert [state for _, state in acq.states][:4] == [0, 1, 2, 4], acq.states


def test_firmware_commit_of_an_owned_field_is_deferred():
    """A firmware commit during acquisition applies its other fields and leaves the owned CD in force."""
    regs = reset_values(N)
    regs.update({"CD_VALUE": 0, "SEQ_CTRL": CTRL_ENABLE | CTRL_CD_PROV, "SEQ_CD": int(CD),
                 "FE_GAIN_X": 0x2000, "FE_GAIN_Y": 0x2000})
    # the coarse window of 64 blocks ends near word 700, and CD_SET owns the CD from then on
    adc = adc_words(1100)
    changes = {"CD_VALUE": 1234, "EQ_STEP": 0x0302}
    acq = AcqModel(P, N, regs).run(adc, len(adc), stop_at_track=False, firmware=[(800, changes)])
    block = [b for _, name, b in acq.events if name == "FIRMWARE"][0]
    view = acq.configs[block]
    assert view["EQ_STEP"] == 0x0302
    assert view["CD_VALUE"] == int(CD), "the owned CD must stay in force"
    assert 10 * block - 6 >= 800


def test_lean_record_gives_the_same_codes():
    """The lanes-only record that the ADC clock uses holds exactly the codes of the full record."""
    configs = [
        ch.reference_channel("16qam", esn0_db=20.0, cd_ps_nm=CD),
        ch.ChannelConfig(esn0_db=20.0, guard_symbols=64, skew_samples=(0.1, 0.0, -0.2, 0.3), iq_gain=(1.1, 0.9),
                         dc_offset_lsb=(1.0, -2.0, 0.0, 3.0), quantize=False),
    ]
    for config in configs:
        full = ch.generate(config, 300, P, seed=5)
        lean = ch.generate(config, 300, P, seed=5, lanes_only=True)
        assert np.array_equal(full.adc, lean.adc)
        assert full.sampling_phase == lean.sampling_phase


def test_long_transform_matches_numpy(monkeypatch):
    """Past LONG_FFT the four-step transform agrees with numpy.fft to rounding, and no ADC word changes."""
    rng = np.random.default_rng(2)
    x = rng.standard_normal(64 * 1009) + 1j * rng.standard_normal(64 * 1009)
    monkeypatch.setattr(ch, "LONG_FFT", 1 << 12)
    for inverse, reference in ((False, np.fft.fft(x)), (True, np.fft.ifft(x))):
        result = ch._transform(x.copy(), inverse=inverse)
        assert np.max(np.abs(result - reference)) < 1e-12 * np.max(np.abs(reference))
    config = ch.reference_channel("qpsk", esn0_db=14.0, cd_ps_nm=CD)
    long_words = ch.AdcClock(config, 400, P, seed=4)
    monkeypatch.setattr(ch, "LONG_FFT", 1 << 23)
    plain_words = ch.AdcClock(config, 400, P, seed=4)
    assert not np.array_equal(long_words.codes, plain_words.codes), "the long path must have been taken"
    assert np.max(np.abs(long_words.codes - plain_words.codes)) < 1e-9
    for w in range(400):
        assert np.array_equal(long_words.word(w), plain_words.word(w)), w


def owned_eq_ctrl(demap_ctrl, firmware_eq_ctrl):
    """States and the EQ_CTRL that the units see, tick by tick, through acquisition and a disable."""
    seq = SeqModel(P, N)
    committed = reset_values(N)
    committed["EQ_CTRL"] = firmware_eq_ctrl
    cfg = dict(ctrl=CTRL_ENABLE | CTRL_CD_PROV, cd=1000, dwell=0x0002_0002, lock=0x0001_6000,
               lol=0x0002_8000, demap_ctrl=demap_ctrl)
    seen = []
    for tick in range(400):
        if tick == 300:
            cfg["ctrl"] = 0
        inputs = SeqInputs(tone=5, timing_lock=1, mon=(0x100, 0x100, 0, 0x40_0040))
        out = seq.tick(cfg, inputs)
        view = overlay(committed, out.own_words, out.own_value)
        seen.append((seq.state, view["EQ_CTRL"]))
    return seen


def test_sequencer_owns_grid_decisions_in_16qam():
    """QAM_DD is the sequencer's from DD on in 16QAM, clear in QPSK and in earlier states, firmware's in IDLE."""
    for demap_ctrl, firmware in ((1, 0x1), (1, 0x5), (0, 0x5), (0, 0x1)):
        seen = owned_eq_ctrl(demap_ctrl, firmware)
        states = {state for state, _ in seen}
        assert {CMA, DD, CARRIER, TRACK, IDLE} <= states, states
        for state, eq_ctrl in seen:
            if state == IDLE:
                assert eq_ctrl == firmware
            elif state in (DD, CARRIER, TRACK):
                assert eq_ctrl == (0x7 if demap_ctrl else 0x2), (state, eq_ctrl)
            elif state == CMA:
                assert eq_ctrl == 0x1
            else:
                assert eq_ctrl == 0x0


# coarse offset from δ = 0 at the edge of the capture range

COARSE_ESN0_DB = 20.0


def coarse_estimate(p, n, offset_hz, seed):
    """CD_DELTA that the sequencer commits when it leaves COARSE, from a reset with δ = 0."""
    cd = 25_000.0 if n == 2048 else CD
    regs = reset_values(n)
    regs.update({"CD_VALUE": 0, "SEQ_CTRL": CTRL_ENABLE | CTRL_CD_PROV, "SEQ_CD": int(cd)})
    assert regs["CD_DELTA"] == 0
    window = 1 << ((regs["TONE_CTRL"] >> 16) & 0xF)
    words = 10 * (window + 12)
    config = ch.reference_channel("qpsk", esn0_db=COARSE_ESN0_DB, cd_ps_nm=cd, freq_offset_hz=offset_hz)
    adc = ch.generate(config, words, p, seed=seed).adc
    acq = AcqModel(p, n, regs).run(adc, words, stop_at_track=False)
    left = [(word, state) for word, state in acq.states if word > 0 and state != COARSE]
    assert left and left[0][1] == CD_SET, f"COARSE not left for CD_SET within {words} words: {acq.states}"
    deltas = [r["CD_DELTA"] for _, r in sorted(acq.configs.items()) if r["CD_DELTA"]]
    assert len(deltas) == 1, deltas
    return deltas[0] - 4096 if deltas[0] >> 11 else deltas[0]


# the full-size window of 256 blocks takes minutes of model time, so those cases run in make test-slow
def coarse_params():
    return [pytest.param(p, n, offset, seed, marks=[pytest.mark.slow] if n == 2048 else [],
                         id=f"{p}_{n}_{offset / 1e9:+.0f}GHz_seed{seed}")
            for p, n in ((16, 256), (160, 2048)) for offset in (3e9, -3e9) for seed in (1, 2)]


@pytest.mark.parametrize("p, n, offset, seed", coarse_params())
def test_coarse_offset_within_one_bin_at_capture_edge(p, n, offset, seed):
    """The estimate is taken before the matched filter, so it is not pulled back towards δ = 0."""
    true_bins = offset * n / 64e9
    estimate = coarse_estimate(p, n, offset, seed)
    print(f"{p}/{n} {offset / 1e9:+.0f} GHz seed {seed}: δ {estimate} bins, offset {true_bins:.2f}")
    assert abs(estimate - true_bins) <= 1.0, (estimate, true_bins)
