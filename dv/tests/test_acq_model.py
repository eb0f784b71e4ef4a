"""Checks of the closed-loop acquisition model against the chain model and the sequencer rules."""

import numpy as np

from dsc_model import channel as ch
from dsc_model.acq import AcqModel
from dsc_model.chain import reset_values
from dsc_model.eqchain import ChainModel
from dsc_model.seq import CTRL_CD_PROV, CTRL_ENABLE, TRACK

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
    assert len(acq.llr) == len(chain.llr) == 400 - 117
    for index, mode, llr in acq.llr:
        assert mode == chain.mode[index]
        assert np.array_equal(llr, chain.llr[index]), index
    assert acq.states == [(0, 0)]


def test_llrs_zero_until_track():
    """With the sequencer enabled the owned scale is zero until TRACK, so every LLR word is zero
    from the block of the first owned commit on. The blocks before it carry the firmware's scale."""
    regs = reset_values(N)
    regs.update({"CD_VALUE": int(CD), "SEQ_CTRL": CTRL_ENABLE | CTRL_CD_PROV, "SEQ_CD": int(CD),
                 "FE_GAIN_X": 0x2000, "FE_GAIN_Y": 0x2000})
    adc = adc_words(600)
    acq = AcqModel(P, N, regs).run(adc, len(adc), stop_at_track=False, keep=True)
    assert all(state != TRACK for _, state in acq.states)
    first_commit = [block for _, name, block in acq.events if name == "COMMIT"][0]
    assert first_commit == 2
    assert acq.llr and all(not np.any(llr) for index, _, llr in acq.llr if index >= 10 * first_commit)
    # the committed CD value is the provisioned one from CD_SET on
    assert [state for _, state in acq.states][:4] == [0, 1, 2, 4], acq.states
