#!/usr/bin/env python3
import argparse
import json
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import targets_acq  # noqa: E402
from dsc_model import channel  # noqa: E402
from dsc_model.acq import AcqModel  # noqa: E402
from dsc_model.seq import CLOCK, SWEEP, STATE_NAMES  # noqa: E402

# the bound of cd_est.rst on the sweep result
BOUND_PS_NM = 125


def signed_cd(value):
    value &= 0x3_FFFF
    return value - (1 << 18) if value >> 17 else value


def run_one(job):
    size, modulation, seed, cd, words, period = job
    P, N = targets_acq.SIZES[size]
    config = channel.reference_channel(modulation, esn0_db=targets_acq.ESN0_DB[modulation], cd_ps_nm=cd)
    regs = targets_acq.firmware_set(N, modulation, "sweep", cd)
    budget = 10 * (regs["SEQ_TIMEOUT_B"] & 0xFFFF)
    started = time.time()

    # the record is repeated to keep memory down, which is exact up to CLOCK
    # because the sequencer holds the clock loop until the sweep ends
    period = min(period, words)
    clock = channel.AdcClock(config, period, P, seed=seed,
                             step_div=targets_acq.acq_constant("DSC_CLK_STEP_DIV"),
                             step_latency=targets_acq.acq_constant("DSC_CLK_STEP_LATENCY"))
    record = np.stack([np.asarray(clock.word(n), dtype=np.int64) for n in range(period)])
    del clock
    stream = np.concatenate([record] * -(-words // period))[:words]

    result = AcqModel(P, N, regs).run(stream, words)
    entered = {state: word for word, state in reversed(result.states)}
    start = entered.get(SWEEP)
    end = entered.get(CLOCK) if start is not None and entered.get(CLOCK, -1) > start else None
    values = [(block, signed_cd(cfg["CD_VALUE"])) for block, cfg in sorted(result.configs.items())]
    candidates = [values[k] for k in range(1, len(values)) if values[k][1] != values[k - 1][1]]
    first_step = result.steps[0][0] if result.steps else None
    length = None if end is None else end - start
    exact = end is not None and (first_step is None or first_step > end)
    row = {
        "size": size,
        "modulation": modulation,
        "seed": seed,
        "link_cd_ps_nm": cd,
        "words_run": result.words,
        "record_words": period,
        "sweep_entry_word": start,
        "clock_entry_word": end,
        "sweep_words": length,
        "budget_words": budget,
        "result_ps_nm": candidates[-1][1] if end is not None and candidates else None,
        "bound_ps_nm": BOUND_PS_NM,
        "committed_cd": candidates,
        "first_clock_step_word": first_step,
        "exact": exact,
        "fine_best_index": result.fine_best,
        "fine_energies": [int(e) for e in result.fine_energies],
        "states": [(word, STATE_NAMES[state]) for word, state in result.states],
        "seconds": round(time.time() - started, 1),
    }
    row["error_ps_nm"] = None if row["result_ps_nm"] is None else row["result_ps_nm"] - cd
    row["pass"] = exact and length <= budget and row["error_ps_nm"] is not None and abs(row["error_ps_nm"]) <= BOUND_PS_NM
    return row


def link_values(items, seed, reach):
    values = []
    for item in items:
        if item == "random":
            values.append(float(np.random.default_rng(seed + 1000).integers(-int(reach), int(reach) + 1)))
        else:
            values.append(float(item))
    return values


def main():
    parser = argparse.ArgumentParser(description="Length and result of the blind CD sweep on the closed-loop model.")
    parser.add_argument("--size", choices=sorted(targets_acq.SIZES), default="full")
    parser.add_argument("--modulation", choices=sorted(targets_acq.ESN0_DB), default="qpsk")
    parser.add_argument("--seed", type=int, nargs="+", default=[1])
    parser.add_argument("--cd", nargs="+", help="link CD values in ps/nm, or random for a value drawn from the seed "
                        "over the reach; the reference link by default")
    parser.add_argument("--words", type=int, default=52_000)
    parser.add_argument("--period", type=int, default=26_000, help="words of channel record, repeated")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--out", default="build/sweep_time.json")
    args = parser.parse_args()

    P, _ = targets_acq.SIZES[args.size]
    reach = targets_acq.reference_cd(P)
    jobs = [(args.size, args.modulation, seed, cd, args.words, args.period)
            for seed in args.seed for cd in link_values(args.cd or [reach], seed, reach)]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(run_one, jobs))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(rows, indent=1) + "\n")

    for row in rows:
        print(f"{row['size']} {row['modulation']} seed {row['seed']} link {row['link_cd_ps_nm']:+.0f} ps/nm: "
              f"sweep from word {row['sweep_entry_word']} to {row['clock_entry_word']}, {row['sweep_words']} words "
              f"(budget {row['budget_words']}), result {row['result_ps_nm']} ps/nm (error {row['error_ps_nm']}, "
              f"bound {BOUND_PS_NM}), {row['words_run']} words in {row['seconds']} s, "
              f"{'pass' if row['pass'] else 'FAIL'}")
        if not row["pass"] and row["fine_energies"]:
            peak = max(row["fine_energies"])
            print(f"  fine energies against the greatest, best at index {row['fine_best_index']}: "
                  + " ".join(f"{e / peak:.3f}" for e in row["fine_energies"]))
        if row["clock_entry_word"] is not None and not row["exact"]:
            print("  a clock step came before CLOCK, so the repeated record is not exact")
    errors = [row for row in rows if row["error_ps_nm"] is not None]
    if errors:
        worst = max(errors, key=lambda row: abs(row["error_ps_nm"]))
        print(f"error from {min(row['error_ps_nm'] for row in errors):+.0f} to "
              f"{max(row['error_ps_nm'] for row in errors):+.0f} ps/nm over {len(errors)} sweeps, largest "
              f"{abs(worst['error_ps_nm']):.0f} ps/nm at {worst['link_cd_ps_nm']:+.0f} ps/nm with seed {worst['seed']}")
    failed = sum(not row["pass"] for row in rows)
    print(f"{len(rows) - failed} of {len(rows)} sweeps end within {BOUND_PS_NM} ps/nm of the link and the budget")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
