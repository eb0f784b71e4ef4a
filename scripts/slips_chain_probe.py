#!/usr/bin/env python3
import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import targets_16qam  # noqa: E402
import targets_slips  # noqa: E402
import targets_slips_chain as slips_chain  # noqa: E402
from dsc_model import channel, cpr, eqchain, floatchain, foe  # noqa: E402

P, N = slips_chain.SIZES["full"]
SYMS = P // 2
NG = cpr.groups_per_word(P)
SEGMENT_GROUPS = 64
FLOAT_PIECE = 60000
FLOAT_MARGIN = 64


def record_words():
    counted = math.ceil(1e7 / 2 / SYMS / 4)
    margin = 2 * slips_chain.MAX_LAG // SYMS + 2
    return slips_chain.SETTLED_WORDS["16qam"] + counted + margin + eqchain.Timing(P, N).llr_tick + 1


def run_chain(seed, esn0_db, stop):
    """Carrier input words, gains and transmitted symbols of one record of make targets-slips-chain."""
    cd = targets_16qam.reference_cd(P, N)
    config = channel.reference_channel("16qam", esn0_db=esn0_db, cd_ps_nm=cd)
    out = channel.generate(config, record_words(), P, seed=seed)
    timing = eqchain.Timing(P, N)
    adc = out.adc if stop is None else out.adc[: stop + timing.llr_tick + 1]
    sent, bits = out.symbols, out.bits
    del out

    taken = []
    step = cpr.CprModel.step

    def recording(model, valid, first, epoch, x, y, nco, freq, ctrl, demap_ctrl=0, demap_level=0x40):
        if valid:
            taken.append((np.array(x), np.array(y), [gain.gain for gain in model.gains], demap_level))
        return step(model, valid, first, epoch, x, y, nco, freq, ctrl, demap_ctrl, demap_level)

    cpr.CprModel.step = recording
    try:
        registers = slips_chain.registers("16qam", N, cd, cpr.VV_WINDOW_RESET)
        result = eqchain.ChainModel(P, N).run(adc, registers, ())
    finally:
        cpr.CprModel.step = step
    return result, taken, sent, bits


def scaled_input(taken, pol):
    """Carrier input of one polarization after the 16QAM gain, as the phase search takes it."""
    re = np.concatenate([t[pol][0] for t in taken])
    im = np.concatenate([t[pol][1] for t in taken])
    gain = np.repeat([t[2][pol] for t in taken], SYMS)
    return (np.clip((re * gain + 512) >> 10, -511, 511), np.clip((im * gain + 512) >> 10, -511, 511))


def reference(z, sent, source, lag):
    """Transmitted symbol of every input symbol and the data-aided phase of every group (1/4096 turn)."""
    index = np.arange(z.size) - lag
    inside = (index >= 0) & (index < sent.shape[1])
    s = np.where(inside, sent[source, np.clip(index, 0, sent.shape[1] - 1)], 0)
    kernel = np.ones(2 * cpr.BPS_HALF + 1)
    window = np.convolve((z * np.conj(s)).reshape(-1, cpr.GROUP).sum(axis=1), kernel, mode="same")
    power = np.convolve((np.abs(s) ** 2).reshape(-1, cpr.GROUP).sum(axis=1), kernel, mode="same")
    gain = np.repeat(window / np.maximum(power, 1e-9), cpr.GROUP)
    error = np.abs(z - gain * s) ** 2
    signal = np.abs(gain * s) ** 2
    return s, np.unwrap(np.angle(window)) * 4096 / (2 * np.pi), signal, error


def search(re, im, level, half):
    """Unwrapped BPS estimate of the model with a window of 2·half + 1 groups."""
    kept = cpr.BPS_HALF
    cpr.BPS_HALF = half
    targets_slips.MARGIN = 2 * half
    try:
        theta = targets_slips.bps_theta(re, im, level)
    finally:
        cpr.BPS_HALF = kept
        targets_slips.MARGIN = 2 * kept
    return theta, targets_slips.unwrapped(theta)


def quarter_changes(offset, first_group):
    """Groups at which the estimate changes its quarter turn against the data-aided phase."""
    quarter = np.round(offset / 1024).astype(np.int64)[first_group:]
    return np.nonzero(np.diff(quarter))[0] + first_group + 1


def bit_errors(re, im, phi, truth, s, level, first):
    r = ((phi % (1 << cpr.PHI_W) + 2) >> 2) % 1024
    out_re, out_im = foe.rotate(re[: r.size * cpr.GROUP], im[: r.size * cpr.GROUP], np.repeat(r, cpr.GROUP))
    turn = np.repeat(np.round((phi - truth) / 1024).astype(np.int64) % 4, cpr.GROUP)
    points = (out_re + 1j * out_im) * 1j**turn / (level * math.sqrt(10.0))
    decided = channel.hard_decision(points, "16qam")[first:]
    return int(np.count_nonzero(decided != channel.hard_decision(s[first : first + decided.shape[0]], "16qam"))), decided.size


def float_slips(z, truth, level, length, first):
    """Slips of floatchain.blind_phase_search over ``length`` symbols, counted over segments of 256 symbols.

    The search runs in pieces to bound its memory, and a slip within the
    margin of a piece boundary is lost to the unwrapping across it, so the
    default span before a slip fits one piece.
    """
    z = z / (level * math.sqrt(10.0))
    pieces = []
    for begin in range(first, z.size, FLOAT_PIECE):
        low, high = max(0, begin - FLOAT_MARGIN), min(z.size, begin + FLOAT_PIECE + FLOAT_MARGIN)
        piece = floatchain.blind_phase_search(z[None, low:high], window=length)[0]
        pieces.append(piece[begin - low : begin - low + min(FLOAT_PIECE, z.size - begin)])
    estimate = floatchain.unwrap_quarter(np.concatenate(pieces)[None, :])[0]
    offset = estimate - np.repeat(truth, cpr.GROUP)[first:] * 2 * np.pi / 4096
    quarter = np.round(offset / (np.pi / 2))
    segments = quarter.size // 256
    median = np.median(quarter[: segments * 256].reshape(segments, 256), axis=1)
    return [int(first // SYMS + (k + 1) * 256 // SYMS) for k in np.nonzero(np.diff(median))[0]]


def main():
    parser = argparse.ArgumentParser(
        description="One 16QAM record of make targets-slips-chain: where the phase search slips and what it saw")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--stop", type=int, help="LLR words to run, the whole record if not given")
    parser.add_argument("--halves", type=int, nargs="+", default=[4, 5, 6, 8],
                        help="BPS half-windows to replay on the captured carrier input")
    parser.add_argument("--float-windows", type=int, nargs="*", default=[28, 36, 52],
                        help="windows in symbols of the floating-point search on the same input")
    parser.add_argument("--float-words", type=int, default=600, help="words before each slip searched in floating point")
    parser.add_argument("--first", type=int, default=slips_chain.SETTLED_WORDS["16qam"], help="first counted word")
    parser.add_argument("--out", default="build/slips_chain_probe.json")
    args = parser.parse_args()

    began = time.time()
    esn0_db = slips_chain.threshold_db("16qam", "full") + 1.0
    result, taken, sent, bits = run_chain(args.seed, esn0_db, args.stop)
    level = int(taken[0][3])
    first = args.first
    words = len(taken)
    print(f"seed {args.seed}: {words} carrier input words at {esn0_db:.2f} dB, {time.time() - began:.0f} s", flush=True)

    coin = np.random.default_rng(args.seed).integers(0, 2, result.llr.shape)
    decided = np.where(result.llr == 0, coin, (result.llr < 0).astype(np.int64)).astype(np.uint8)
    summary = {"seed": args.seed, "esn0_db": esn0_db, "words": words, "polarizations": []}
    for pol in range(2):
        own = decided[:, pol * SYMS:(pol + 1) * SYMS, :4].reshape(-1, 4)
        source, lag = slips_chain.alignment(own, bits, "16qam")
        re, im = scaled_input(taken, pol)
        z = re + 1j * im
        s, truth, signal, error = reference(z, sent, source, lag)
        counted = slice(first * SYMS, words * SYMS)
        snr = 10 * math.log10(signal[counted].mean() / error[counted].mean())
        word_snr = signal.reshape(words, SYMS).sum(axis=1) / error.reshape(words, SYMS).sum(axis=1)
        row = {"source": int(source), "lag": int(lag), "snr_db": round(snr, 2), "halves": {}, "slips": []}
        print(f"  pol {pol}: SNR at the carrier input {snr:.2f} dB from word {first}", flush=True)
        shipped = None
        for half in args.halves:
            theta, phi = search(re, im, level, half)
            changes = quarter_changes(phi - truth, first * NG)
            errors, count = bit_errors(re, im, phi, truth, s, level, first * SYMS)
            row["halves"][half] = {"slips": [int(n // NG) for n in changes], "ber": errors / count, "bits": count}
            print(f"    {2 * half + 1} groups: slips at words {[int(n // NG) for n in changes]},"
                  f" BER {errors / count:.4e} of {count} bits", flush=True)
            if half == cpr.BPS_HALF:
                shipped = theta, phi, changes
        if shipped is None:
            continue
        theta, phi, changes = shipped
        estimate_error = (theta - truth + 512) % 1024 - 512
        for n in changes:
            word = int(n // NG)
            around = slice(n - 2, n + 3)
            span = slice((n - 50) * cpr.GROUP, (n + 50) * cpr.GROUP)
            coarse = targets_slips.window(cpr.coarse_metrics(re[span], im[span], level), cpr.BPS_HALF)[48:53]
            best = np.sort(coarse, axis=1)
            event = {
                "word": word, "group": int(n % NG),
                "theta": theta[around].tolist(),
                "error": np.round(estimate_error[around]).astype(int).tolist(),
                "winner": np.argmin(coarse, axis=1).tolist(),
                "metric_best": best[:, 0].tolist(), "metric_second": best[:, 1].tolist(),
                "word_snr_db": round(10 * math.log10(word_snr[word]), 2),
                "snr_1000_db": round(10 * math.log10(signal[(word - 1000) * SYMS:word * SYMS].mean()
                                                     / error[(word - 1000) * SYMS:word * SYMS].mean()), 2),
                "gain": [t[2][pol] for t in taken[word - 2:word + 2]],
                "float": {},
            }
            start = max(first, word - args.float_words) * SYMS
            for length in args.float_windows:
                event["float"][length] = float_slips(z[: (word + 50) * SYMS], truth[: (word + 50) * NG], level,
                                                     length, start)
            row["slips"].append(event)
            print(f"    slip at word {word} group {n % NG}: {event}", flush=True)
        summary["polarizations"].append(row)

    summary["seconds"] = round(time.time() - began)
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(summary, indent=1))
    print(f"run time {summary['seconds']} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
