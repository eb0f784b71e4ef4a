#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import numpy as np  # noqa: E402
import test_reseed_model as case  # noqa: E402
from dsc_model import cpr, eqchain  # noqa: E402

SPAN = 8


class WindowSums:
    """Mean magnitude of the Viterbi-Viterbi window sums per group, X and Y, for every word the carrier model estimates."""

    def __init__(self):
        self.rows = []
        self.original = cpr.CprModel._thetas

    def __enter__(self):
        recorder = self

        def thetas(model, index, pol):
            span = [model.words[k] for k in range(index - model.ahead, index + model.ahead + 1)]
            half = model.words[index].vv_half
            sums = [model._window([w.sums[pol][part] for w in span], model.ahead, half) for part in (0, 1)]
            if pol == 0:
                recorder.rows.append([])
            recorder.rows[-1].append(float(np.hypot(sums[0], sums[1]).mean() / (2 * half + 1)))
            return recorder.original(model, index, pol)

        cpr.CprModel._thetas = thetas
        return self

    def __exit__(self, *args):
        cpr.CprModel._thetas = self.original


def fit(values, reference):
    """Complex gain from the sent symbols and the SNR of what it leaves, in dB."""
    gain = np.vdot(reference, values) / np.vdot(reference, reference)
    noise = values - gain * reference
    return gain, float(10 * np.log10(abs(gain) ** 2 * np.mean(abs(reference) ** 2) / np.mean(abs(noise) ** 2)))


def trace(seed, cpr_ctrl, words):
    out, provision, commands = case.reseed_stimulus(seed, words)
    with WindowSums() as sums:
        result = eqchain.ChainModel(case.P, case.N).run(
            out.adc, case.reseed_configs(provision, cpr_ctrl), commands=commands, trace=True)
    timing = eqchain.Timing(case.P, case.N)
    reinit = [tick for tick, name in result.events if name == "EQ_REINIT"]
    freqs = [status["FOE_FREQ"] for _, status in result.status]
    rows = []
    # per SPAN LLR words: the NCO frequency, the phase of the EQ output and of the
    # carrier output against the sent symbols (turns), the SNR of the carrier
    # output and the phase removed, per polarization
    for first in range(0, len(result.trace) - SPAN + 1, SPAN):
        chunk = result.trace[first : first + SPAN]
        m = np.arange(first * case.SYMS, (first + SPAN) * case.SYMS) - case.SYMBOL_LAG
        row = {"word": first, "tick": chunk[0].tick, "foe_freq": freqs[chunk[0].tick]}
        for pol, name in enumerate("xy"):
            sent = out.symbols[pol][m]
            eq = np.concatenate([r.eq[1][pol][0] + 1j * r.eq[1][pol][1] for r in chunk])
            sym = np.concatenate([r.symbols[pol][0] + 1j * r.symbols[pol][1] for r in chunk])
            removed = np.concatenate([np.asarray(r.phase[pol]) for r in chunk])
            eq_gain, _ = fit(eq, sent)
            out_gain, out_snr = fit(sym, sent)
            row[name] = {
                "eq_phase": round(float(np.angle(eq_gain) / (2 * np.pi)), 4),
                "removed": round(float(np.angle(np.mean(np.exp(2j * np.pi * removed / 4096))) / (2 * np.pi)), 4),
                "out_phase": round(float(np.angle(out_gain) / (2 * np.pi)), 4),
                "out_snr": round(out_snr, 2),
            }
        rows.append(row)
    first_word = reinit[0] + 3 - timing.cd_take + 100
    return {
        "seed": seed,
        "cpr_ctrl": cpr_ctrl,
        "reinit": reinit,
        "slip_ticks": [tick for tick, name in result.events if name == "CPR_SLIP"],
        "foe_steps": [(t, freqs[t]) for t in range(1, len(freqs)) if freqs[t] != freqs[t - 1]],
        "ser": case.symbol_error_rates(result, out, first_word),
        "rows": rows,
        "window_sums": sums.rows,
    }


def main():
    parser = argparse.ArgumentParser(description="cma_singular_reseed of the top-level LLR tests on the chain model")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--cpr-ctrl", type=lambda v: int(v, 0), nargs="+", default=[0x103, 0x203])
    parser.add_argument("--words", type=int, default=case.WORDS, help="ADC words, 700 in the top-level case")
    parser.add_argument("--trace", action="store_true", help="print the trace per eight LLR words")
    parser.add_argument("--out")
    args = parser.parse_args()
    results = []
    failed = False
    for seed in args.seeds:
        for ctrl in args.cpr_ctrl:
            r = trace(seed, ctrl, args.words)
            results.append(r)
            failed |= max(r["ser"]) >= case.SER_LIMIT
            print(f"seed {seed} CPR_CTRL 0x{ctrl:03x}: re-seed at tick {r['reinit']}, {len(r['slip_ticks'])} CPR_SLIP, "
                  f"SER X {r['ser'][0]:.4f} Y {r['ser'][1]:.4f}, FOE_FREQ steps {r['foe_steps']}", flush=True)
            if args.trace:
                for row in r["rows"]:
                    print(row["word"], row["foe_freq"], row["x"], row["y"])
    if args.out:
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        Path(args.out).write_text(json.dumps(results, indent=1))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
