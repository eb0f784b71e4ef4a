#!/usr/bin/env python3
"""Penalty of each width and decimation of the chain against the floating-point chain."""

import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv"))

from dsc_model import widths as wd  # noqa: E402

SWEEPS = {
    "fe_w": (8, 9, 10, 11, 12),
    "dc_w": (9, 10, 11, 12, 13),
    "skew_w": (9, 10, 11, 12, 13),
    "skew_tap_w": (7, 8, 9, 10, 11, 12),
    "iq_coef_w": (10, 12, 14, 16, 18),
    "gain_w": (10, 12, 14, 16, 18),
    "fft_int_w": (12, 13, 14, 15, 16),
    "fft_out_w": (12, 13, 14, 15, 16),
    "twiddle_w": (9, 10, 11, 12, 13, 14),
    "coef_w": (9, 10, 11, 12, 13, 14),
    "phase_w": (12, 13, 14, 15, 16, 18),
    "psi_w": (8, 9, 10, 11, 12, 13),
    "spec_w": (12, 13, 14, 15, 16),
    "cd_w": (8, 9, 10, 11, 12),
}

LABELS = {
    "fe_w": "FE output (DSC_FE_W)",
    "dc_w": "DC-removed sample y",
    "skew_w": "skew output z",
    "skew_tap_w": "skew taps",
    "iq_coef_w": "IQ coefficients a, b, c",
    "gain_w": "manual gain",
    "fft_int_w": "forward internal",
    "fft_out_w": "forward output",
    "twiddle_w": "twiddle table",
    "coef_w": "H_CD coefficient",
    "phase_w": "H_CD phase terms",
    "psi_w": "H_CD phase address",
    "spec_w": "H multiply output, inverse in",
    "cd_w": "inverse output (DSC_CD_W)",
}


def sweep(setup, names):
    _, floor_band = setup.measure(wd.widest())
    print(f"floor with every width 4 bits wider: {floor_band:.2f} dB in band")
    print()
    header = ("width", "value", "SNR full", "SNR band", "penalty", "own SNR", "own pen")
    print(f"{header[0]:32s} {header[1]:>5s} {header[2]:>9s} {header[3]:>9s} {header[4]:>8s} {header[5]:>8s} {header[6]:>8s}")
    for name in names:
        for value in SWEEPS[name]:
            full, band = setup.measure(wd.SHIPPED.varied(**{name: value}))
            own = wd.snr_of(wd.own_error(setup, name, value, floor_band))
            mark = "*" if value == wd.shipped_value(name) else " "
            print(
                f"{LABELS[name]:32s} {value:4d}{mark} {full:9.2f} {band:9.2f} {wd.penalty_db(band, wd.SNR_OP_DB):8.4f}"
                f" {own:8.2f} {wd.penalty_db(own, wd.SNR_OP_DB):8.4f}"
            )
        print()


def budget(setup):
    full, band = setup.measure(wd.SHIPPED)
    _, wide_band = setup.measure(wd.widest())
    print(f"P = {setup.P}, N = {setup.N}, CD = {setup.cd} ps/nm, operating point {wd.SNR_OP_DB} dB")
    print(f"shipped widths: SNR full band {full:.2f} dB, in band {band:.2f} dB, penalty {wd.penalty_db(band):.4f} dB")
    print(f"every width 4 bits wider: in band {wide_band:.2f} dB, penalty {wd.penalty_db(wide_band):.4f} dB")
    print()
    print(f"{'width':32s} {'shipped':>7s} {'own SNR':>8s} {'own penalty':>11s}")
    groups = {unit: 0.0 for unit in wd.SHARE_DB}
    for name in wd.NAMES:
        power = wd.own_error(setup, name, wd.shipped_value(name), wide_band)
        group = "front end" if name in wd.FRONT_END else "CD compensation"
        groups[group] += power
        print(f"{LABELS[name]:32s} {wd.shipped_value(name):7d} {wd.snr_of(power):8.2f} {wd.penalty_db(wd.snr_of(power)):11.4f}")
    print()
    print(f"{'unit':16s} {'own SNR':>8s} {'penalty':>8s} {'share':>6s}")
    for group, power in groups.items():
        snr = wd.snr_of(power)
        print(f"{group:16s} {snr:8.2f} {wd.penalty_db(snr):8.4f} {wd.SHARE_DB[group]:6.2f}")
    print(f"{'total':16s} {band:8.2f} {wd.penalty_db(band):8.4f} {sum(wd.SHARE_DB.values()):6.2f}")


# widths whose own penalty one or more bits narrower stays at or below 0.001 dB
TRIMMED = {"iq_coef_w": 12, "gain_w": 12, "fft_out_w": 13, "coef_w": 10, "phase_w": 14, "psi_w": 10}


# front-end and CD trims, each alone and together
TRIMS = {"skew_w": 10, "coef_w": 10, "phase_w": 14, "psi_w": 10}


def trimmed(setup):
    print(f"P = {setup.P}, N = {setup.N}, CD = {setup.cd} ps/nm, operating point {wd.SNR_OP_DB} dB")
    print(f"{'widths':24s} {'SNR full':>9s} {'SNR band':>9s} {'penalty':>8s} {'FE own':>8s} {'CD own':>8s}")
    rows = [("shipped", {})] + [(f"{name} = {value}", {name: value}) for name, value in TRIMS.items()]
    rows += [("trims together", TRIMS), ("trims and findings", {**TRIMMED, **TRIMS})]
    for label, changes in rows:
        w = wd.SHIPPED.varied(**changes)
        full, band = setup.measure(w)
        units, _ = wd.unit_errors(setup, w)
        own = [wd.penalty_db(wd.snr_of(units[unit])) for unit in ("front end", "CD compensation")]
        print(f"{label:24s} {full:9.2f} {band:9.2f} {wd.penalty_db(band):8.4f} {own[0]:8.4f} {own[1]:8.4f}")
    print("shares: " + ", ".join(f"{unit} {share} dB" for unit, share in wd.SHARE_DB.items()))
    print("findings: " + ", ".join(f"{name} = {value}" for name, value in TRIMMED.items()))


def loading(size, seed, cd):
    print(f"{'FE rms':>6s} {'SNR full':>9s} {'SNR band':>9s} {'penalty':>8s}")
    for rms in (32.0, 45.0, 64.0, 90.0, 128.0, 181.0, 256.0):
        full, band = wd.StudyCase(size, seed, fe_rms=rms, cd=cd).measure(wd.SHIPPED)
        print(f"{rms:6.0f} {full:9.2f} {band:9.2f} {wd.penalty_db(band):8.4f}")


# skew filter configurations: label, tap count, unrounded taps, width changes
SKEW_DESIGNS = {
    "windowed sinc": wd.windowed_sinc_gains,
    "least squares": lambda d, count: wd.fe_unit.skew_gains(d, count),
}
SKEW_CONFIGS = [
    ("windowed sinc", 7, {"skew_tap_w": 12}),
    ("windowed sinc", 5, {"skew_tap_w": 12}),
    ("windowed sinc", 4, {"skew_tap_w": 12}),
    ("least squares", 7, {"skew_tap_w": 12}),
    ("least squares", 5, {"skew_tap_w": 12}),
    ("least squares", 4, {"skew_tap_w": 12}),
    ("least squares", 5, {"skew_tap_w": 8}),
    ("least squares", 5, {"skew_tap_w": 9}),
    ("least squares", 5, {"skew_tap_w": 10}),
    ("least squares", 5, {"skew_tap_w": 11}),
    ("least squares", 5, {"skew_tap_w": 13}),
    ("least squares", 5, {"skew_tap_w": 12, "dc_w": 10}),
    ("least squares", 5, {"skew_tap_w": 12, "skew_w": 10}),
    ("least squares", 5, {"skew_tap_w": 12, "dc_w": 10, "skew_w": 10}),
    ("least squares", 5, {"skew_tap_w": 10, "dc_w": 10}),
    ("least squares", 5, {"skew_tap_w": 10, "dc_w": 10, "skew_w": 10}),
    ("least squares", 5, {"skew_tap_w": 9, "skew_w": 10}),
]


SKEW_CASES = {}


def skew_point(job):
    size, seed, index, code = job
    design, count, changes = SKEW_CONFIGS[index]
    if (size, seed) not in SKEW_CASES:
        SKEW_CASES[(size, seed)] = wd.StudyCase(size, seed)
    case = SKEW_CASES[(size, seed)]
    function = SKEW_DESIGNS[design]
    return job, wd.skew_error(case, code, wd.SHIPPED.varied(**changes), lambda d: function(d, count))


def skew(size, seed, jobs, names=None):
    shipped = {"skew_tap_w": wd.SHIPPED.skew_tap_w}
    chosen = [
        i for i, (design, count, changes) in enumerate(SKEW_CONFIGS)
        if names is None or set(names) & set(changes) - {"skew_tap_w"} or (design, count, changes) == ("least squares", 5, shipped)
    ]
    work = [(size, seed, i, code) for i in chosen for code in wd.SKEW_CODES]
    with multiprocessing.Pool(jobs) as pool:
        results = {(job[2], job[3]): snr for job, snr in pool.map(skew_point, work, chunksize=8)}
    case = wd.StudyCase(size, seed)
    share = wd.SHARE_DB["front end"]
    print(f"front end against an exact delay, P = {case.P}, {case.adc.shape[0]} words, every lane at one code,"
          f" codes {wd.SKEW_CODES[0]} to {wd.SKEW_CODES[-1]}, operating point {wd.SNR_OP_DB} dB, share {share} dB")
    print(f"{'taps':14s} {'count':>5s} {'widths':42s} {'code 0 SNR':>10s} {'worst SNR':>9s} {'at code':>7s}"
          f" {'worst pen':>9s} {'mean pen':>8s} {'fits':>4s}")
    for index in chosen:
        design, count, changes = SKEW_CONFIGS[index]
        snrs = {code: results[(index, code)] for code in wd.SKEW_CODES}
        worst = min(snrs, key=snrs.get)
        worst_pen = wd.penalty_db(snrs[worst])
        mean_pen = float(np.mean([wd.penalty_db(v) for v in snrs.values()]))
        label = ", ".join(f"{k} = {v}" for k, v in changes.items())
        print(f"{design:14s} {count:5d} {label:42s} {snrs[0]:10.2f} {snrs[worst]:9.2f} {worst:7d}"
              f" {worst_pen:9.4f} {mean_pen:8.4f} {'yes' if worst_pen <= share else 'no':>4s}")


CARRIER_SWEEPS = {
    "eq_w": (7, 8, 9, 10),
    "table_w": (7, 8, 9, 10),
    "group": (2, 4, 8),
    "window_half": (1, 2, 3, 4, 5, 7, 14),
    "bps_half": (2, 3, 4, 5, 6),
    "clamp": (31, 63, 127, 255, 511),
    "scale_w": (4, 6, 8, 12),
    "tap_w": (5, 6, 7, 8, 10, 11, 12),
    "trial_w": (7, 8, 9, 10, 12),
    "llr_in_w": (6, 7, 8, 9, 10),
}

CARRIER_LABELS = {
    "eq_w": "EQ bus (DSC_EQ_W)",
    "table_w": "derotation table address",
    "group": "CPR group, symbols",
    "window_half": "Viterbi-Viterbi window, groups each side",
    "bps_half": "phase-search window, groups each side",
    "clamp": "BPS distance clamp",
    "scale_w": "demapper scale",
    "tap_w": "MIMO taps (DSC_MIMO_TAP_W)",
    "trial_w": "BPS trial entries",
    "llr_in_w": "demapper input",
}

# the Viterbi-Viterbi has no distance and the QPSK decision no amplitude,
# and 16QAM runs the phase search, not the Viterbi-Viterbi window
QPSK_WIDTHS = ("eq_w", "table_w", "group", "window_half", "llr_in_w")
MIMO_WIDTHS = ("tap_w", "eq_w")


def carrier_point(job):
    kind, modulation, size, seed, changes = job
    case = (wd.MimoCase if kind == "mimo" else wd.CarrierCase)(modulation, size, seed)
    if changes is None:
        return job, case.curve()
    return job, case.curve(wd.CARRIER_SHIPPED.varied(**changes))


def carrier(kind, modulation, size, seed, names, jobs):
    if kind == "mimo":
        names = [n for n in names if n in MIMO_WIDTHS]
    else:
        names = [n for n in names if n != "tap_w" and (n in QPSK_WIDTHS if modulation == "qpsk" else n != "window_half")]
    configs = [None, {}]
    if kind == "carrier":
        configs.append({"nearest": True})
    for name in names:
        configs += [{name: v} for v in CARRIER_SWEEPS[name] if v != getattr(wd.CARRIER_SHIPPED, name)]
    work = [(kind, modulation, size, seed, c) for c in configs]
    with multiprocessing.Pool(jobs) as pool:
        results = dict((repr(job[4]), curve) for job, curve in pool.map(carrier_point, work))

    P, words = wd.CARRIER_SIZES[size]
    path = "MIMO and carrier path" if kind == "mimo" else "carrier path"
    print(f"{path}, {modulation}, P = {P}, {words} words, seed {seed}, threshold BER {wd.BER_THRESHOLD}")
    float_req = wd.required_esn0(results[repr(None)])
    shipped_req = wd.required_esn0(results[repr({})])

    def show(label, value, mark, curve):
        req = wd.required_esn0(curve)
        bers = " ".join(f"{ber:.3e}" for _, ber, _ in curve)
        slips = sum(s for _, _, s in curve)
        print(f"{label:30s} {value:>5s}{mark} {bers}  {slips:5d} {req:8.3f} {req - shipped_req:8.3f} {req - float_req:8.3f}")

    points = " ".join(f"{e:9.2f}" for e in wd.ESN0_POINTS[modulation])
    print(f"{'width':30s} {'value':>6s} {points}  {'slips':>5s} {'Es/N0':>8s} {'penalty':>8s} {'to float':>8s}")
    show("float chain", "-", " ", results[repr(None)])
    show("shipped", "-", " ", results[repr({})])
    if kind == "carrier":
        show("shipped, nearest point", "-", " ", results[repr({"nearest": True})])
    for name in names:
        for value in CARRIER_SWEEPS[name]:
            shipped = value == getattr(wd.CARRIER_SHIPPED, name)
            curve = results[repr({})] if shipped else results[repr({name: value})]
            show(CARRIER_LABELS[name], str(value), "*" if shipped else " ", curve)
        print()


ACQ_SWEEPS = {
    "matrix_w": (9, 10, 11, 12, 13, 14),
    "scale_w": (10, 12, 14, 16, 18),
    "det_w": (10, 12, 14, 16, 18),
    "iterations": (8, 10, 12, 14, 16, 18),
    "power_w": (6, 8, 10, 12, 14),
}

ACQ_LABELS = {
    "matrix_w": "tone matrix components",
    "scale_w": "scaled matrix parts",
    "det_w": "scaled determinant",
    "iterations": "CORDIC iterations",
    "power_w": "centroid components",
}


def acquisition(size, seed, esn0_db):
    """Error of θ and δ at each tone and timing width against the same arithmetic in floating point."""
    from dsc_model import channel as ch
    from dsc_model import timing as timing_model
    from dsc_model import tone as tone_model
    from dsc_model.chain import DscModel, Schedule, Sizes

    P, N = (160, 2048) if size == "full" else (16, 256)
    blocks = 64 if size == "full" else 256
    cd = int(ch.max_cd_for_overlap(N - 10 * P) // 100) * 100
    config = ch.reference_channel("16qam", esn0_db=esn0_db, cd_ps_nm=float(cd), rotation_rad_s=0.0)
    out = ch.generate(config, 10 * (blocks + 2), P, seed=seed)
    configs = {0: {"CD_VALUE": cd & 0x3_FFFF}}
    fe = DscModel(P, N).run(out.adc, configs)
    spectra = tone_model.block_spectra(P, N, fe.fe_x, fe.fe_y, Schedule(Sizes(P, N), configs), blocks)[1:]
    sizes = tone_model.Sizes(P, N)
    regs = Schedule(Sizes(P, N), configs).for_block(0)
    fields = tone_model.Fields(sizes, regs["TONE_CTRL"], regs["CD_DELTA"])

    turn = 65536 / (2 * np.pi)
    reference = np.array([np.angle(np.linalg.det(tone_model.wide_matrix_float(sizes, fields, x, y))) * turn for x, y in spectra])
    spread = np.std(np.angle(np.exp(1j * (reference - np.mean(reference)) / turn)) * turn)
    window = 16
    float_sums = np.array([tone_model.centroid_float(sizes, x, y, b + 1) for b, (x, y) in enumerate(spectra)])
    sums = float_sums[: len(spectra) // window * window].reshape(-1, window, 2).sum(axis=1)
    float_delta = sums[:, 1] / sums[:, 0]

    def theta_error(matrix_w=12, **phase):
        theta = []
        for x, y in spectra:
            wide = tone_model.matrices(sizes, fields, x, y, matrix_w)[1]
            theta.append(timing_model.phase_error(wide, **phase))
        difference = (np.array(theta) - reference + 32768) % 65536 - 32768
        return float(np.sqrt(np.mean(difference**2)))

    def delta_error(power_w=10):
        fixed_sums = np.array([tone_model.centroid_sums(sizes, x, y, b + 1, power_w) for b, (x, y) in enumerate(spectra)])
        grouped = fixed_sums[: len(spectra) // window * window].reshape(-1, window, 2).sum(axis=1)
        # the quotient before its rounding to whole bins, which adds 0.29 bin rms at every width
        return float(np.sqrt(np.mean((grouped[:, 1] / grouped[:, 0] - float_delta) ** 2)))

    print(f"P = {P}, N = {N}, 16QAM at {esn0_db} dB, CD {cd} ps/nm, {len(spectra)} blocks, seed {seed}")
    print(f"detector spread of θ in floating point: {spread:.0f} units rms per block")
    print(f"{'width':26s} {'value':>6s} {'θ error':>8s} {'to spread':>9s} {'δ error':>8s}")
    shipped = {"matrix_w": 12, "scale_w": 16, "det_w": 16, "iterations": 16, "power_w": 10}
    for name, values in ACQ_SWEEPS.items():
        for value in values:
            mark = "*" if value == shipped[name] else " "
            if name == "power_w":
                print(f"{ACQ_LABELS[name]:26s} {value:5d}{mark} {'':>8s} {'':>9s} {delta_error(value):8.3f}")
                continue
            theta = theta_error(**{name: value})
            ratio = 10 * np.log10(1 + (theta / spread) ** 2)
            print(f"{ACQ_LABELS[name]:26s} {value:5d}{mark} {theta:8.1f} {ratio:9.4f}")
        print()


LOOP_SWEEPS = {
    "tap_w": (8, 9, 10, 11, 12, 14),
    "bank_w": (16, 18, 20, 22, 24, 28),
    "error_w": (5, 6, 8, 10, 12, 14),
    "gradient_w": (12, 14, 16, 18, 20, 25),
    "rounding": ("half_up", "floor"),
    "groups": (1, 2, 4),
    "ph_w": (5, 6, 7, 8, 12),
    "window_w": (4, 6, 8, 10),
    "nco_w": (10, 12, 14, 16, 20),
    "step": {"16qam": (6, 7, 8, 9, 10), "qpsk": (2, 3, 4, 5, 6)},
    "group": (2, 4, 8),
    "window_half": (3, 7, 14),
    "clamp": (127, 255),
    "trial_w": (8, 9, 10, 12),
    "llr_in_w": (7, 8, 9, 10),
}

LOOP_LABELS = {
    "tap_w": "MIMO taps (DSC_MIMO_TAP_W)",
    "bank_w": "tap bank",
    "error_w": "adaptation error",
    "gradient_w": "gradient sum",
    "rounding": "update rounding",
    "groups": "gradient positions G",
    "ph_w": "phase bus (DSC_PH_W)",
    "window_w": "adaptation windows (DSC_WIN_W)",
    "nco_w": "NCO phase and frequency",
    "step": "step shift mu",
    "group": "CPR group, symbols",
    "window_half": "Viterbi-Viterbi window, groups each side",
    "bps_half": "phase-search window, groups each side",
    "clamp": "BPS distance clamp",
    "trial_w": "BPS trial entries",
    "llr_in_w": "demapper input",
}

# the rde error needs no phase and the qpsk chain has no distance or trials.
# the update rounding and G act on the gradient alike in both formats and the
# group is measured in 16qam on the carrier path, so the slower 16qam loop
# leaves them out
LOOP_SKIP = {"16qam": ("ph_w", "rounding", "groups", "group"), "qpsk": ("clamp", "trial_w")}


def loop_shipped(name, modulation, P=16):
    if name == "step":
        return wd.LOOP_STEP[modulation]
    if name == "gradient_w":
        return 25
    if name == "groups":
        return 4 if P >= 80 else 2
    if name in wd.CarrierWidths.__dataclass_fields__:
        return getattr(wd.CARRIER_SHIPPED, name)
    from dsc_model import eqchain

    return getattr(eqchain.SHIPPED, name)


def loop_config(changes):
    from dsc_model import eqchain

    if changes is None:
        return None
    loop, carrier, step = {}, {}, None
    for name, value in changes.items():
        if name == "step":
            step = value
        elif name == "llr_in_w":
            loop["demap_in_w"] = value
        elif name in wd.CarrierWidths.__dataclass_fields__ and name != "tap_w":
            carrier[name] = value
        else:
            loop[name] = value
    return wd.LoopConfig(eqchain.LoopWidths(**loop), wd.CARRIER_SHIPPED.varied(**carrier), step)


def loop_point(job):
    modulation, size, seed, changes = job
    case = wd.LoopCase(modulation, size, seed)
    return job, case.curve(loop_config(changes))


def loop(modulation, size, seed, names, jobs):
    names = [n for n in names if n in LOOP_SWEEPS and n not in LOOP_SKIP[modulation]]
    configs = [None, {}]
    for name in names:
        values = LOOP_SWEEPS[name][modulation] if name == "step" else LOOP_SWEEPS[name]
        configs += [{name: v} for v in values if v != loop_shipped(name, modulation)]
    work = [(modulation, size, seed, c) for c in configs]
    with multiprocessing.Pool(jobs) as pool:
        results = dict((repr(job[3]), curve) for job, curve in pool.map(loop_point, work))

    case = wd.LoopCase(modulation, size, seed)
    trials = case.trials()
    print(f"closed loop, {modulation}, P = {case.P}, N = {case.N}, {case.words} words, errors counted over"
          f" {trials} bits per point, seed {seed}, threshold BER {wd.BER_THRESHOLD}")
    float_req = wd.required_esn0(results[repr(None)])
    shipped_req = wd.required_esn0(results[repr({})])
    for label, key in (("float chain", repr(None)), ("shipped", repr({}))):
        low, high = wd.esn0_interval(results[key], trials)
        print(f"{label}: threshold {wd.required_esn0(results[key]):.3f} dB, 99 % interval {low:.3f} to {high:.3f} dB")

    def show(label, value, mark, curve):
        req = wd.required_esn0(curve)
        bers = " ".join(f"{ber:.3e}" for _, ber, _ in curve)
        slips = sum(s for _, _, s in curve)
        print(f"{label:30s} {value:>8s}{mark} {bers}  {slips:5d} {req:8.3f} {req - shipped_req:8.3f} {req - float_req:8.3f}")

    points = " ".join(f"{e:9.2f}" for e in wd.LOOP_POINTS[modulation])
    print(f"{'width':30s} {'value':>9s} {points}  {'slips':>5s} {'Es/N0':>8s} {'penalty':>8s} {'to float':>8s}")
    show("float chain", "-", " ", results[repr(None)])
    show("shipped", "-", " ", results[repr({})])
    for name in names:
        values = LOOP_SWEEPS[name][modulation] if name == "step" else LOOP_SWEEPS[name]
        for value in values:
            shipped = value == loop_shipped(name, modulation)
            curve = results[repr({})] if shipped else results[repr({name: value})]
            show(LOOP_LABELS[name], str(value), "*" if shipped else " ", curve)
        print()


# carrier-side trims in the closed loop, each alone and together
ADAPT_TRIMS = {"error_w": 8, "gradient_w": 18, "bank_w": 20}
LOOP_TRIMS = {
    "qpsk": [ADAPT_TRIMS, {"ph_w": 8}],
    "16qam": [ADAPT_TRIMS, {"ph_w": 8}, {"clamp": 127}],
}


def loop_trims(modulation, size, seed, jobs):
    singles = [{name: value} for trim in LOOP_TRIMS[modulation] for name, value in trim.items()]
    together = {name: value for trim in LOOP_TRIMS[modulation] for name, value in trim.items()}
    configs = [None, {}] + singles + [ADAPT_TRIMS, together]
    work = [(modulation, size, seed, c) for c in configs]
    with multiprocessing.Pool(jobs) as pool:
        results = [curve for _, curve in pool.map(loop_point, work, chunksize=1)]

    case = wd.LoopCase(modulation, size, seed)
    trials = case.trials()
    print(f"closed loop trims, {modulation}, P = {case.P}, N = {case.N}, {case.words} words, errors counted over"
          f" {trials} bits per point, seed {seed}, threshold BER {wd.BER_THRESHOLD}")
    float_req = wd.required_esn0(results[0])
    shipped_req = wd.required_esn0(results[1])
    points = " ".join(f"{e:9.2f}" for e in wd.LOOP_POINTS[modulation])
    print(f"{'configuration':52s} {points}  {'slips':>5s} {'Es/N0':>8s} {'99 % interval':>15s} {'penalty':>8s} {'to float':>8s}")
    labels = ["float chain", "shipped"] + [", ".join(f"{k} = {v}" for k, v in c.items()) for c in configs[2:]]
    for label, curve in zip(labels, results):
        req = wd.required_esn0(curve)
        low, high = wd.esn0_interval(curve, trials)
        bers = " ".join(f"{ber:.3e}" for _, ber, _ in curve)
        slips = sum(s for _, _, s in curve)
        print(f"{label:52s} {bers}  {slips:5d} {req:8.3f} {low:7.3f} {high:7.3f} {req - shipped_req:8.3f} {req - float_req:8.3f}")


def foe_table(modulation, size, seed, jobs):
    print(f"frequency estimator, {modulation}, P = 16, offset {wd.LOOP_OFFSET_HZ / 1e6:.0f} MHz,"
          f" {1 << wd.FOE_AVERAGE} words per estimate, Es/N0 {wd.LOOP_POINTS[modulation][0]} dB, seed {seed}")
    print(f"{'estimator':24s} {'value':>6s} {'estimates':>9s} {'mean (MHz)':>11s} {'rms (MHz)':>10s} {'to float rms (MHz)':>18s}")
    reference = wd.foe_errors(modulation, size, seed, est_w=None)
    rows = [("estimator word", str(v), {"est_w": v}) for v in (6, 8, 10, 12, 14)]
    rows += [("positions per word", str(v), {"taps": v}) for v in (1, 2, 4)]
    print(f"{'float':24s} {'-':>6s} {reference.size:9d} {reference.mean() / 1e6:11.3f} {np.sqrt(np.mean(reference ** 2)) / 1e6:10.3f}")
    for label, value, changes in rows:
        errors = wd.foe_errors(modulation, size, seed, **changes)
        mark = "*" if changes in ({"est_w": 12}, {"taps": 2}) else " "
        line = f"{label:24s} {value:>5s}{mark} {errors.size:9d} {errors.mean() / 1e6:11.3f} {np.sqrt(np.mean(errors ** 2)) / 1e6:10.3f}"
        if "est_w" in changes:
            line += f" {wd.rms_hz(errors - reference) / 1e6:18.3f}"
        print(line)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", choices=sorted(set(wd.SIZES) | set(wd.CARRIER_SIZES)), default="reduced")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument(
        "--table",
        choices=("sweep", "budget", "loading", "trimmed", "skew", "carrier", "mimo", "loop", "looptrims", "foe", "acquisition"),
        default="sweep",
    )
    parser.add_argument("--esn0", type=float, default=16.0, help="Es/N0 of the acquisition table")
    parser.add_argument("--modulation", choices=("16qam", "qpsk"), default="16qam")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cd", type=int, help="dispersion in ps/nm instead of the largest the overlap holds")
    parser.add_argument("--width", action="append", choices=sorted(set(SWEEPS) | set(CARRIER_SWEEPS) | set(LOOP_SWEEPS)), help="sweep only these widths")
    args = parser.parse_args()
    if args.table in ("loop", "looptrims", "foe"):
        size = args.size if args.size in wd.LOOP_SIZES else "reduced"
        if args.table == "looptrims":
            loop_trims(args.modulation, size, args.seed, args.jobs)
        elif args.table == "loop":
            loop(args.modulation, size, args.seed, args.width or list(LOOP_SWEEPS), args.jobs)
        else:
            foe_table(args.modulation, size, args.seed, args.jobs)
        return
    if args.table in ("carrier", "mimo"):
        size = args.size if args.size in wd.CARRIER_SIZES else "reduced"
        carrier(args.table, args.modulation, size, args.seed, args.width or list(CARRIER_SWEEPS), args.jobs)
        return
    if args.table == "acquisition":
        acquisition("full" if args.size == "full" else "reduced", args.seed, args.esn0)
        return
    if args.table == "loading":
        loading(args.size, args.seed, args.cd)
        return
    if args.table == "skew":
        skew(args.size if args.size in wd.SIZES else "reduced", args.seed, args.jobs, args.width)
        return
    setup = wd.StudyCase(args.size, args.seed, cd=args.cd)
    if args.table == "budget":
        budget(setup)
    elif args.table == "trimmed":
        trimmed(setup)
    else:
        print(f"P = {setup.P}, N = {setup.N}, CD = {setup.cd} ps/nm, operating point {wd.SNR_OP_DB} dB")
        sweep(setup, args.width or list(SWEEPS))


if __name__ == "__main__":
    main()
