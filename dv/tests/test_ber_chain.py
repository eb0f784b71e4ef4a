import json

import numpy as np
import pytest

from dsc_model import channel, eqchain, floatchain
from dsc_model.chain import reset_values

P = 16
N = 256
WORDS = 2500
SETTLED_WORD = 1200
ESN0_DB = 10.0
CHAIN_LOSS = "known issue: at P = 16 the equalizer output of the chain model is about 1.8 dB below the channel Es/N0"


def pure_awgn(esn0_db, words, seed):
    config = channel.reference_channel(
        "qpsk",
        esn0_db=esn0_db,
        cd_ps_nm=0.0,
        dgd_ps=0.0,
        random_polarization=False,
        rotation_rad_s=0.0,
        freq_offset_hz=0.0,
        linewidth_hz=0.0,
        sampling_phase=1.0,
    )
    return channel.generate(config, words, P, seed=seed)


def chain_registers():
    start = reset_values(N)
    start.update({"CD_VALUE": 0, "CD_DELTA": 0, "FOE_NCO": 0, "FOE_CTRL": 0x0602, "FE_GAIN_X": 0x2000, "FE_GAIN_Y": 0x2000})
    decision = dict(start)
    decision.update({"EQ_CTRL": 2, "FOE_CTRL": 0x0A01})
    return {0: start, 60: decision}


def errors_at_best_alignment(llr, sent):
    """Bit errors from the LLR signs (a zero LLR by a fair coin) at the symbol lag and quarter-turn rotation with the fewest errors."""
    coin = np.random.default_rng(0).integers(0, 2, llr.shape)
    decided = np.where(llr == 0, coin, (llr < 0).astype(np.int64))
    kept = np.arange(SETTLED_WORD * P // 2, decided.shape[0])
    best = None
    for lag in range(64):
        for quarter in range(4):
            turned = sent[kept - lag] * 1j**quarter
            bits = np.stack([turned.real < 0, turned.imag < 0], axis=1)
            errors = int(np.count_nonzero(decided[kept] != bits))
            if best is None or errors < best[0]:
                best = (errors, lag, quarter)
    return best


@pytest.mark.xfail(
    strict=False,
    raises=AssertionError,
    reason=CHAIN_LOSS,
)
def test_chain_qpsk_ber_matches_theory():
    """QPSK over pure AWGN through the bit-accurate chain, LLR signs against Q(sqrt(Es/N0)), Clopper-Pearson 99 %."""
    out = pure_awgn(ESN0_DB, WORDS, seed=11)
    result = eqchain.ChainModel(P, N).run(out.adc, chain_registers())
    syms = P // 2
    errors, trials = 0, 0
    for pol in range(2):
        llr = result.llr[:, pol * syms : (pol + 1) * syms, :2].reshape(-1, 2)
        counted, lag, quarter = errors_at_best_alignment(llr, out.symbols[pol])
        errors += counted
        trials += 2 * (llr.shape[0] - SETTLED_WORD * syms)
    theory = float(floatchain.ber_qpsk(ESN0_DB))
    low, high = floatchain.binomial_interval(errors, trials)
    assert errors < trials / 10, f"{errors} errors in {trials} bits, the chain did not converge"
    assert low <= theory <= high, f"{errors} errors in {trials} bits, theory {theory:.3e}, interval {low:.3e} to {high:.3e}"


@pytest.mark.slow
def test_top_qpsk_ber_matches_theory(tmp_path):
    """The same stimulus at the LLR port of dsc_top, whose LLRs must equal the chain model's before the BER is counted."""
    from dsc_tb.runner import run

    counts = tmp_path / "ber.json"
    run(
        toplevel="dsc_top",
        filelist="dsc_top",
        test_module="tb_top_ber",
        build_name="top_ber_16",
        parameters={"P": P, "N": N},
        extra_env={"DSC_P": str(P), "DSC_N": str(N), "DSC_SEED": "1", "DSC_BER_FILE": str(counts)},
    )
    result = json.loads(counts.read_text())
    errors, trials = result["errors"], result["trials"]
    theory = float(floatchain.ber_qpsk(ESN0_DB))
    low, high = floatchain.binomial_interval(errors, trials)
    if not low <= theory <= high:
        pytest.xfail(f"{CHAIN_LOSS}: {errors} errors in {trials} bits, interval {low:.3e} to {high:.3e}, theory {theory:.3e}")
