#!/usr/bin/env python3
import argparse
import json
import math
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import targets_16qam  # noqa: E402
from dsc_model import channel, cpr, eqchain, floatchain, widths  # noqa: E402
from dsc_model.chain import reset_values  # noqa: E402

SIZES = targets_16qam.SIZES
OFFSET_HZ = targets_16qam.OFFSET_HZ
SLIP_LIMIT = 1e-7
THRESHOLD = 1.2e-2
# Es/N0 of the threshold BER: theory in QPSK, the floating-point chain of
# make targets-16qam in 16QAM (14.25 dB at 16/256, 14.08 dB at full size)
THRESHOLD_DB = {"qpsk": {"reduced": None, "full": None}, "16qam": {"reduced": 14.25, "full": 14.08}}
QPSK_DD_BLOCK = 60
# one LLR step per output LSB, so no sign is lost to the rounding of the scale
QPSK_LLR_SCALE = 0x0400_0400
# from the matched-filter start the full-size QPSK equalizer needs about 5,000
# words at 8 dB, so both formats count from word 6,000 on
SETTLED_WORDS = {"qpsk": 6000, "16qam": 6000}
MAX_LAG = 160
ALIGN_SYMBOLS = 2000


def qpsk_threshold_db():
    """Es/N0 at which Q(sqrt(Es/N0)) is the threshold BER."""
    low, high = 0.0, 15.0
    for _ in range(60):
        middle = (low + high) / 2.0
        if floatchain.ber_qpsk(middle) > THRESHOLD:
            low = middle
        else:
            high = middle
    return (low + high) / 2.0


def threshold_db(modulation, size):
    if modulation == "qpsk":
        return qpsk_threshold_db()
    return THRESHOLD_DB[modulation][size]


def qpsk_registers(N, cd, window):
    # FE_GAIN stays at reset, because EQ_STEP and the singularity threshold of
    # EQ_SING hold for the reset input level. With FE_GAIN 0x2000 the check
    # re-seeded the bank after the DD commit and the equalizer stayed in CMA.
    start = reset_values(N)
    start.update({
        "CD_VALUE": int(cd) & 0x3FFFF,
        "CD_DELTA": int(round(OFFSET_HZ * N / 64e9)) & 0xFFF,
        "FOE_NCO": int(round(OFFSET_HZ * 2**20 / 32e9)) & 0xF_FFFF,
        "FOE_CTRL": 0x0602,
        "EQ_CTRL": 1,
        "DEMAP_SCALE": QPSK_LLR_SCALE,
    })
    start["CPR_CTRL"] = start["CPR_CTRL"] & ~0x300 | window << 8
    # TRACK stays clear, as in the 16QAM set: with FOE_CTRL 0x4A01 from the DD
    # commit the estimate moved from the provisioned 150 MHz to 87 to 125 MHz
    # at full size and 8.07 dB, and the carrier recovery slipped
    decision = dict(start)
    decision["EQ_CTRL"] = 2
    return {0: start, QPSK_DD_BLOCK: decision}


def registers(modulation, N, cd, window):
    if modulation == "qpsk":
        return qpsk_registers(N, cd, window)
    configs = targets_16qam.chain_registers(N, cd)
    for values in configs.values():
        values["CPR_CTRL"] = values["CPR_CTRL"] & ~0x300 | window << 8
    return configs


def used_bits(modulation):
    return 2 if modulation == "qpsk" else 4


def alignment(decided, sent, modulation):
    """Source polarization and symbol lag with the fewest errors over any quarter turn."""
    start = decided.shape[0] - ALIGN_SYMBOLS
    points = channel.map_bits(decided[start:], modulation)
    used = used_bits(modulation)
    best = None
    for source in range(2):
        for lag in range(-MAX_LAG, MAX_LAG):
            index = np.arange(start, decided.shape[0]) - lag
            if index.min() < 0 or index.max() >= sent.shape[1]:
                continue
            for quarter in range(4):
                turned = widths.decide(points * 1j**quarter, modulation)
                errors = int(np.count_nonzero(turned != sent[source, index, :used]))
                if best is None or errors < best[0]:
                    best = (errors, source, lag)
    return best[1], best[2]


def segment(job):
    """Slips, errors and CPR_SLIP events of one record, counted from its settled word on."""
    modulation, size, window, esn0_db, words, seed = job
    P, N = SIZES[size]
    cd = targets_16qam.reference_cd(P, N)
    began = time.time()
    config = channel.reference_channel(modulation, esn0_db=esn0_db, cd_ps_nm=cd)
    out = channel.generate(config, words, P, seed=seed)
    # only the ADC words and the sent bits are kept, to hold four records in memory at once
    adc, sent_bits = out.adc, out.bits
    del out
    result = eqchain.ChainModel(P, N).run(adc, registers(modulation, N, cd, window), ())
    del adc
    syms = P // 2
    used = used_bits(modulation)
    coin = np.random.default_rng(seed).integers(0, 2, result.llr.shape)
    decided = np.where(result.llr == 0, coin, (result.llr < 0).astype(np.int64)).astype(np.uint8)
    first = SETTLED_WORDS[modulation] * syms
    row = {"seed": seed, "words": words, "symbols": 0, "slips": 0, "errors": 0, "bits": 0}
    for pol in range(2):
        bits = decided[:, pol * syms:(pol + 1) * syms, :used].reshape(-1, used)
        source, lag = alignment(bits, sent_bits, modulation)
        stop = min(bits.shape[0], sent_bits.shape[1] + lag)
        kept = np.arange(max(first, lag), stop)
        sent = sent_bits[source, kept - lag, :used][None]
        errors, changes = widths.quadrant_aligned_errors(sent, bits[kept][None], modulation)
        _, initial = widths.quadrant_aligned_errors(sent[:, :widths.SEGMENT], bits[kept[:widths.SEGMENT]][None], modulation)
        row["slips"] += changes - initial
        row["errors"] += errors
        row["bits"] += kept.size * used
        row["symbols"] += kept.size
    # the event of a word comes a few ticks before its LLR word leaves
    settled_tick = eqchain.Timing(P, N).llr_tick + SETTLED_WORDS[modulation]
    row["events"] = sum(1 for _, name in result.events if name == "CPR_SLIP")
    row["events_settled"] = sum(1 for tick, name in result.events if name == "CPR_SLIP" and tick >= settled_tick)
    row["seconds"] = round(time.time() - began, 1)
    return row


def main():
    parser = argparse.ArgumentParser(
        description="Cycle slips of the whole chain model under the reference channel at 1 dB above threshold")
    parser.add_argument("--size", choices=SIZES, default="full")
    parser.add_argument("--format", choices=("qpsk", "16qam"), nargs="+", default=["qpsk", "16qam"])
    parser.add_argument("--window", type=int, choices=range(4), default=cpr.VV_WINDOW_RESET,
                        help="CPR_CTRL.VV_WINDOW")
    parser.add_argument("--symbols", type=float, default=1e7, help="symbols counted after lock over both polarizations")
    parser.add_argument("--segments", type=int, default=4, help="records, each from reset")
    parser.add_argument("--esn0", type=float, help="Es/N0 in dB instead of 1 dB above the threshold")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/targets_slips_chain.json")
    args = parser.parse_args()

    P, N = SIZES[args.size]
    syms = P // 2
    began = time.time()
    jobs = []
    points = {}
    for modulation in args.format:
        esn0_db = args.esn0 if args.esn0 is not None else threshold_db(modulation, args.size) + 1.0
        points[modulation] = esn0_db
        counted = math.ceil(args.symbols / 2 / syms / args.segments)
        margin = 2 * MAX_LAG // syms + 2
        words = SETTLED_WORDS[modulation] + counted + margin + eqchain.Timing(P, N).llr_tick + 1
        for s in range(args.segments):
            jobs.append((modulation, args.size, args.window, esn0_db, words, 1000 * args.seed + s))

    rows = {modulation: [] for modulation in args.format}
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for job, row in zip(jobs, pool.map(segment, jobs)):
            rows[job[0]].append(row)
            print(f"{job[0]} seed {row['seed']}: {row['slips']} slips, {row['events_settled']} CPR_SLIP after the"
                  f" settled word ({row['events']} from reset), BER {row['errors'] / row['bits']:.3e}"
                  f" in {row['symbols']} symbols, {row['seconds']:.0f} s", flush=True)

    summary = {"size": args.size, "window": args.window, "seconds": round(time.time() - began), "formats": {}}
    failed = []
    for modulation, found in rows.items():
        total = {key: sum(row[key] for row in found) for key in ("symbols", "slips", "errors", "bits", "events_settled")}
        total["esn0_db"] = points[modulation]
        total["segments"] = found
        summary["formats"][modulation] = total
        print(f"{modulation}: {total['slips']} slips in {total['symbols']} symbols at {points[modulation]:.2f} dB,"
              f" {args.size} size, VV_WINDOW {args.window}, BER {total['errors'] / total['bits']:.3e},"
              f" {total['events_settled']} CPR_SLIP events (limit {SLIP_LIMIT:g} per symbol)")
        if total["symbols"] < args.symbols:
            failed.append(f"{modulation}: {total['symbols']} symbols counted, fewer than {args.symbols:g}")
        if total["symbols"] < 1e7:
            failed.append(f"{modulation}: fewer than 1e7 symbols counted")
        if total["slips"] > SLIP_LIMIT * total["symbols"]:
            failed.append(f"{modulation}: {total['slips']} slips in {total['symbols']} symbols, above the limit")
    print(f"run time {summary['seconds']} s")
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(summary, indent=1))
    for reason in failed:
        print(f"FAIL: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
