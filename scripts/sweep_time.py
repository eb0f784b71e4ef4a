#!/usr/bin/env python3
import argparse
import json
import sys
import time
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


def main():
    parser = argparse.ArgumentParser(description="Length of the blind CD sweep on the closed-loop model.")
    parser.add_argument("--size", choices=sorted(targets_acq.SIZES), default="full")
    parser.add_argument("--modulation", choices=sorted(targets_acq.ESN0_DB), default="qpsk")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cd", help="link CD in ps/nm, or random for a value drawn from the seed over the reach; "
                        "the reference link by default")
    parser.add_argument("--words", type=int, default=52_000)
    parser.add_argument("--period", type=int, default=26_000, help="words of channel record, repeated")
    parser.add_argument("--out", default="build/sweep_time.json")
    args = parser.parse_args()

    P, N = targets_acq.SIZES[args.size]
    reach = targets_acq.reference_cd(P)
    if args.cd is None:
        cd = reach
    elif args.cd == "random":
        cd = float(np.random.default_rng(args.seed + 1000).integers(-int(reach), int(reach) + 1))
    else:
        cd = float(args.cd)
    config = channel.reference_channel(args.modulation, esn0_db=targets_acq.ESN0_DB[args.modulation], cd_ps_nm=cd)
    regs = targets_acq.firmware_set(N, args.modulation, "sweep", cd)
    budget = 10 * (regs["SEQ_TIMEOUT_B"] & 0xFFFF)
    started = time.time()

    # the record is repeated to keep memory down, which is exact up to CLOCK
    # because the sequencer holds the clock loop until the sweep ends
    period = min(args.period, args.words)
    clock = channel.AdcClock(config, period, P, seed=args.seed,
                             step_div=targets_acq.acq_constant("DSC_CLK_STEP_DIV"),
                             step_latency=targets_acq.acq_constant("DSC_CLK_STEP_LATENCY"))
    record = np.stack([np.asarray(clock.word(n), dtype=np.int64) for n in range(period)])
    del clock
    words = np.concatenate([record] * -(-args.words // period))[: args.words]

    result = AcqModel(P, N, regs).run(words, args.words)
    entered = {state: word for word, state in reversed(result.states)}
    start = entered.get(SWEEP)
    end = entered.get(CLOCK) if start is not None and entered.get(CLOCK, -1) > start else None
    values = [(block, signed_cd(cfg["CD_VALUE"])) for block, cfg in sorted(result.configs.items())]
    candidates = [values[k] for k in range(1, len(values)) if values[k][1] != values[k - 1][1]]
    first_step = result.steps[0][0] if result.steps else None
    length = None if end is None else end - start
    exact = end is not None and (first_step is None or first_step > end)
    row = {
        "size": args.size,
        "modulation": args.modulation,
        "seed": args.seed,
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
        "states": [(word, STATE_NAMES[state]) for word, state in result.states],
        "seconds": round(time.time() - started, 1),
    }
    row["error_ps_nm"] = None if row["result_ps_nm"] is None else row["result_ps_nm"] - cd
    row["pass"] = exact and length <= budget and row["error_ps_nm"] is not None and abs(row["error_ps_nm"]) <= BOUND_PS_NM
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(row, indent=1) + "\n")
    print(f"{args.size} {args.modulation}: sweep from word {start} to {end}, {length} words "
          f"(budget {budget}), result {row['result_ps_nm']} ps/nm against {cd:.0f} (error {row['error_ps_nm']}, "
          f"bound {BOUND_PS_NM}), "
          f"{result.words} words in {row['seconds']} s, {'pass' if row['pass'] else 'FAIL'}")
    print(f"  committed CD (block, ps/nm) {candidates}")
    if end is not None and not exact:
        print("  a clock step came before CLOCK, so the repeated record is not exact")
    return 0 if row["pass"] else 1


if __name__ == "__main__":
    sys.exit(main())
