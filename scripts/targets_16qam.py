#!/usr/bin/env python3
import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv"))

from dsc_model import channel, cpr, eqchain, floatchain, widths  # noqa: E402
from dsc_model.chain import reset_values  # noqa: E402

SIZES = {"reduced": (16, 256), "full": (160, 2048)}
OFFSET_HZ = 150e6
DEMAP_SCALE = 512
RDE_BLOCK = 500
SETTLED_SYMBOLS = 24000
ALIGN_SYMBOLS = 2000
MAX_LAG = 160
THRESHOLD = 1.2e-2
PENALTY_LIMIT_DB = 0.5
SLIP_LIMIT = 1e-7
# the float CD response is centred on the exact offset, with an overlap that holds 25,000 ps/nm
FLOAT_N = 1024
# the float search averages over as many symbols as the block's window of 2·HB + 1 groups
FLOAT_BPS_WINDOW = cpr.GROUP * (2 * cpr.BPS_HALF + 1)
EQ_MODE_16QAM = 3
EQ_QAM_DD = 1 << 2


def reference_cd(P, N):
    if P == 160:
        return 25_000.0
    return float(int(channel.max_cd_for_overlap(N - 10 * P) // 100) * 100)


def gain_shift(N):
    # about 500 words of averaging at either size
    return 4 if N == 256 else 7


def eq_step(regs, mu_cma, mu_dd):
    """EQ_STEP with new step shifts and every other field, the leak among them, as in regs."""
    return regs["EQ_STEP"] & ~0x1F1F | mu_cma | mu_dd << 8


def chain_registers(N, cd, track="dd"):
    # the levels stay 0, so they are those of the 16qam format: 57, and 13.2 a^2 for the cma radius.
    # MU_CMA is one below reset, which had not converged 16qam by block 400, and
    # returns to reset for rde, whose ber at 15 db was lower than at the cma step.
    # the 16qam mode waits for block 500 because a singularity re-seed near block
    # 330 (16 db, seed 3) left the re-seeded output too little cma time before
    # block 400. With QAM_DD the mode takes grid decisions at MU_DD 2, because the
    # radius error lets the full-size equalizer drift off the rotating polarization.
    # TRACK stays clear after the rde commit because the tracking foe slipped the
    # phase search on 16qam at 15 to 19.5 db.
    # a demapper scale of 1/2 is near 4 d / sigma^2 at the threshold, so only
    # |D| <= 1 gives a zero llr. The reset scale of 1/16 zeroes |D| < 8, and the
    # coin that decides those bits raised the ber.
    start = reset_values(N)
    start.update({
        "CD_VALUE": int(cd) & 0x3FFFF,
        "CD_DELTA": int(round(OFFSET_HZ * N / 64e9)) & 0xFFF,
        "FOE_NCO": int(round(OFFSET_HZ * 2**20 / 32e9)) & 0xF_FFFF,
        "FOE_CTRL": 0x0602,
        "EQ_CTRL": 1,
        "EQ_STEP": eq_step(start, 2, 4),
        "DEMAP_CTRL": 1,
        "DEMAP_SCALE": DEMAP_SCALE | DEMAP_SCALE << 16,
        "CPR_CTRL": 0x3 | gain_shift(N) << 4,
    })
    rde = dict(start)
    modes = {"dd": EQ_MODE_16QAM | EQ_QAM_DD, "rde": EQ_MODE_16QAM, "cma": 1}
    rde.update({"EQ_CTRL": modes[track], "EQ_STEP": eq_step(start, 3, 2 if track == "dd" else 4), "FOE_CTRL": 0x0602})
    return {0: start, RDE_BLOCK: rde}


def model_bits(out, P, N, cd, track="dd"):
    result = eqchain.ChainModel(P, N).run(out.adc, chain_registers(N, cd, track), ())
    syms = P // 2
    coin = np.random.default_rng(0).integers(0, 2, result.llr.shape)
    decided = np.where(result.llr == 0, coin, (result.llr < 0).astype(np.int64)).astype(np.uint8)
    bits = np.stack([decided[:, pol * syms:(pol + 1) * syms].reshape(-1, 4) for pol in range(2)])
    slip_events = sum(1 for _, name in result.events if name == "CPR_SLIP")
    return bits, slip_events


def phase_search(symbols, chunk=40000, margin=64):
    """floatchain.blind_phase_search in pieces, to keep the trial arrays of a full-size record small.

    Each piece is searched with a margin of symbols on both sides, wider than
    the window, so every kept phase is the one of the whole record up to a
    quarter turn, which the final unwrapping removes.
    """
    count = symbols.shape[-1]
    pieces = []
    for begin in range(0, count, chunk):
        low = max(0, begin - margin)
        high = min(count, begin + chunk + margin)
        phase = floatchain.blind_phase_search(symbols[..., low:high], window=FLOAT_BPS_WINDOW)
        pieces.append(phase[..., begin - low:begin - low + min(chunk, count - begin)])
    return floatchain.unwrap_quarter(np.concatenate(pieces, axis=-1))


def float_carrier(start, track):
    """Decisions and the total phase removed from each equalizer output."""
    symbols = np.concatenate([start, track], axis=1)
    symbols = symbols / np.sqrt(np.mean(np.abs(symbols[:, -SETTLED_SYMBOLS:]) ** 2, axis=1, keepdims=True))
    offset = floatchain.fourth_power_offset(symbols[:, symbols.shape[1] // 2:])
    symbols = floatchain.nco(symbols, offset)
    phase = phase_search(symbols)
    total = 2.0 * np.pi * offset * np.arange(symbols.shape[1]) + phase
    return channel.hard_decision(symbols * np.exp(-1j * phase), "16qam"), total


def float_bits(out, P, cd, track="dd"):
    pols = floatchain.frontend(channel.adc_to_lanes(out.adc))
    pols = floatchain.cd_compensate(pols, FLOAT_N, FLOAT_N // 2, cd_ps_nm=cd, delta_bins=OFFSET_HZ * FLOAT_N / 64e9, matched=True)
    pols = pols / np.sqrt(np.mean(np.abs(pols) ** 2))

    # cma then rde from the centre spike
    equalizer = floatchain.Equalizer()
    split = 2 * 10 * RDE_BLOCK * (P // 2)
    start = equalizer.adapt(pols[:, :split], "cma", 1e-3, radius=1.32)
    converged = equalizer.h.copy()
    bits, total = float_carrier(start, equalizer.adapt(pols[:, split:], "rde", 5e-4))
    if track != "dd":
        return bits

    # a second pass from the cma taps decides on the grid with the carrier phase
    # that the first pass found over the whole record, an ideal phase reference
    equalizer.h = converged
    return float_carrier(start, equalizer.adapt(pols[:, split:], "dd16", 5e-4, phases=total[:, split // 2:]))[0]


def alignment(decided, sent):
    """Source polarization and symbol lag with the fewest errors over any quarter turn."""
    start = decided.shape[0] - ALIGN_SYMBOLS
    points = channel.map_bits(decided[start:], "16qam")
    best = None
    for source in range(2):
        for lag in range(-MAX_LAG, MAX_LAG):
            index = np.arange(start, decided.shape[0]) - lag
            if index.min() < 0 or index.max() >= sent.shape[1]:
                continue
            for quarter in range(4):
                turned = channel.hard_decision(points * 1j**quarter, "16qam")
                errors = int(np.count_nonzero(turned != sent[source, index]))
                if best is None or errors < best[0]:
                    best = (errors, source, lag)
    return best[1], best[2]


def count(decided, sent, first):
    """Bit errors after the quadrant is resolved per segment of 256 symbols, later quadrant changes counted as slips."""
    errors = trials = slips = 0
    for pol in range(2):
        source, lag = alignment(decided[pol], sent)
        stop = min(decided.shape[1], sent.shape[1] + lag)
        kept = np.arange(max(first, lag), stop)
        sent_bits = sent[source, kept - lag][None]
        e, s = widths.quadrant_aligned_errors(sent_bits, decided[pol, kept][None], "16qam")
        _, initial = widths.quadrant_aligned_errors(sent_bits[:, :widths.SEGMENT], decided[pol, kept[:widths.SEGMENT]][None], "16qam")
        errors += e
        slips += s - initial
        trials += kept.size * 4
    return errors, trials, slips


def interval(errors, trials):
    low, high = floatchain.binomial_interval(errors, trials)
    return float(low), float(high)


def crossing(rows, key, bound=None):
    """Threshold Es/N0 from the measured BER, or from one end of its 99 % interval."""
    pick = (lambda r: r["ber"]) if bound is None else (lambda r: r["interval"][bound])
    curve = [(row["esn0_db"], pick(row[key]), 0) for row in rows]
    bers = [b for _, b, _ in curve]
    if not (min(bers) <= THRESHOLD <= max(bers)):
        return float("nan")
    return widths.required_esn0(curve, THRESHOLD)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--size", choices=SIZES, default="reduced")
    parser.add_argument("--words", type=int, default=10000)
    parser.add_argument("--points", type=float, nargs="+", default=[14.0, 15.0, 16.0, 17.0, 18.0])
    parser.add_argument("--slip-words", type=int, default=12000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--track", choices=("dd", "rde", "cma"), default="dd",
                        help="equalizer error from block 500: 16QAM grid decisions (QAM_DD) in both chains,"
                             " or radius or CMA in the bit-accurate chain against the radius in floating point")
    parser.add_argument("--rotation", type=float, help="polarization rotation in rad/s instead of the reference channel's")
    parser.add_argument("--out", default="build/targets_16qam.json")
    args = parser.parse_args()

    P, N = SIZES[args.size]
    cd = reference_cd(P, N)
    changes = {} if args.rotation is None else {"rotation_rad_s": args.rotation}
    first = args.words * P // 2 - SETTLED_SYMBOLS
    rows = []
    for k, esn0_db in enumerate(args.points):
        began = time.time()
        config = channel.reference_channel("16qam", esn0_db=esn0_db, cd_ps_nm=cd, **changes)
        out = channel.generate(config, args.words, P, seed=args.seed + k)
        row = {"esn0_db": esn0_db}
        for name, bits in (("model", model_bits(out, P, N, cd, args.track)[0]),
                           ("float", float_bits(out, P, cd, args.track))):
            errors, trials, slips = count(bits, out.bits, first)
            row[name] = {"errors": errors, "bits": trials, "ber": errors / trials,
                         "interval": interval(errors, trials), "quadrant_changes": slips}
        rows.append(row)
        print(f"Es/N0 {esn0_db:5.2f} dB  model {row['model']['ber']:.3e} ({row['model']['errors']}/{row['model']['bits']})"
              f"  float {row['float']['ber']:.3e} ({row['float']['errors']}/{row['float']['bits']})"
              f"  {time.time() - began:.0f} s", flush=True)

    model_db = crossing(rows, "model")
    float_db = crossing(rows, "float")
    penalty_db = model_db - float_db
    # the chain with the higher BER bound needs the higher Es/N0
    penalty_range = (crossing(rows, "model", 0) - crossing(rows, "float", 1),
                     crossing(rows, "model", 1) - crossing(rows, "float", 0))
    print(f"penalty 99 % range {penalty_range[0]:.2f} to {penalty_range[1]:.2f} dB")
    print(f"threshold Es/N0: model {model_db:.2f} dB, float {float_db:.2f} dB, penalty {penalty_db:.2f} dB"
          f" (limit {PENALTY_LIMIT_DB} dB), {args.size} size, {SETTLED_SYMBOLS} symbols per polarization and point")

    # slips 1 dB above the float threshold
    slip = None
    if not math.isnan(float_db):
        config = channel.reference_channel("16qam", esn0_db=float_db + 1.0, cd_ps_nm=cd, **changes)
        out = channel.generate(config, args.slip_words, P, seed=args.seed + 100)
        bits, events = model_bits(out, P, N, cd, args.track)
        settled = (10 * RDE_BLOCK + 1000) * (P // 2)
        errors, trials, changes = count(bits, out.bits, settled)
        symbols = trials // 4
        slip = {"esn0_db": float_db + 1.0, "symbols": symbols, "quadrant_changes": changes,
                "slip_events": events, "errors": errors}
        print(f"slips at {float_db + 1.0:.2f} dB: {changes} quadrant changes, {events} CPR_SLIP events"
              f" in {symbols} symbols (limit {SLIP_LIMIT:g} per symbol over 1e7 symbols)")

    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps({"size": args.size, "cd_ps_nm": cd, "rows": rows, "model_db": model_db,
                                          "float_db": float_db, "penalty_db": penalty_db,
                                          "penalty_range_db": penalty_range, "slips": slip}, indent=1))

    failed = []
    if math.isnan(penalty_db):
        failed.append("a chain does not cross the threshold BER within the points")
    elif penalty_db > PENALTY_LIMIT_DB:
        failed.append(f"penalty {penalty_db:.2f} dB above {PENALTY_LIMIT_DB} dB")
    # the count over 1e7 symbols is make targets-slips; here any slip of the chain fails
    if slip is None or slip["symbols"] == 0:
        failed.append("slips not counted")
    elif slip["quadrant_changes"] > SLIP_LIMIT * slip["symbols"]:
        failed.append(f"{slip['quadrant_changes']} slips of the chain in {slip['symbols']} symbols")
    for reason in failed:
        print(f"FAIL: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
