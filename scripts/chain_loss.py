#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import test_ber_chain as bench  # noqa: E402
from dsc_model import channel, eqchain, floatchain  # noqa: E402
from dsc_model.chain import DscModel  # noqa: E402

P = bench.P
N = bench.N
SYMS = P // 2
MAX_LAG = 64
CHUNK_WORDS = 250
ALIGN_SYMBOLS = 2000


def fitted_snr_db(seen, sent):
    """SNR of seen against gain times sent, the complex gain fitted by least squares."""
    gain = np.vdot(sent, seen) / np.vdot(sent, sent)
    error = seen - gain * sent
    return 10.0 * np.log10(abs(gain) ** 2 * np.mean(np.abs(sent) ** 2) / np.mean(np.abs(error) ** 2))


def best_symbol_snr(values, sent, first):
    """Fitted SNR of values[first:] at the symbol lag of the strongest correlation, so the latency need not be known."""
    index = np.arange(first, len(values))
    lags = np.arange(-MAX_LAG, MAX_LAG + 1)
    probe = index[:ALIGN_SYMBOLS]
    strength = [abs(np.vdot(sent[np.clip(probe + lag, 0, len(sent) - 1)], values[probe])) for lag in lags]
    source = index + lags[int(np.argmax(strength))]
    keep = (source >= 0) & (source < len(sent))
    return fitted_snr_db(values[index[keep]], sent[source[keep]])


def matched_filter_snr(samples, sent, first):
    """SNR at the symbol instants after the receive matched filter, over both sample phases."""
    filtered = floatchain.matched_filter(np.asarray(samples, dtype=complex)[None, :])[0]
    return max(best_symbol_snr(filtered[phase::2], sent, first // 2) for phase in range(2))


def lanes_of(adc, pol):
    lanes = channel.adc_to_lanes(adc).astype(float)
    return lanes[2 * pol] + 1j * lanes[2 * pol + 1]


def stream(words, pol):
    return np.concatenate([np.asarray(word[pol][0]) + 1j * np.asarray(word[pol][1]) for word in words])


def measure(esn0_db, words, seed, start, settled):
    out = bench.pure_awgn(esn0_db, words, seed)
    registers = bench.chain_registers()
    commands = bench.start_commands() if start == "matched" else []
    front = DscModel(P, N).run(out.adc, registers)
    result = eqchain.ChainModel(P, N).run(out.adc, registers, commands, trace=True)
    first_sample = settled * P
    first_symbol = settled * SYMS
    rows = {name: [] for name in ("ADC", "front end", "CD", "equalizer", "carrier recovery")}
    trajectory = []
    for pol in range(2):
        sent = out.symbols[pol]
        rows["ADC"].append(matched_filter_snr(lanes_of(out.adc, pol), sent, first_sample))
        rows["front end"].append(matched_filter_snr((front.fe_x, front.fe_y)[pol].reshape(-1), sent, first_sample))
        rows["CD"].append(matched_filter_snr((front.cd_x, front.cd_y)[pol].reshape(-1), sent, first_sample))
        equalized = stream([record.eq[1] for record in result.trace], pol)
        rows["equalizer"].append(best_symbol_snr(equalized, sent, first_symbol))
        rows["carrier recovery"].append(best_symbol_snr(stream([record.symbols for record in result.trace], pol), sent, first_symbol))
        chunk = CHUNK_WORDS * SYMS
        trajectory.append([best_symbol_snr(equalized[:end], sent, end - chunk) for end in range(chunk, len(equalized) + 1, chunk)])

    errors, trials = 0, 0
    for pol in range(2):
        llr = result.llr[:, pol * SYMS : (pol + 1) * SYMS, :2].reshape(-1, 2)
        bench.SETTLED_WORD = settled
        counted, _, _ = bench.errors_at_best_alignment(llr, out.symbols[pol])
        errors += counted
        trials += 2 * (llr.shape[0] - settled * SYMS)
    return rows, trajectory, errors, trials


def main():
    parser = argparse.ArgumentParser(description="Decision SNR after every stage of the chain model, QPSK over pure AWGN")
    parser.add_argument("--esn0", type=float, nargs="+", default=[bench.ESN0_DB])
    parser.add_argument("--words", type=int, default=bench.WORDS)
    parser.add_argument("--settled", type=int, default=bench.SETTLED_WORD, help="first word counted")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--start", choices=("spike", "matched"), default="matched", help="equalizer taps at the start")
    args = parser.parse_args()
    if args.settled >= args.words - CHUNK_WORDS:
        parser.error("the settled word leaves no words to count")

    for esn0_db in args.esn0:
        rows, trajectory, errors, trials = measure(esn0_db, args.words, args.seed, args.start, args.settled)
        theory = float(floatchain.ber_qpsk(esn0_db))
        low, high = floatchain.binomial_interval(errors, trials)
        print(f"Es/N0 {esn0_db:.2f} dB, {args.start} start, seed {args.seed}, words {args.settled} to {args.words}")
        print(f"  {'stage':18s} {'X (dB)':>8s} {'Y (dB)':>8s}")
        for name, values in rows.items():
            print(f"  {name:18s} {values[0]:8.2f} {values[1]:8.2f}")
        for pol, name in enumerate("XY"):
            steps = " ".join(f"{value:.2f}" for value in trajectory[pol])
            print(f"  equalizer {name} per {CHUNK_WORDS} words: {steps}")
        print(
            f"  LLR signs: {errors} errors in {trials} bits, {errors / trials:.3e} "
            f"(99 % interval {low:.3e} to {high:.3e}), theory {theory:.3e}, ratio {errors / trials / theory:.2f}"
        )


if __name__ == "__main__":
    main()
