#!/usr/bin/env python3
import argparse
import itertools
import json
import sys
import time
from pathlib import Path


sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv"))

import numpy as np  # noqa: E402

from dsc_model import channel  # noqa: E402
from dsc_model import cpr as cpr_unit  # noqa: E402
from dsc_model import foe as foe_unit  # noqa: E402
from dsc_model import monitor as monitor_unit  # noqa: E402
from dsc_model.acq import AcqModel, acq_constant  # noqa: E402
from dsc_model.chain import reset_values  # noqa: E402
from dsc_model.seq import CTRL_CD_PROV, CTRL_ENABLE, STATE_NAMES  # noqa: E402

SIZES = {"reduced": (16, 256), "full": (160, 2048)}
TARGET_CYCLES = {"provisioned": 40_000, "sweep": 200_000}
ESN0_DB = {"qpsk": 14.0, "16qam": 20.0}
# cycles from an ADC word at the port to the unit tick that reads it
TICK_DEPTH = 3


def reference_cd(P):
    if P == 160:
        return 25_000.0
    return 5_300.0


def format_fields(modulation):
    """Fields that a user sets for the format: DEMAP_CTRL.FORMAT alone, the levels follow it."""
    if modulation == "qpsk":
        return {}
    return {"DEMAP_CTRL": 1}


def firmware_set(N, modulation, path, cd, lock_slips=None, foe_smooth=None, changes=None):
    """Committed set with what a user provisions (format, CD or sweep, enable) and every other field at reset."""
    regs = reset_values(N)
    regs.update({
        "SEQ_CTRL": CTRL_ENABLE | (CTRL_CD_PROV if path == "provisioned" else 0),
        "SEQ_CD": int(cd) & 0x3_FFFF,
    })
    regs.update(format_fields(modulation))
    if foe_smooth is not None:
        regs["FOE_CTRL"] = (regs["FOE_CTRL"] & ~0xF000) | foe_smooth << 12
    if lock_slips is not None:
        regs["SEQ_LOCK"] = (regs["SEQ_LOCK"] & 0x00FF_FFFF) | lock_slips << 24
    regs.update(changes or {})
    return regs


def traced(record):
    """Log every change of the NCO frequency and every slip track check that leaves the inner band."""
    foe_step, follow = foe_unit.FoeModel.step, cpr_unit.Polarization.follow
    ticks = {"n": 0}

    def step(self, *args, **kwargs):
        before = self.freq
        result = foe_step(self, *args, **kwargs)
        ticks["n"] += 1
        if self.freq != before:
            record["freq"].append((ticks["n"], int(before), int(self.freq)))
        return result

    def check(self, phi, shift, freq=0):
        slip = follow(self, phi, shift, freq)
        worst = self.distance if self.words > 2 else 0
        if slip or worst > 256:
            record["track"].append((ticks["n"], id(self) % 997, worst, slip))
        return slip

    def window(self, fields, taps, foe_estimate, foe_freq, snapshot_blocked):
        sums = [list(pair) for pair in self.sums]
        slips = self.window_slips
        end_window(self, fields, taps, foe_estimate, foe_freq, snapshot_blocked)
        figures = [monitor_unit.signal_results(ps, pe, 4096)[:2] for ps, pe in sums]
        banks = [complex(sum(re for re, _ in taps[15 * f:15 * f + 15]), sum(im for _, im in taps[15 * f:15 * f + 15]))
                 for f in range(4)]
        record["windows"].append((ticks["n"], figures, slips,
                                  [(round(abs(b), 1), round(float(np.angle(b)), 4)) for b in banks]))

    def estimate(self, est, shift):
        record["estimates"].append((ticks["n"], int(est), int(self.freq)))
        return tracked(self, est, shift)

    end_window = monitor_unit.MonitorModel._end_window
    tracked = foe_unit.FoeModel.tracked
    monitor_unit.MonitorModel._end_window = window
    foe_unit.FoeModel.tracked = estimate
    foe_unit.FoeModel.step = step
    cpr_unit.Polarization.follow = check


def run_case(size, modulation, path, seed, words=None, lock_slips=None, foe_smooth=None, seq_cd=None, changes=None,
             trace=None, stop=None):
    P, N = SIZES[size]
    cd = reference_cd(P)
    provisioned = cd if seq_cd is None else seq_cd
    limit = words or TARGET_CYCLES[path]
    config = channel.reference_channel(modulation, esn0_db=ESN0_DB[modulation], cd_ps_nm=cd)
    clock = channel.AdcClock(config, limit, P, seed=seed, step_div=acq_constant("DSC_CLK_STEP_DIV"),
                  step_latency=acq_constant("DSC_CLK_STEP_LATENCY"))
    record = {"freq": [], "track": [], "windows": [], "estimates": []}
    if trace:
        traced(record)
    started = time.time()
    regs = firmware_set(N, modulation, path, provisioned, lock_slips, foe_smooth, changes)
    result = AcqModel(P, N, regs).run(clock, min(limit, stop or limit))
    cycles = None if result.lock_word is None else result.lock_word + 1 + TICK_DEPTH
    if trace:
        Path(trace).write_text(json.dumps({"states": result.states, "events": result.events, **record}) + "\n")
    return {
        "size": size,
        "modulation": modulation,
        "path": path,
        "seed": seed,
        "lock_slips": lock_slips,
        "foe_smooth": foe_smooth,
        "changes": {name: hex(value) for name, value in (changes or {}).items()},
        "cd_ps_nm": cd,
        "seq_cd": provisioned,
        "esn0_db": ESN0_DB[modulation],
        "words_run": result.words,
        "lock_cycles": cycles,
        "target_cycles": TARGET_CYCLES[path],
        "states": [(word, STATE_NAMES[state]) for word, state in result.states],
        "timeouts": [(word, STATE_NAMES[state]) for word, name, state in result.events if name == "SEQ_TIMEOUT"],
        "losses": [word for word, name, _ in result.events if name == "LOSS_OF_LOCK"],
        "first_nonzero_llr_word": result.llr_zero_until,
        "sampling_phase": clock.phase,
        "clock_steps": len(result.steps),
        "seconds": round(time.time() - started, 1),
    }


def main():
    parser = argparse.ArgumentParser(description="Acquisition time from reset on the closed-loop model.")
    parser.add_argument("--size", choices=sorted(SIZES), default="reduced")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", action="append", help="modulation:path, e.g. qpsk:provisioned")
    parser.add_argument("--words", type=int, help="shorter record, for a trial run")
    parser.add_argument("--lock-slips", type=int, help="SEQ_LOCK.SLIPS in place of its reset value, for diagnosis")
    parser.add_argument("--foe-smooth", type=int, help="FOE_CTRL.SMOOTH committed by firmware")
    parser.add_argument("--seq-cd", type=int, help="SEQ_CD in place of the link's CD, for diagnosis")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="a committed field in place of its reset value, for diagnosis")
    parser.add_argument("--stop", type=int,
                        help="stop the model at this word, on the record of the full length, for a diagnosis")
    parser.add_argument("--seeds", type=int, nargs="+", help="several seeds in one run")
    parser.add_argument("--trace", help="file for the NCO frequency changes and slip track excursions of one case")
    parser.add_argument("--out", default="build/targets_acq.json")
    args = parser.parse_args()
    cases = args.case or ["qpsk:provisioned", "16qam:provisioned", "qpsk:sweep", "16qam:sweep"]

    changes = {}
    for item in args.set:
        name, value = item.split("=")
        changes[name] = int(value, 0)
    seeds = args.seeds or [args.seed]

    rows = []
    failed = 0
    for seed, case in itertools.product(seeds, cases):
        modulation, path = case.split(":")
        row = run_case(args.size, modulation, path, seed, args.words, args.lock_slips, args.foe_smooth,
                       args.seq_cd, changes, args.trace, args.stop)
        row["pass"] = row["lock_cycles"] is not None and row["lock_cycles"] <= row["target_cycles"]
        failed += not row["pass"]
        rows.append(row)
        print(f"{args.size} seed {seed} {modulation} {path}: carrier lock at {row['lock_cycles']} cycles "
              f"(target {row['target_cycles']}), {row['words_run']} words in {row['seconds']} s, "
              f"{'pass' if row['pass'] else 'FAIL'}", flush=True)
        print(f"  states {row['states']}", flush=True)
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(rows, indent=1) + "\n")
    if args.size != "full":
        print("figures at the reduced size; the full size was not run")
    if args.lock_slips is not None:
        print(f"SEQ_LOCK.SLIPS set to {args.lock_slips}: a diagnosis, not the target")
        return 1
    if args.stop is not None:
        print(f"stopped at word {args.stop}: a diagnosis, not the target")
        return 1
    if args.seq_cd is not None:
        print(f"SEQ_CD set to {args.seq_cd} ps/nm: a diagnosis, not the target")
        return 1
    if changes or args.foe_smooth is not None:
        print(f"fields set beyond the provisioned set ({', '.join(args.set)}"
              f"{'' if args.foe_smooth is None else f' FOE_CTRL.SMOOTH={args.foe_smooth}'}): a diagnosis, not the target")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
