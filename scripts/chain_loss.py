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
TAPS = 15
MAX_LAG = 64
ALIGN_SYMBOLS = 2000
CHUNK_WORDS = 250
FLOAT_CMA_STEP = 1e-3


def fitted(seen, sent):
    """SNR in dB of seen against gain times sent, and the bit errors of seen over that gain, the gain fitted by least squares."""
    gain = np.vdot(sent, seen) / np.vdot(sent, sent)
    error = seen - gain * sent
    snr_db = 10.0 * np.log10(abs(gain) ** 2 * np.mean(np.abs(sent) ** 2) / np.mean(np.abs(error) ** 2))
    turned = seen / gain
    errors = np.count_nonzero((turned.real < 0) != (sent.real < 0)) + np.count_nonzero((turned.imag < 0) != (sent.imag < 0))
    return snr_db, int(errors), 2 * sent.size


def symbol_lag(values, sent, first):
    """Lag from values[i] to sent[i + lag] with the strongest correlation, so the latency need not be known."""
    probe = np.arange(first, first + ALIGN_SYMBOLS)
    lags = np.arange(-MAX_LAG, MAX_LAG + 1)
    strength = [abs(np.vdot(sent[np.clip(probe + lag, 0, len(sent) - 1)], values[probe])) for lag in lags]
    return int(lags[int(np.argmax(strength))])


def symbol_stage(values, sent, first, stop=None):
    index = np.arange(first, len(values) if stop is None else stop)
    source = index + symbol_lag(values, sent, first)
    keep = (source >= 0) & (source < len(sent))
    return fitted(values[index[keep]], sent[source[keep]])


def sample_stage(samples, sent, first_symbol, matched=True):
    """The stage at the better sample phase, after the floating-point matched filter unless it carries one; also the sample of each symbol."""
    filtered = np.asarray(samples, dtype=complex)
    if matched:
        filtered = floatchain.matched_filter(filtered[None, :])[0]
    best = None
    for phase in range(2):
        lag = symbol_lag(filtered[phase::2], sent, first_symbol)
        result = symbol_stage(filtered[phase::2], sent, first_symbol)
        if best is None or result[0] > best[0][0]:
            best = (result, phase - 2 * lag)
    return best


def least_squares_bound(samples, sent, first_symbol, offset):
    """The best 15-tap T/2 filter for the known symbols, as an upper bound of the equalizer."""
    samples = np.asarray(samples, dtype=complex)
    symbols = np.arange(first_symbol, len(sent))
    centre = 2 * symbols + offset
    symbols = symbols[(centre - TAPS // 2 >= 0) & (centre + TAPS // 2 < len(samples))]
    centre = 2 * symbols + offset
    window = samples[centre[:, None] + np.arange(-(TAPS // 2), TAPS // 2 + 1)[None, :]]
    taps, *_ = np.linalg.lstsq(window, sent[symbols], rcond=None)
    return fitted(window @ taps, sent[symbols])


def float_equalizer(adc, sent, first, offset):
    """The floating-point equalizer of the float chain, CMA over every symbol from the centre spike after the matched CD response."""
    pols = floatchain.frontend(channel.adc_to_lanes(adc))
    pols = floatchain.cd_compensate(pols, N, N - 10 * P, cd_ps_nm=0.0, matched=True)
    pols = np.roll(pols / np.sqrt(np.mean(np.abs(pols) ** 2)), -offset, axis=1)
    outputs = floatchain.Equalizer().adapt(pols, "cma", FLOAT_CMA_STEP)
    return [symbol_stage(outputs[pol], sent[pol], first) for pol in range(2)]


def lanes_of(adc, pol):
    lanes = channel.adc_to_lanes(adc).astype(float)
    return lanes[2 * pol] + 1j * lanes[2 * pol + 1]


def stream(words, pol):
    return np.concatenate([np.asarray(word[pol][0]) + 1j * np.asarray(word[pol][1]) for word in words])


def frequency_words(result):
    """Every new value of FOE_FREQ, signed, in 2^-20 turn per symbol."""
    values = []
    for _, status in result.status:
        value = status["FOE_FREQ"] - (1 << 20) * (status["FOE_FREQ"] >> 19)
        if not values or value != values[-1]:
            values.append(value)
    return values


def measure(esn0_db, words, seed, settled, track, smooth):
    out = bench.pure_awgn(esn0_db, words, seed)
    registers = bench.chain_registers()
    if not track:
        registers[bench.DD_BLOCK]["FOE_CTRL"] &= ~1
    if smooth is not None:
        registers[bench.DD_BLOCK]["FOE_CTRL"] = registers[bench.DD_BLOCK]["FOE_CTRL"] & ~0xF000 | smooth << 12
    front = DscModel(P, N).run(out.adc, registers)
    result = eqchain.ChainModel(P, N).run(out.adc, registers, (), trace=True)
    first = settled * SYMS
    chunk = CHUNK_WORDS * SYMS
    stages = {}
    trajectory = []
    adc_results = [sample_stage(lanes_of(out.adc, pol), out.symbols[pol], first) for pol in range(2)]
    float_results = float_equalizer(out.adc, out.symbols, first, adc_results[0][1])
    for pol in range(2):
        sent = out.symbols[pol]
        cd = (front.cd_x, front.cd_y)[pol].reshape(-1)
        cd_result, offset = sample_stage(cd, sent, first, matched=False)
        equalized = stream([record.eq[1] for record in result.trace], pol)
        found = {
            "ADC": adc_results[pol][0],
            "front end": sample_stage((front.fe_x, front.fe_y)[pol].reshape(-1), sent, first)[0],
            "CD": cd_result,
            "15-tap bound": least_squares_bound(cd, sent, first, offset),
            "float CMA": float_results[pol],
            "equalizer": symbol_stage(equalized, sent, first),
            "carrier recovery": symbol_stage(stream([record.symbols for record in result.trace], pol), sent, first),
        }
        for name, value in found.items():
            stages.setdefault(name, []).append(value)
        trajectory.append([symbol_stage(equalized, sent, end - chunk, end)[0] for end in range(chunk, len(equalized) + 1, chunk)])

    errors, trials = 0, 0
    bench.SETTLED_WORD = settled
    for pol in range(2):
        llr = result.llr[:, pol * SYMS : (pol + 1) * SYMS, :2].reshape(-1, 2)
        counted, _, _ = bench.errors_at_best_alignment(llr, out.symbols[pol])
        errors += counted
        trials += 2 * (llr.shape[0] - first)
    slips = sum(1 for _, name in result.events if name == "CPR_SLIP")
    return stages, trajectory, errors, trials, (frequency_words(result), slips)


def main():
    parser = argparse.ArgumentParser(description="Decision SNR after every stage of the chain model, QPSK over pure AWGN")
    parser.add_argument("--esn0", type=float, nargs="+", default=[bench.ESN0_DB])
    parser.add_argument("--seed", type=int, nargs="+", default=[11])
    parser.add_argument("--words", type=int, default=bench.WORDS)
    parser.add_argument("--settled", type=int, default=bench.SETTLED_WORD, help="first word counted")
    parser.add_argument("--no-track", action="store_true", help="leave FOE_CTRL.TRACK clear after the DD commit")
    parser.add_argument("--smooth", type=int, choices=range(16), help="FOE_CTRL.SMOOTH after the DD commit")
    args = parser.parse_args()
    if args.settled >= args.words - CHUNK_WORDS:
        parser.error("the settled word leaves no words to count")

    for seed in args.seed:
        for esn0_db in args.esn0:
            stages, trajectory, errors, trials, (frequencies, slips) = measure(
                esn0_db, args.words, seed, args.settled, not args.no_track, args.smooth
            )
            theory = float(floatchain.ber_qpsk(esn0_db))
            smooth = "" if args.smooth is None else f", SMOOTH {args.smooth}"
            print(f"Es/N0 {esn0_db:.2f} dB, seed {seed}, words {args.settled} to {args.words}{smooth}")
            print(f"  {'stage':18s} {'X (dB)':>8s} {'Y (dB)':>8s} {'BER/theory':>11s}")
            for name, (x, y) in stages.items():
                ratio = (x[1] + y[1]) / (x[2] + y[2]) / theory
                print(f"  {name:18s} {x[0]:8.2f} {y[0]:8.2f} {ratio:11.2f}")
            low, high = floatchain.binomial_interval(errors, trials)
            print(
                f"  {'LLR signs':18s} {'':8s} {'':8s} {errors / trials / theory:11.2f}"
                f"  ({errors} errors in {trials} bits, 99 % interval {low / theory:.2f} to {high / theory:.2f} of theory)"
            )
            for pol, name in enumerate("XY"):
                steps = " ".join(f"{value:.2f}" for value in trajectory[pol])
                print(f"  equalizer {name} per {CHUNK_WORDS} words: {steps}")
            print(f"  FOE_FREQ values: {frequencies}, CPR_SLIP events: {slips}")


if __name__ == "__main__":
    main()
