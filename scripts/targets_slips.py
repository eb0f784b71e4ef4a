#!/usr/bin/env python3
import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv"))

from dsc_model import channel, cpr, floatchain, foe, widths  # noqa: E402

SYMBOL_RATE = 32e9
LINEWIDTH_HZ = 2 * 100e3
LEVEL = 57
THRESHOLD = 1.2e-2
SLIP_LIMIT = 1e-7
SEGMENT_GROUPS = 64
CHUNK_GROUPS = 1 << 16
MARGIN = 2 * cpr.BPS_HALF
CHECK_WORDS = 400
FLOAT_POINTS = (13.0, 13.5, 14.0, 14.5)
QPSK_AMPLITUDE = 128.0
FLOAT_SYMBOLS = 100_000


def carrier(rng, count, offset_hz):
    """True carrier phase in radians per symbol: Wiener phase noise and a residual offset."""
    steps = rng.standard_normal(count) * math.sqrt(2.0 * math.pi * LINEWIDTH_HZ / SYMBOL_RATE)
    return np.cumsum(steps) + 2.0 * math.pi * offset_hz / SYMBOL_RATE * np.arange(count)


def received(rng, count, esn0_db, phase):
    """16QAM on the carrier at the CPR input, mean power 10·d² with the noise, rounded to the EQ bus."""
    bits = rng.integers(0, 2, (count, 4)).astype(np.uint8)
    signal = channel.map_bits(bits, "16qam") * np.exp(1j * phase)
    sigma = math.sqrt(1.0 / (2.0 * 10.0 ** (esn0_db / 10.0)))
    noisy = signal + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    noisy *= LEVEL * math.sqrt(10.0) / math.sqrt(1.0 + 10.0 ** (-esn0_db / 10.0))
    re = np.clip(np.round(noisy.real), -511, 511).astype(np.int64)
    im = np.clip(np.round(noisy.imag), -511, 511).astype(np.int64)
    return bits, re, im


def received_qpsk(rng, count, esn0_db, phase):
    """QPSK on the carrier at the CPR input, components of QPSK_AMPLITUDE, rounded to the EQ bus."""
    bits = rng.integers(0, 2, (count, 2)).astype(np.uint8)
    signal = ((1 - 2.0 * bits[:, 0]) + 1j * (1 - 2.0 * bits[:, 1])) * np.exp(1j * phase)
    sigma = math.sqrt(1.0 / 10.0 ** (esn0_db / 10.0))
    noisy = QPSK_AMPLITUDE * (signal + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count)))
    re = np.clip(np.round(noisy.real), -511, 511).astype(np.int64)
    im = np.clip(np.round(noisy.imag), -511, 511).astype(np.int64)
    return bits, re, im


def vv_theta(re, im, half):
    """theta of every group of a continuous run of valid words, as CprModel forms the Viterbi-Viterbi estimate."""
    sum_re, sum_im = cpr.group_sums(re, im)
    return cpr.estimate(-window(sum_re, half), -window(sum_im, half))


def window(values, half):
    kernel = np.ones(2 * half + 1, dtype=np.int64)
    if values.ndim == 1:
        return np.convolve(values, kernel, mode="same")
    return np.stack([np.convolve(column, kernel, mode="same") for column in values.T], axis=1)


def bps_theta(re, im, level):
    """theta of every group of a continuous run of valid words, as CprModel forms it, in chunks."""
    half = cpr.BPS_HALF
    groups = re.size // cpr.GROUP
    theta = np.empty(groups, dtype=np.int64)
    for start in range(0, groups, CHUNK_GROUPS):
        stop = min(start + CHUNK_GROUPS, groups)
        low = max(0, start - MARGIN)
        high = min(groups, stop + MARGIN)
        span = slice(low * cpr.GROUP, high * cpr.GROUP)
        coarse = window(cpr.coarse_metrics(re[span], im[span], level), half)
        # winners are exact from half groups inside the span, or at the ends of the run
        winners = np.argmin(coarse, axis=1)
        fine = cpr.fine_metrics(re[span], im[span], level, winners)
        count = high - low
        shared = np.zeros_like(fine)
        for offset in range(-half, half + 1):
            index = np.arange(count) + offset
            inside = (index >= 0) & (index < count)
            index = np.clip(index, 0, count - 1)
            same = inside & (winners[index] == winners)
            shared += np.where(same[:, None], fine[index], 0)
        keep = slice(start - low, stop - low)
        theta[start:stop] = cpr.bps_estimate(winners[keep], np.argmin(shared[keep], axis=1))
    return theta


def unwrapped(theta):
    """Phi without the modulus, in 1/4096 turn."""
    return theta + 1024 * np.cumsum(cpr.jumps(theta, None))


def self_check(rng, esn0_db, modulation="16qam", code=cpr.VV_WINDOW_RESET):
    """The vectorized estimate must equal CprModel word by word on a run of valid words."""
    P = 160
    syms = P // 2
    count = CHECK_WORDS * syms
    phase = carrier(rng, count, 20e6)
    ctrl = cpr.CTRL_RESET & ~0x300 | code << 8
    if modulation == "qpsk":
        _, re, im = received_qpsk(rng, count, esn0_db, phase)
        phi = unwrapped(vv_theta(re, im, cpr.VV_HALVES[code])) % (1 << cpr.PHI_W)
        fmt = 0
    else:
        _, re, im = received(rng, count, esn0_db, phase)
        phi = unwrapped(bps_theta(re, im, LEVEL)) % (1 << cpr.PHI_W)
        fmt = cpr.FORMAT_16QAM
    model = cpr.CprModel(P, ctrl, fmt, LEVEL)
    zero = np.zeros(syms, dtype=np.int64)
    seen = []
    for tick in range(CHECK_WORDS + model.latency):
        valid = int(tick < CHECK_WORDS)
        span = slice(tick * syms, (tick + 1) * syms)
        x = (re[span], im[span]) if valid else (zero, zero)
        out = model.step(valid, 0, 0, x, x, 0, 0, ctrl, fmt, LEVEL)
        if out.valid:
            seen.append(out.unwrapped[0])
    seen = np.concatenate(seen)
    if seen.size != phi.size or not np.array_equal(seen, phi):
        raise SystemExit("FAIL: the vectorized estimate differs from CprModel")


def slips_against_carrier(phi, phase):
    """Quarter-turn changes of the estimate against the true carrier, one median per segment of groups."""
    centre = phase[cpr.GROUP // 2 :: cpr.GROUP][: phi.size]
    error = phi * (2.0 * math.pi / 4096.0) - centre
    quarter = np.round(error / (math.pi / 2.0)).astype(np.int64)
    segments = quarter.size // SEGMENT_GROUPS
    median = np.median(quarter[: segments * SEGMENT_GROUPS].reshape(segments, SEGMENT_GROUPS), axis=1)
    return int(np.sum(np.abs(np.diff(median)))), int(np.count_nonzero(np.diff(quarter)))


def detector_slips(phi, P, shift):
    """CPR_SLIP count of the model's track on the same estimates, words of P/2 symbols."""
    track = cpr.Polarization(P // 2)
    groups = cpr.groups_per_word(P)
    words = phi.size // groups
    wrapped = phi % (1 << cpr.PHI_W)
    return sum(track.follow(wrapped[w * groups : (w + 1) * groups], shift) for w in range(words))


def bit_errors(bits, re, im, phi, phase_phi, modulation="16qam"):
    """Bit errors after the model's rotation, with the quadrant of the true carrier removed."""
    r = ((phi + 2) >> 2) % 1024
    per_symbol = np.repeat(r, cpr.GROUP)
    count = per_symbol.size
    out_re, out_im = foe.rotate(re[:count], im[:count], per_symbol)
    turn = np.repeat(phase_phi, cpr.GROUP)
    if modulation == "qpsk":
        points = (out_re + 1j * out_im) * 1j**turn
        decided = np.stack([points.real < 0, points.imag < 0], axis=1).astype(np.uint8)
        return int(np.count_nonzero(decided != bits[:count])), decided.size
    points = (out_re + 1j * out_im) * 1j**turn / (LEVEL * math.sqrt(10.0))
    decided = channel.hard_decision(points, "16qam")
    return int(np.count_nonzero(decided != bits[:count])), decided.size


def float_threshold(rng):
    """Es/N0 at which the floating-point search over the same window reaches the threshold BER."""
    curve = []
    for esn0_db in FLOAT_POINTS:
        phase = carrier(rng, FLOAT_SYMBOLS, 0.0)
        bits, re, im = received(rng, FLOAT_SYMBOLS, esn0_db, phase)
        z = (re + 1j * im) / (LEVEL * math.sqrt(10.0))
        estimate = floatchain.blind_phase_search(z)
        turn = np.round((estimate - phase) / (math.pi / 2.0))
        decided = channel.hard_decision(z * np.exp(-1j * estimate) * 1j**turn, "16qam")
        curve.append((esn0_db, float(np.mean(decided != bits)), 0))
        print(f"float search at {esn0_db:.2f} dB: BER {curve[-1][1]:.3e}", flush=True)
    return widths.required_esn0(curve, THRESHOLD)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", type=float, default=1e7, help="symbols counted over both polarizations")
    parser.add_argument("--offset", type=float, default=1e6, help="residual offset after the NCO in Hz")
    parser.add_argument("--esn0", type=float, default=None, help="Es/N0 in dB instead of 1 dB above the float threshold")
    parser.add_argument("--size", type=int, default=160, help="P for the slip detector's words")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--modulation", choices=("16qam", "qpsk"), default="16qam")
    parser.add_argument("--window", type=int, choices=range(4), default=cpr.VV_WINDOW_RESET,
                        help="CPR_CTRL.VV_WINDOW in QPSK")
    parser.add_argument("--out", default="build/targets_slips.json")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    began = time.time()
    qpsk = args.modulation == "qpsk"
    self_check(rng, 9.0 if qpsk else 15.0, args.modulation, args.window)
    print(f"vectorized estimate equals CprModel over {CHECK_WORDS} words", flush=True)

    if qpsk:
        # theory reaches the threshold BER at 20·log10(2.2571) dB
        threshold = 20.0 * math.log10(2.2571)
    else:
        threshold = float_threshold(rng) if args.esn0 is None else None
    esn0_db = args.esn0 if args.esn0 is not None else threshold + 1.0
    per_pol = int(math.ceil(args.symbols / 2 / (4 * args.size)) * 4 * args.size)
    shift = cpr.CTRL_RESET & 0xF
    total = {"symbols": 0, "slips": 0, "quadrant_steps": 0, "detector": 0, "errors": 0, "bits": 0}
    for pol in range(2):
        phase = carrier(rng, per_pol, args.offset)
        if qpsk:
            bits, re, im = received_qpsk(rng, per_pol, esn0_db, phase)
            phi = unwrapped(vv_theta(re, im, cpr.VV_HALVES[args.window]))
        else:
            bits, re, im = received(rng, per_pol, esn0_db, phase)
            phi = unwrapped(bps_theta(re, im, LEVEL))
        slips, steps = slips_against_carrier(phi, phase)
        centre = phase[cpr.GROUP // 2 :: cpr.GROUP][: phi.size]
        quarter = np.round((phi * (2.0 * math.pi / 4096.0) - centre) / (math.pi / 2.0)).astype(np.int64)
        errors, trials = bit_errors(bits, re, im, phi, quarter, args.modulation)
        detected = detector_slips(phi, args.size, shift)
        for key, value in (("symbols", per_pol), ("slips", slips), ("quadrant_steps", steps),
                           ("detector", detected), ("errors", errors), ("bits", trials)):
            total[key] += value
        print(f"polarization {pol}: {slips} slips, {detected} CPR_SLIP, BER {errors / trials:.3e}"
              f" in {per_pol} symbols, {time.time() - began:.0f} s", flush=True)

    rate = total["slips"] / total["symbols"]
    print(f"{total['slips']} slips in {total['symbols']} symbols at {esn0_db:.2f} dB"
          f" ({args.modulation}, threshold {threshold if threshold is None else round(threshold, 2)} dB),"
          f" rate {rate:.2e} (limit {SLIP_LIMIT:g}), detector {total['detector']},"
          f" BER {total['errors'] / total['bits']:.3e}")
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps({"modulation": args.modulation, "window": args.window if qpsk else None,
                                          "esn0_db": esn0_db, "threshold_db": threshold,
                                          "offset_hz": args.offset, "linewidth_hz": LINEWIDTH_HZ,
                                          "level": LEVEL, "size": args.size, **total}, indent=1))
    failed = []
    if total["symbols"] < 1e7:
        failed.append(f"{total['symbols']} symbols counted, fewer than 1e7")
    if total["slips"] > SLIP_LIMIT * total["symbols"]:
        failed.append("slip rate above the limit")
    for reason in failed:
        print(f"FAIL: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
