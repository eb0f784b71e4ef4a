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

from dsc_model import cpr, foe  # noqa: E402
from targets_slips import LEVEL, SYMBOL_RATE, carrier, received, received_qpsk, slips_against_carrier  # noqa: E402

OFFSET_HZ = 150e6
ESN0_DB = {"qpsk": 14.0, "16qam": 20.0}
TURN = 1 << foe.PHASE_W


def hz(freq):
    return freq * SYMBOL_RATE / TURN


def run(args):
    """FOE and CPR models alone on one record; returns the unwrapped phases, NCO frequencies and true residuals."""
    P = args.size
    syms = P // 2
    count = args.words * syms
    rng = np.random.default_rng(args.seed)
    phase = carrier(rng, count, OFFSET_HZ)
    if args.modulation == "qpsk":
        words = [received_qpsk(rng, count, args.esn0, phase)[1:] for _ in range(2)]
        fmt = 0
    else:
        words = [received(rng, count, args.esn0, phase)[1:] for _ in range(2)]
        fmt = cpr.FORMAT_16QAM
    start = round((OFFSET_HZ - args.start) / SYMBOL_RATE * TURN)
    nco = start % TURN

    frequency = foe.FoeModel(P)
    frequency.reset(args.foe_ctrl, nco)
    carrier_recovery = cpr.CprModel(P, args.cpr_ctrl, fmt, LEVEL)
    zero = np.zeros(syms, dtype=np.int64)
    freqs = np.empty(args.words, dtype=np.int64)
    angles = np.empty(count, dtype=np.int64)
    phis = [[], []]
    accumulator = 0
    for tick in range(args.words + carrier_recovery.latency):
        if tick < args.words:
            span = slice(tick * syms, (tick + 1) * syms)
            x = (words[0][0][span], words[0][1][span])
            y = (words[1][0][span], words[1][1][span])
            x, y, a, f = frequency.step(1, 0, 0, x, y, args.foe_ctrl, nco)
            f = int(cpr.fixed.to_signed(f, foe.PHASE_W))
            freqs[tick] = f
            # continuous NCO angle, 1024 per turn, as the rotation of foe.rst quantizes it
            angles[span] = (accumulator + np.arange(syms) * f + 512) >> 10
            accumulator += syms * f
            out = carrier_recovery.step(1, 0, 0, x, y, a, f, args.cpr_ctrl, fmt, LEVEL)
        else:
            out = carrier_recovery.step(0, 0, 0, (zero, zero), (zero, zero), 0, 0, args.cpr_ctrl, fmt, LEVEL)
        if out.valid:
            for pol in range(2):
                phis[pol].append(out.unwrapped[pol])
    residual = phase - 2.0 * math.pi * angles / 1024.0
    return [np.concatenate(p) for p in phis], freqs, residual, carrier_recovery.slip_count


def continuous(phi):
    """PHI (modulo 4 turns) made continuous across groups."""
    step = np.diff(phi, prepend=phi[:1])
    step = (step + (1 << (cpr.PHI_W - 1))) % (1 << cpr.PHI_W) - (1 << (cpr.PHI_W - 1))
    return phi[0] + np.cumsum(step)


def track_counts(phi, freqs, P, shift):
    """Words with a slip of the model's track, with the NCO frequency fed in and with it held."""
    groups = cpr.groups_per_word(P)
    counts = {}
    for name, fed in (("track", freqs), ("track_without_feed_forward", np.zeros_like(freqs))):
        track = cpr.Polarization(P // 2)
        slips = np.array([track.follow(phi[w * groups : (w + 1) * groups], shift, int(fed[w]))
                          for w in range(freqs.size)])
        counts[name] = slips
    return counts


def main():
    parser = argparse.ArgumentParser(description="False slips of the slip track under NCO tracking steps.")
    parser.add_argument("--modulation", choices=("qpsk", "16qam"), default="16qam")
    parser.add_argument("--size", type=int, default=160, help="P")
    parser.add_argument("--words", type=int, default=20_000)
    parser.add_argument("--settle", type=int, default=2_000, help="words before the counts start")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--esn0", type=float, help="Es/N0 in dB, 14 for QPSK and 20 for 16QAM when absent")
    parser.add_argument("--start", type=float, default=31e6, help="NCO start below the offset in Hz")
    parser.add_argument("--foe-ctrl", type=lambda v: int(v, 0), default=foe.CTRL_RESET)
    parser.add_argument("--cpr-ctrl", type=lambda v: int(v, 0), default=cpr.CTRL_RESET)
    parser.add_argument("--out", default="build/track_slips.json")
    args = parser.parse_args()
    if args.esn0 is None:
        args.esn0 = ESN0_DB[args.modulation]

    began = time.time()
    phis, freqs, residual, model_counts = run(args)
    P = args.size
    groups = cpr.groups_per_word(P)
    shift = args.cpr_ctrl & 0xF
    steps = np.diff(freqs)[args.settle - 1 :]
    steps = steps[steps != 0]
    row = {
        "modulation": args.modulation, "size": P, "seed": args.seed, "words": args.words, "settle": args.settle,
        "esn0_db": args.esn0, "foe_ctrl": hex(args.foe_ctrl), "cpr_ctrl": hex(args.cpr_ctrl),
        "nco_steps": int(steps.size),
        "nco_step_rms_mhz": round(float(np.sqrt(np.mean(hz(steps) ** 2))) / 1e6, 2) if steps.size else 0.0,
        "nco_step_largest_mhz": round(float(np.max(np.abs(hz(steps)))) / 1e6, 2) if steps.size else 0.0,
    }
    words_with = {}
    for pol in range(2):
        counts = track_counts(phis[pol], freqs, P, shift)
        if int(counts["track"].sum()) != model_counts[pol]:
            raise SystemExit(f"FAIL: the track run again counts {int(counts['track'].sum())} slips, the model {model_counts[pol]}")
        for name, slips in counts.items():
            slips = slips[args.settle :]
            row[f"{name}_{'xy'[pol]}"] = int(slips.sum())
            words_with[name] = words_with.get(name, 0) | slips
        start = args.settle * groups
        against, _ = slips_against_carrier(continuous(phis[pol])[start:], residual[start * cpr.GROUP :])
        row[f"against_carrier_{'xy'[pol]}"] = against
    for name, slips in words_with.items():
        row[f"{name}_words"] = int(slips.sum())
    row["seconds"] = round(time.time() - began, 1)
    print(json.dumps(row))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(row, indent=1) + "\n")
    return 1 if row["track_words"] else 0


if __name__ == "__main__":
    sys.exit(main())
