#!/usr/bin/env python3
import argparse
import json
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import numpy as np  # noqa: E402
from dsc_model import channel as ch  # noqa: E402
from dsc_model.acq import AcqModel, acq_constant  # noqa: E402
from dsc_model.chain import reset_values  # noqa: E402
from dsc_model.seq import CTRL_CD_PROV, CTRL_ENABLE, CTRL_SCALE_AUTO, STATE_NAMES, TRACK  # noqa: E402

P = 16
N = 256
TEST_CD = 5_300.0
START = 9000
ALLOWED = 3000


def committed(cpr_ctrl=None):
    """The firmware set of loss_of_lock_by_jump in the top-level sequencer tests, over the reset values."""
    regs = reset_values(N)
    regs.update({
        "SEQ_CTRL": CTRL_ENABLE | CTRL_SCALE_AUTO | CTRL_CD_PROV,
        "SEQ_CD": int(TEST_CD) & 0x3_FFFF,
        "FE_GAIN_X": 0x2000,
        "FE_GAIN_Y": 0x2000,
        "SEQ_DWELL": 0x0040_0100,
        "TIMING_CTRL": 0x0008_C501,
        "TIMING_LOCK": (16 << 16) | 16384,
    })
    if cpr_ctrl is not None:
        regs["CPR_CTRL"] = cpr_ctrl
    return regs


def run(seed, jump, words, cpr_ctrl=None):
    kind, angle, count, every = jump.split(":")
    config = ch.reference_channel("qpsk", esn0_db=14.0, cd_ps_nm=TEST_CD, freq_offset_hz=150e6)
    clock = ch.AdcClock(config, words + 64, P, seed=seed, step_div=acq_constant("DSC_CLK_STEP_DIV"),
                        step_latency=acq_constant("DSC_CLK_STEP_LATENCY"))
    theta = float(angle)
    jones = np.exp(1j * theta) * np.eye(2) if kind == "phase" else ch.rotation_matrix(theta)
    for k in range(int(count)):
        ch.field_jump(clock, START + k * int(every), jones)
    result = AcqModel(P, N, committed(cpr_ctrl)).run(clock, words, stop_at_track=False, keep=True)
    losses = [w for w, name, _ in result.events if name == "LOSS_OF_LOCK"]
    tracks = [w for w, state in result.states if state == TRACK]
    windows = []
    last = None
    for word, stat in enumerate(result.mon_status):
        if stat[10] != last:
            last = stat[10]
            windows.append((word, stat[1] & 0xFFFF, stat[1] >> 16, stat[7] & 0xFFFF, stat[7] >> 16))
    return {
        "windows": windows,
        "seed": seed,
        "jump": jump,
        "cpr_ctrl": cpr_ctrl,
        "states": [(w, STATE_NAMES[s]) for w, s in result.states],
        "losses": losses,
        "first_track": tracks[0] if tracks else None,
        "relock": [w for w in tracks if losses and w > losses[0]][:1],
        "loss_after_jump": losses[0] - START if losses else None,
    }


def main():
    parser = argparse.ArgumentParser(description="loss_of_lock_by_jump of the top-level sequencer tests on the acquisition model")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jump", default="phase:1.1781:6:500")
    parser.add_argument("--words", type=int, default=18000)
    parser.add_argument("--cpr-ctrl", type=lambda v: int(v, 0), default=None)
    parser.add_argument("--out")
    args = parser.parse_args()
    began = time.time()
    r = run(args.seed, args.jump, args.words, args.cpr_ctrl)
    ok = r["first_track"] is not None and r["first_track"] < START and r["loss_after_jump"] is not None \
        and 0 <= r["loss_after_jump"] < ALLOWED and bool(r["relock"])
    print(f"seed {args.seed} {args.jump} CPR_CTRL {args.cpr_ctrl if args.cpr_ctrl is None else hex(args.cpr_ctrl)}: "
          f"lock at {r['first_track']}, losses {r['losses']}, {r['loss_after_jump']} words after the first jump "
          f"(allowed {ALLOWED}), relock {r['relock']}, {'pass' if ok else 'FAIL'}, {time.time() - began:.0f} s")
    print(r["states"])
    if args.out:
        Path(args.out).write_text(json.dumps(r, indent=1))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
