import json
import os

import cocotb
import numpy as np

from dsc_model import demap as demap_unit
from dsc_model import floatchain
from dsc_tb.env import GapPattern
from tb_top_llr import P, SEED, TopLlr
from test_ber_chain import (
    DD_BLOCK,
    DECISION,
    ESN0_DB,
    PROVISION,
    SEEDS,
    SETTLED_WORD,
    WORDS,
    errors_at_best_alignment,
    pure_awgn,
)

SYMS = P // 2


@cocotb.test(timeout_time=WORDS * 40 * 2.5 / 1000, timeout_unit="us")
async def qpsk_awgn_ber(dut):
    """QPSK over pure AWGN at the LLR port, exact against the chain model; the bit errors of the LLR signs are written for the test."""
    out = pure_awgn(ESN0_DB, WORDS, seed=SEEDS[0])
    top = TopLlr(dut, GapPattern("random", seed=SEED, density=0.8))
    await top.start()
    top.add_words(out.adc)
    await top.provision(PROVISION)
    await top.commit_at(DD_BLOCK, DECISION)
    await top.finish()
    top.compare(dut._log)

    llr = np.array([demap_unit.unpack_llrs(data, P) for _, data in top.llr.words[-top.compared :]])
    errors, trials = 0, 0
    for pol in range(2):
        bits = llr[:, pol * SYMS : (pol + 1) * SYMS, :2].reshape(-1, 2)
        counted, lag, quarter = errors_at_best_alignment(bits, out.symbols[pol])
        dut._log.info("polarization %d: %d errors at lag %d, rotation %d quarter turns", pol, counted, lag, quarter)
        errors += counted
        trials += 2 * (bits.shape[0] - SETTLED_WORD * SYMS)
    low, high = floatchain.binomial_interval(errors, trials)
    dut._log.info("%d errors in %d bits, interval %.3e to %.3e", errors, trials, low, high)
    assert errors < trials / 10, f"{errors} errors in {trials} bits, the chain did not converge"
    with open(os.environ["DSC_BER_FILE"], "w") as handle:
        json.dump({"errors": errors, "trials": trials}, handle)
