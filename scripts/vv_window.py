#!/usr/bin/env python3
import argparse
import json
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import numpy as np  # noqa: E402
import targets_slips  # noqa: E402
import test_ber_chain as bench  # noqa: E402
from dsc_model import cpr, floatchain  # noqa: E402

CARRIER_SYMBOLS = 250_000


def carrier_point(job):
    """The same point on the carrier path alone: QPSK over AWGN through the Viterbi-Viterbi estimate of CprModel."""
    window, seed, esn0_db, _, _, _ = job
    rng = np.random.default_rng(1000 * seed + int(10 * esn0_db))
    errors = bits = 0
    for _ in range(2):
        phase = np.zeros(CARRIER_SYMBOLS)
        sent, re, im = targets_slips.received_qpsk(rng, CARRIER_SYMBOLS, esn0_db, phase)
        phi = targets_slips.unwrapped(targets_slips.vv_theta(re, im, cpr.VV_HALVES[window]))
        quarter = np.round(phi / 1024.0).astype(np.int64)
        e, n = targets_slips.bit_errors(sent, re, im, phi, quarter, "qpsk")
        errors += e
        bits += n
    return {"window": window, "seed": seed, "esn0_db": esn0_db, "errors": errors, "bits": bits, "seconds": 0.0}


def bound_point(job):
    """BER of the least-squares T/2 filter of ``taps`` taps from the ADC samples to the known symbols."""
    taps, seed, esn0_db, words, _, _ = job
    out = bench.pure_awgn(esn0_db, words, seed)
    lanes = bench.channel.adc_to_lanes(out.adc).astype(float)
    errors = bits = 0
    for pol in range(2):
        samples = lanes[2 * pol] + 1j * lanes[2 * pol + 1]
        sent = out.symbols[pol]
        index = np.arange(taps, sent.size - taps)
        centre = 2 * index + int(round(out.config.sampling_phase))
        window = samples[centre[:, None] + np.arange(-(taps // 2), taps // 2 + 1)[None, :]]
        filter_taps, *_ = np.linalg.lstsq(window, sent[index], rcond=None)
        seen = window @ filter_taps
        errors += int(np.count_nonzero((seen.real < 0) != (sent[index].real < 0)))
        errors += int(np.count_nonzero((seen.imag < 0) != (sent[index].imag < 0)))
        bits += 2 * index.size
    return {"window": None, "taps": taps, "seed": seed, "esn0_db": esn0_db, "errors": errors, "bits": bits, "seconds": 0.0}


def point(job):
    window, seed, esn0_db, words, with_float, decision = job
    bench.DECISION.update(decision)
    began = time.time()
    errors, trials, out = bench.chain_errors(esn0_db, seed, window, words)
    row = {"window": window, "seed": seed, "esn0_db": esn0_db, "errors": errors, "bits": trials, "decision": decision}
    if with_float:
        row["float_errors"], row["float_bits"] = bench.float_chain_errors(out, 2 * cpr.VV_HALVES[window] + 1)
    row["seconds"] = round(time.time() - began, 1)
    return row


def main():
    parser = argparse.ArgumentParser(description="QPSK BER over pure AWGN through the chain model per VV_WINDOW code")
    parser.add_argument("--window", type=int, nargs="+", choices=range(4), default=[2, 1, 0])
    parser.add_argument("--seed", type=int, nargs="+", default=list(bench.SEEDS))
    parser.add_argument("--esn0", type=float, nargs="+", default=list(bench.ESN0_POINTS))
    parser.add_argument("--words", type=int, default=bench.POINT_WORDS)
    parser.add_argument("--no-float", action="store_true", help="leave out the floating-point chain")
    parser.add_argument("--mu-dd", type=int, help="EQ_STEP.MU_DD from the decision-directed commit on")
    parser.add_argument("--foe-ctrl", type=lambda text: int(text, 0), help="FOE_CTRL from the decision-directed commit on")
    parser.add_argument("--carrier", action="store_true", help="the carrier path alone instead of the chain")
    parser.add_argument("--bound", type=int, nargs="+", metavar="TAPS",
                        help="least-squares filters of these tap counts instead of the chain")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/vv_window.json")
    args = parser.parse_args()

    decision = {}
    if args.mu_dd is not None:
        decision["EQ_STEP"] = bench.reset_values(bench.N)["EQ_STEP"] & ~0x1F00 | args.mu_dd << 8
    if args.foe_ctrl is not None:
        decision["FOE_CTRL"] = args.foe_ctrl
    kinds = args.bound if args.bound else args.window
    jobs = [(k, s, e, args.words, not args.no_float, decision) for k in kinds for s in args.seed for e in args.esn0]
    work = bound_point if args.bound else carrier_point if args.carrier else point
    rows = []
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for row in pool.map(work, jobs):
            theory = float(floatchain.ber_qpsk(row["esn0_db"]))
            low, high = floatchain.binomial_interval(row["errors"], row["bits"])
            row["ratio"] = row["errors"] / row["bits"] / theory
            row["inside"] = bool(low <= theory <= high)
            if args.bound:
                label = f"least-squares {row['taps']} taps"
            else:
                label = ("carrier path " if args.carrier else "") + (
                    f"VV_WINDOW {row['window']} ({2 * cpr.VV_HALVES[row['window']] + 1} groups)")
            text = (f"{label} seed {row['seed']}"
                    f" {row['esn0_db']:.1f} dB: {row['errors']} errors in {row['bits']} bits,"
                    f" {row['ratio']:.2f} of theory, theory {'inside' if row['inside'] else 'outside'} the 99 % interval")
            if "float_errors" in row:
                row["float_ratio"] = row["float_errors"] / row["float_bits"] / theory
                text += f", float chain {row['float_ratio']:.2f}"
            print(text + f", {row['seconds']:.0f} s", flush=True)
            rows.append(row)

    print(("taps" if args.bound else "window") + "  Es/N0  errors/bits over seeds  of theory  points inside")
    key = "taps" if args.bound else "window"
    for w in kinds:
        for e in args.esn0:
            chosen = [r for r in rows if r[key] == w and r["esn0_db"] == e]
            errors = sum(r["errors"] for r in chosen)
            bits = sum(r["bits"] for r in chosen)
            ratio = errors / bits / float(floatchain.ber_qpsk(e))
            inside = sum(r["inside"] for r in chosen)
            print(f"{w:6d} {e:6.1f}  {errors:6d}/{bits:<9d}  {ratio:14.2f}  {inside}/{len(chosen)}")
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(rows, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
