"""Front end and CD compensation with every internal width as a parameter.

At the shipped widths every function here equals its counterpart in
frontend.py, fft.py and cd.py bit for bit. A width that is varied keeps the
headroom of its word and moves its LSB, so a word one bit wider has one more
fraction bit. Words that are not varied keep their shipped format, and the
value is rounded (half away from zero) or shifted where two formats meet.
"""

import contextlib
import math
from dataclasses import dataclass, fields as dc_fields, replace

import numpy as np

from . import adapt as adapt_unit
from . import channel
from . import cpr as cpr_unit
from . import demap as demap_unit
from . import fft as fft_unit
from . import fixed
from . import floatchain
from . import foe as foe_unit
from . import frontend as fe_unit
from . import mimo as mimo_unit

DC_DELAY = fe_unit.DC_DELAY


@dataclass(frozen=True)
class Widths:
    fe_w: int = 10            # FE bus, DSC_FE_W
    dc_w: int = 11            # DC-removed sample y
    skew_w: int = 10          # skew FIR output z, IQ input
    skew_tap_w: int = 9       # skew taps, 2 integer bits
    iq_coef_w: int = 16       # a, b, c, 2 integer bits
    gain_w: int = 16          # manual gain, 4 integer bits
    fft_int_w: int = None     # forward internal, IN_W + 4 when None
    fft_out_w: int = 14       # forward output, H multiply input
    twiddle_w: int = 12       # twiddle table and W_8 constant, 2 integer bits
    coef_w: int = 10          # H_CD coefficient, 2 integer bits
    phase_w: int = 14         # coefficient phase terms
    psi_w: int = 10           # phase address of the sine table
    spec_w: int = 14          # H multiply output, inverse input and internal
    cd_w: int = 10            # inverse output, DSC_CD_W

    @property
    def forward_internal(self):
        return self.fe_w + 4 if self.fft_int_w is None else self.fft_int_w

    def varied(self, **changes):
        return replace(self, **changes)


SHIPPED = Widths()
NAMES = [f.name for f in dc_fields(Widths)]


rnd = fft_unit.rnd
sat = fft_unit.sat
Twiddles = fft_unit.Twiddles


def round_up(v, s):
    """Round half up after a right shift by s; a negative s shifts left exactly."""
    v = np.asarray(v, dtype=np.int64)
    if s <= 0:
        return v << (-s)
    return (v + (1 << (s - 1))) >> s


# front end


@dataclass
class FeSettings:
    """Constant front-end settings in real units; the fixed path quantizes them."""

    dc_shift: int = 6
    delays: tuple = (0, 0, 0, 0)
    iq: tuple = ((1.0, 1.0, 0.0), (1.0, 1.0, 0.0))
    gain: tuple = (1.0, 1.0)
    dc_en: bool = True
    skew_en: bool = True
    iq_en: bool = True


skew_gains = fe_unit.skew_gains


def windowed_sinc_gains(d, count):
    """The earlier skew taps: sinc(t)·cos²(π·t/(count + 1)) with t = k − d/32, |t| < (count + 1)/2, unit sum."""
    t = fe_unit.skew_offsets(count) - d / 32.0
    edge = (count + 1) / 2.0
    g = np.where(np.abs(t) < edge, np.sinc(t) * np.cos(np.pi * t / (2.0 * edge)) ** 2, 0.0)
    return g / g.sum()


def quantize_taps(gains, tap_w):
    v = (1 << (tap_w - 2)) * np.asarray(gains)
    return (np.sign(v) * np.floor(np.abs(v) + 0.5)).astype(np.int64)


def skew_taps(d, tap_w):
    return quantize_taps(skew_gains(d), tap_w)


def quantize_coef(value, width, integer_bits):
    return int(math.floor(value * (1 << (width - integer_bits)) + 0.5))


def fe_registers(settings, w=SHIPPED):
    """Integer fields of the settings, as the registers would hold them."""
    iq = [tuple(quantize_coef(c, w.iq_coef_w, 2) for c in pol) for pol in settings.iq]
    gain = [quantize_coef(g, w.gain_w, 4) for g in settings.gain]
    return iq, gain


def dc_estimates(x, P, dc_shift):
    """D after each word's update, in 2^-21 ADC LSB, per lane (W, 4)."""
    K, R = fe_unit.dc_constants(P)
    sums = fixed.wrap(x.sum(axis=2), 16)
    mean = fixed.shift_round(sums * R, K - 6)
    est = np.zeros(4, dtype=np.int64)
    after = np.zeros((x.shape[0], 4), dtype=np.int64)
    for word in range(x.shape[0]):
        est = est + (mean[word] << (15 - dc_shift)) - (est >> dc_shift)
        after[word] = est
    applied = np.zeros_like(after)
    applied[DC_DELAY:] = after[:-DC_DELAY]
    return applied


def _lanes_flat(v):
    return v.transpose(1, 0, 2).reshape(4, -1)


def _fir(flat, taps):
    half = len(taps) // 2
    padded = np.concatenate([np.zeros((half + 1,), flat.dtype), flat, np.zeros((half + 1,), flat.dtype)])
    total = len(flat)
    acc = np.zeros(total, dtype=flat.dtype)
    for j, k in enumerate(fe_unit.skew_offsets(len(taps))):
        start = half + 1 - k
        acc = acc + taps[j] * padded[start : start + total]
    return acc


def frontend_fixed(x, settings, w=SHIPPED, gains=skew_gains):
    """FE samples (2, W·P) complex in FE LSB of width fe_w, and D as applied.

    gains(d) gives the unrounded skew taps of delay code d.
    """
    x = np.asarray(x, dtype=np.int64)
    W, _, P = x.shape
    dc_frac = w.dc_w - 9
    skew_frac = w.skew_w - 9
    tap_frac = w.skew_tap_w - 2
    iq_frac = w.iq_coef_w - 2
    gain_frac = w.gain_w - 4
    fe_frac = w.fe_w - 9

    applied = dc_estimates(x, P, settings.dc_shift)
    dq = round_up(applied, 21 - dc_frac) if settings.dc_en else np.zeros_like(applied)
    y = sat((x << dc_frac) - dq[:, :, None], w.dc_w)

    z = np.zeros((4, W * P), dtype=np.int64)
    yl = _lanes_flat(y)
    for lane in range(4):
        d = settings.delays[lane] if settings.skew_en else 0
        acc = _fir(yl[lane], quantize_taps(gains(d), w.skew_tap_w))
        z[lane] = sat(round_up(acc, tap_frac + dc_frac - skew_frac), w.skew_w)

    iq, gain = fe_registers(settings, w)
    one = 1 << iq_frac
    out = np.zeros((2, W * P), dtype=complex)
    for pol in range(2):
        a, b, c = iq[pol] if settings.iq_en else (one, one, 0)
        i_in, q_in = z[2 * pol], z[2 * pol + 1]
        i_c = sat(round_up(a * i_in, iq_frac), w.skew_w + 1)
        q_c = sat(round_up(b * q_in + c * i_in, iq_frac), w.skew_w + 1)
        shift = gain_frac + skew_frac - fe_frac
        o_i = sat(round_up(gain[pol] * i_c, shift), w.fe_w)
        o_q = sat(round_up(gain[pol] * q_c, shift), w.fe_w)
        out[pol] = o_i + 1j * o_q
    return out, applied


def frontend_float(x, settings, applied, gains=skew_gains, ideal=False):
    """The same front end in double precision, in FE LSB of the shipped bus (half ADC LSB).

    With ideal set, each lane is delayed by exactly d/32 sample in the frequency
    domain (periodically over the record) in place of the skew FIR.
    """
    x = np.asarray(x, dtype=float)
    W, _, P = x.shape
    dc = applied / 2.0**21 if settings.dc_en else np.zeros_like(applied, dtype=float)
    y = _lanes_flat(x - dc[:, :, None])
    codes = [settings.delays[lane] if settings.skew_en else 0 for lane in range(4)]
    if ideal:
        z = floatchain.deskew(y, [-d / 32.0 for d in codes])
    else:
        z = np.array([_fir(y[lane], gains(codes[lane])) for lane in range(4)])
    out = np.zeros((2, W * P), dtype=complex)
    for pol in range(2):
        a, b, c = settings.iq[pol] if settings.iq_en else (1.0, 1.0, 0.0)
        i_c = a * z[2 * pol]
        q_c = b * z[2 * pol + 1] + c * z[2 * pol]
        out[pol] = 2.0 * settings.gain[pol] * (i_c + 1j * q_c)
    return out


def fe_register_set(settings, P, w=SHIPPED):
    """Registers that make the shipped front end model run these settings."""
    iq, gain = fe_registers(settings, w)
    ctrl = (
        int(settings.dc_en)
        | int(settings.skew_en) << 1
        | int(settings.iq_en) << 2
        | settings.dc_shift << 8
        | 8 << 16
    )
    skew = 0
    for lane, d in enumerate(settings.delays):
        skew |= (d & 0x3F) << (8 * lane)
    regs = {
        "FE_CTRL": ctrl,
        "FE_SKEW": skew,
        "FE_AGC_TARGET": 0x1000_1000,
        "FE_GAIN_X": gain[0],
        "FE_GAIN_Y": gain[1],
        "FE_STAT_CTRL": 0x0A,
    }
    for p, pol in zip("XY", iq):
        for name, value in zip("ABC", pol):
            regs[f"FE_IQ_{p}{name}"] = value & 0xFFFF
    return regs


# transforms


def forward(xr, xi, N, w=SHIPPED, tw=None):
    """Forward transform of FE rows (..., 8, M) of width fe_w; rows by k1, width fft_out_w."""
    tw = tw or Twiddles(w.twiddle_w)
    internal = w.forward_internal
    lift = (internal - 14) - (w.fe_w - 10)
    ar = rnd(2 * np.asarray(xr, dtype=np.int64), -lift)
    ai = rnd(2 * np.asarray(xi, dtype=np.int64), -lift)
    br, bi = fft_unit.forward_columns(ar, ai, tw)
    br, bi = fft_unit.general_twiddle(br, bi, N, False, internal, tw)
    br, bi = fft_unit.row_transform(br, bi, False, internal, tw)
    drop = (internal - 14) - (w.fft_out_w - 14)
    return sat(rnd(br, drop), w.fft_out_w), sat(rnd(bi, drop), w.fft_out_w)


def inverse(Xr, Xi, N, w=SHIPPED, tw=None):
    """Inverse transform of rows by k1 of width spec_w; rows by n1 of width cd_w."""
    tw = tw or Twiddles(w.twiddle_w)
    B = w.spec_w
    br, bi = fft_unit.row_transform(np.asarray(Xr, np.int64), np.asarray(Xi, np.int64), True, B, tw)
    br, bi = fft_unit.general_twiddle(br, bi, N, True, B, tw)
    x = fft_unit.inverse_columns(br, bi, tw)
    drop = 4 + (w.spec_w - 14) - (w.cd_w - 10)
    xr = np.stack([sat(rnd(v[0], drop), w.cd_w) for v in x], axis=-2)
    xi = np.stack([sat(rnd(v[1], drop), w.cd_w) for v in x], axis=-2)
    return xr, xi


# coefficients


def coef_phase(N, value, scale, delta, w=SHIPPED):
    """ψ for every bin in the row layout (8, N/8), in 2^-psi_w turn."""
    T = w.phase_w
    mask = (1 << T) - 1
    drop = 32 - T
    row = N // 8
    beta = ((value * scale) >> 20) & 0xFFFF_FFFF
    dh = delta >> 3
    dl = delta - 8 * dh
    ms = -N // 16 - dh
    k2 = np.arange(row, dtype=np.int64)
    m = ms + (k2 + N // 16) % row
    slope = ((16 * beta * m) & 0xFFFF_FFFF) >> drop
    base = ((64 * beta * m * m) & 0xFFFF_FFFF) >> drop
    r = np.arange(8, dtype=np.int64)[:, None] - dl
    rowterm = ((beta * r * r) & 0xFFFF_FFFF) >> drop
    half = 1 << (T - w.psi_w - 1) if T > w.psi_w else 0
    theta = (base[None, :] + ((r * slope[None, :]) & mask) + rowterm + half) & mask
    return theta >> (T - w.psi_w) if T >= w.psi_w else theta << (w.psi_w - T)


def coef_rows(N, value, scale, delta, w=SHIPPED):
    """Coefficient (re, im) per bin in the row layout, 1.0 = 2^(coef_w - 2)."""
    psi = coef_phase(N, value, scale, delta, w)
    angle = 2 * np.pi * psi / float(1 << w.psi_w)
    one = float(1 << (w.coef_w - 2))
    cos = np.floor(one * np.cos(angle) + 0.5).astype(np.int64)
    sin = np.floor(one * np.sin(angle) + 0.5).astype(np.int64)
    return cos, -sin


def rrc_amplitude(u):
    """Root-raised-cosine magnitude at u symbol rates from the centre, roll-off 0.1."""
    u = np.asarray(u, dtype=float)
    return np.where(u <= 0.45, 1.0, np.where(u >= 0.55, 0.0, np.cos(5 * np.pi * (np.clip(u, 0.45, 0.55) - 0.45))))


def coef_magnitude(N, delta):
    """T per bin in the row layout, 1.0 = 1024: T(|f_k - δ|) in edge lanes, 1024 in inner and 0 in outer lanes."""
    table = np.floor(1024.0 * rrc_amplitude(2.0 * np.arange(N // 2 + 1) / N) + 0.5).astype(np.int64)
    inside = np.flatnonzero((table > 0) & (table < 1024))
    start, end = int(inside[0]), int(inside[-1])
    margin = 3 * N // 64
    k2 = np.arange(N // 8)
    k1 = np.arange(8)[:, None]
    k = k1 + 8 * k2[None, :]
    bins = np.where(k < N // 2, k, k - N)
    reach = np.abs(bins)
    edge = np.any((reach >= start - margin) & (reach <= end + margin), axis=0)
    inner = np.all(reach < start - margin, axis=0)
    distance = np.minimum(np.abs(bins - delta), N // 2)
    return np.where(edge[None, :], table[distance], np.where(inner[None, :], 1024, 0))


def coefficients(N, value, scale, delta, w=SHIPPED):
    """Coefficient h = rnd(T·e, 10) per bin in the row layout, 1.0 = 2^(coef_w - 2)."""
    er, ei = coef_rows(N, value, scale, delta, w)
    magnitude = coef_magnitude(N, delta)
    return rnd(magnitude * er, 10), rnd(magnitude * ei, 10)


def hmul(xr, xi, hr, hi, w=SHIPPED):
    drop = (w.coef_w - 2) + (w.fft_out_w - 14) - (w.spec_w - 14)
    yr = sat(rnd(xr * hr - xi * hi, drop), w.spec_w)
    yi = sat(rnd(xr * hi + xi * hr, drop), w.spec_w)
    return yr, yi


# overlap-save


def frames(stream, N, hop):
    """Blocks (B, N) of hop·b − overlap to hop·b + hop − 1, samples before 0 zero."""
    overlap = N - hop
    blocks = len(stream) // hop
    padded = np.concatenate([np.zeros(overlap, dtype=stream.dtype), stream])
    index = np.arange(blocks)[:, None] * hop + np.arange(N)[None, :]
    return padded[index]


def cd_fixed(fe, N, P, value, scale, delta=0, w=SHIPPED):
    """CD output of FE samples (2, S) of width fe_w, in CD LSB of width cd_w."""
    hop = 10 * P
    overlap = N - hop
    row = N // 8
    tw = Twiddles(w.twiddle_w)
    hr, hi = coefficients(N, value, scale, delta, w)
    out = []
    for stream in fe:
        blocks = frames(np.asarray(stream), N, hop)
        xr = np.real(blocks).astype(np.int64).reshape(-1, 8, row)
        xi = np.imag(blocks).astype(np.int64).reshape(-1, 8, row)
        fr, fi = forward(xr, xi, N, w, tw)
        yr, yi = hmul(fr, fi, hr, hi, w)
        tr, ti = inverse(yr, yi, N, w, tw)
        y = (tr + 1j * ti).reshape(-1, N)
        out.append(y[:, overlap // 2 : overlap // 2 + hop].reshape(-1))
    return np.array(out)


def cd_float(fe, N, P, value, scale, delta=0):
    beta = value * scale * 2.0**-52
    return floatchain.cd_compensate(fe, N, N - 10 * P, beta=beta, delta_bins=float(delta), matched=True)


# measurement


def penalty_db(snr_err_db, snr_op_db=16.0):
    """SNR penalty at the operating point of an independent error at snr_err_db."""
    return 10.0 * math.log10(1.0 + 10.0 ** ((snr_op_db - snr_err_db) / 10.0))


def error_snr(measured, reference, sample_rate=64e9, edge=18e9):
    """Signal to error ratio in dB over the whole band and within ±edge."""
    full = -floatchain.error_db(measured, reference)
    band = -floatchain.in_band_error_db(measured, reference, edge=edge)
    return full, band


def run_chain(adc, settings, N, value, scale, w=SHIPPED):
    """Fixed and float CD outputs of ADC words (W, 4, P), both in shipped FE LSB."""
    P = adc.shape[2]
    fe, applied = frontend_fixed(adc, settings, w)
    fixed_out = cd_fixed(fe, N, P, value, scale, 0, w) / 2.0 ** (w.cd_w - 10)
    reference = cd_float(frontend_float(adc, settings, applied), N, P, value, scale)
    fe_scaled = fe / 2.0 ** (w.fe_w - 10)
    return fixed_out, reference, fe_scaled


# study case

SIZES = {"reduced": (16, 256, 2000), "full": (160, 2048, 300)}
SNR_OP_DB = 16.0
FE_RMS = 64.0

# share of the 0.5 dB implementation budget held by these units
SHARE_DB = {"front end": 0.03, "CD compensation": 0.07}
FRONT_END = ("fe_w", "dc_w", "skew_w", "skew_tap_w", "iq_coef_w", "gain_w")


class StudyCase:
    """16QAM at the largest CD the overlap holds, at the CD stage, and FE settings that exercise every word."""

    def __init__(self, size, seed, fe_rms=FE_RMS, cd=None):
        from . import channel

        self.P, self.N, words = SIZES[size]
        self.cd = math.floor(channel.max_cd_for_overlap(self.N - 10 * self.P)) if cd is None else cd
        config = channel.ChannelConfig(modulation="16qam", cd_ps_nm=float(self.cd))
        self.channel = channel.generate(config, words, self.P, seed=seed)
        self.adc = self.channel.adc.astype(np.int64)
        self.scale = 17_622_703 * (2048 // self.N) ** 2
        lanes = channel.adc_to_lanes(self.adc).astype(float)
        rms = [math.sqrt(np.mean(lanes[2 * p] ** 2 + lanes[2 * p + 1] ** 2) / 2.0) for p in range(2)]
        self.settings = FeSettings(
            dc_shift=6,
            delays=(4, -4, 2, -2),
            iq=((1.0, 1.02, -0.035), (0.99, 1.0, 0.02)),
            gain=tuple(fe_rms / (2.0 * r) for r in rms),
        )

    def measure(self, w=SHIPPED):
        """SNR of the CD output error (full band, in band) in dB, first block left out."""
        fixed_out, reference, _ = run_chain(self.adc, self.settings, self.N, self.cd, self.scale, w)
        skip = 10 * self.P
        return error_snr(fixed_out[:, skip:], reference[:, skip:])


def error_power(snr_db):
    return 10.0 ** (-snr_db / 10.0)


def snr_of(power):
    return -10.0 * math.log10(power) if power > 0 else float("inf")


def shipped_value(name):
    return SHIPPED.forward_internal if name == "fft_int_w" else getattr(SHIPPED, name)


def widest():
    """Every width four bits past its shipped value."""
    return SHIPPED.varied(**{name: shipped_value(name) + 4 for name in NAMES})


def own_error(case, name, value, floor_band):
    """Error power of one width alone: every other width four bits wider, less that floor."""
    _, band = case.measure(widest().varied(**{name: value}))
    return max(error_power(band) - error_power(floor_band), 0.0)


def unit_errors(case, w=SHIPPED):
    """Own error power of the front end and of the CD compensation at widths w, and the floor."""
    _, floor_band = case.measure(widest())
    units = {unit: 0.0 for unit in SHARE_DB}
    for name in NAMES:
        unit = "front end" if name in FRONT_END else "CD compensation"
        units[unit] += own_error(case, name, getattr(w, name) if name != "fft_int_w" else w.forward_internal, floor_band)
    return units, floor_band


def skew_error(case, code, w=SHIPPED, gains=skew_gains):
    """In-band SNR (dB) of the FE output with every lane at one delay code, against an exact delay.

    The first and last block are left out, because the exact delay wraps
    around the record.
    """
    settings = replace(case.settings, delays=(code,) * 4)
    fe, applied = frontend_fixed(case.adc, settings, w, gains)
    reference = frontend_float(case.adc, settings, applied, ideal=True)
    skip = 10 * case.P
    measured = fe / 2.0 ** (w.fe_w - 10)
    _, band = error_snr(measured[:, skip:-skip], reference[:, skip:-skip])
    return band


SKEW_CODES = tuple(range(-32, 32))


# carrier path

# Es/N0 is taken at the carrier recovery input, where the 16QAM inner level
# sits at DEMAP_LEVEL and QPSK has the same symbol energy.
QAM_LEVEL = 80
SYMBOL_ENERGY = 10.0 * QAM_LEVEL**2
LINEWIDTH_HZ = 2 * 100e3
SYMBOL_RATE = 32e9
BER_THRESHOLD = 1.2e-2
CARRIER_SIZES = {"quick": (16, 400), "reduced": (16, 1500), "full": (160, 1500)}
ESN0_POINTS = {"16qam": (13.5, 14.5), "qpsk": (7.25, 8.0)}
FLOAT_WINDOW = 28
# the float Viterbi-Viterbi takes the symbols of the reset VV_WINDOW
FLOAT_VV_WINDOW = cpr_unit.GROUP * (2 * cpr_unit.VV_HALVES[cpr_unit.VV_WINDOW_RESET] + 1)
SEGMENT = 256

# share of the 0.5 dB implementation budget held by the units after the CD
CARRIER_SHARE_DB = {
    "MIMO equalizer": 0.10,
    "adaptation": 0.05,
    "FOE and NCO": 0.05,
    "carrier recovery": 0.15,
    "demapper": 0.05,
}


@dataclass(frozen=True)
class CarrierWidths:
    eq_w: int = 10            # EQ bus into the carrier recovery, DSC_EQ_W
    table_w: int = 10         # address of the derotation sine table
    group: int = 4            # symbols per CPR group
    window_half: int = cpr_unit.VV_HALVES[cpr_unit.VV_WINDOW_RESET]  # groups each side of the Viterbi-Viterbi window
    bps_half: int = cpr_unit.BPS_HALF  # groups each side of the phase-search window
    clamp: int = 255          # BPS distance clamp per component
    scale_w: int = 12         # demapper scale
    tap_w: int = 10           # MIMO taps, DSC_MIMO_TAP_W
    trial_w: int = 10         # BPS trial rotation entries, 1.0 = 2^(trial_w - 2)
    llr_in_w: int = 10        # demapper symbol input
    nearest: bool = False     # decide the CPR output by the nearest point instead of the LLR signs

    def varied(self, **changes):
        return replace(self, **changes)


CARRIER_SHIPPED = CarrierWidths()


@contextlib.contextmanager
def carrier_constants(w):
    """Run the CPR and rotation models with the sizes of w, restored on exit.

    The models read these module constants at every call, so at the shipped
    values the run is the model itself.
    """
    saved = (cpr_unit.GROUP, cpr_unit.WINDOW_HALF, cpr_unit.DISTANCE_CLAMP, foe_unit.COS, foe_unit.SIN)
    saved_bps_half = cpr_unit.BPS_HALF
    saved_trial_shift = cpr_unit.TRIAL_SHIFT
    tables = (cpr_unit.COARSE_COS, cpr_unit.COARSE_SIN, cpr_unit.FINE_COS, cpr_unit.FINE_SIN)
    cpr_unit.GROUP = w.group
    # at the reset window the field decides, so the latency stays that of the hardware
    reset_half = cpr_unit.VV_HALVES[cpr_unit.VV_WINDOW_RESET]
    cpr_unit.WINDOW_HALF = None if w.window_half == reset_half else w.window_half
    cpr_unit.BPS_HALF = w.bps_half
    cpr_unit.DISTANCE_CLAMP = w.clamp
    if w.trial_w != cpr_unit.TRIAL_W:
        # entries round(2^(w - 2) cos) and round(2^(w - 2) sin), and the rotation shifts by w - 2
        cpr_unit.TRIAL_SHIFT = w.trial_w - 2
        cpr_unit.COARSE_COS, cpr_unit.COARSE_SIN = cpr_unit.trial_table(cpr_unit.COARSE_PHASE, cpr_unit.TRIAL_SHIFT)
        cpr_unit.FINE_COS, cpr_unit.FINE_SIN = cpr_unit.trial_table(cpr_unit.FINE_PHASE, cpr_unit.TRIAL_SHIFT)
    if w.table_w < foe_unit.ANGLE_W:
        step = 1 << (foe_unit.ANGLE_W - w.table_w)
        address = ((np.arange(1 << foe_unit.ANGLE_W) + step // 2) // step * step) % (1 << foe_unit.ANGLE_W)
        foe_unit.COS = saved[3][address]
        foe_unit.SIN = saved[4][address]
    try:
        yield
    finally:
        cpr_unit.GROUP, cpr_unit.WINDOW_HALF, cpr_unit.DISTANCE_CLAMP, foe_unit.COS, foe_unit.SIN = saved
        cpr_unit.BPS_HALF = saved_bps_half
        cpr_unit.TRIAL_SHIFT = saved_trial_shift
        cpr_unit.COARSE_COS, cpr_unit.COARSE_SIN, cpr_unit.FINE_COS, cpr_unit.FINE_SIN = tables


def narrow_bus(v, width, bus_w=10):
    """Components of a bus_w word as a narrower bus would carry them, LSB moved up."""
    shift = bus_w - width
    if shift <= 0:
        return v
    return sat(rnd(v, shift) << shift, bus_w)


def narrow_scale(scale, width, field_w=12):
    """A scale field kept to its top `width` bits, rounded half up."""
    shift = field_w - width
    if shift <= 0:
        return scale
    return min(round_up(scale, shift).item() << shift, (1 << field_w) - 1)


def quadrant_aligned_errors(sent_bits, decided, modulation):
    """Bit errors with the decisions of every segment of a polarization turned by the quarter turn that fits best.

    A slip of the carrier recovery turns every later decision of its
    polarization by a quarter turn. The receiver resolves that ambiguity
    outside this chain, so the errors are counted after it and the slips are
    counted apart.
    """
    points = channel.map_bits(decided, modulation)
    errors = 0
    slips = 0
    for pol in range(sent_bits.shape[0]):
        last = 0
        for start in range(0, sent_bits.shape[1], SEGMENT):
            span = slice(start, start + SEGMENT)
            counts = []
            for k in range(4):
                turned = decide(points[pol, span] * 1j**k, modulation)
                counts.append(int(np.count_nonzero(turned != sent_bits[pol, span])))
            best = int(np.argmin(counts))
            slips += int(best != last)
            last = best
            errors += counts[best]
    return errors, slips


def decide(points, modulation):
    used = 4 if modulation == "16qam" else 2
    return channel.hard_decision(points, modulation)[..., :used]


class CarrierCase:
    """Symbols at the EQ bus with AWGN and the laser phase noise of the reference channel."""

    def __init__(self, modulation, size, seed):
        self.modulation = modulation
        self.P, self.words = CARRIER_SIZES[size] if isinstance(size, str) else size
        self.syms = self.P // 2
        count = self.words * self.syms
        rng = np.random.default_rng(seed)
        used = 4 if modulation == "16qam" else 2
        bits = np.zeros((2, count, 4), dtype=np.uint8)
        bits[..., :used] = rng.integers(0, 2, (2, count, used))
        self.bits = bits[..., :used]
        steps = rng.standard_normal(count) * math.sqrt(2.0 * math.pi * LINEWIDTH_HZ / SYMBOL_RATE)
        self.phase = np.cumsum(steps)
        self.sent = channel.map_bits(bits, modulation) * math.sqrt(SYMBOL_ENERGY) * np.exp(1j * self.phase)
        self.noise = rng.standard_normal((2, count)) + 1j * rng.standard_normal((2, count))
        self.coin = rng.integers(0, 2, (2, count, used))
        self.skip = 2 * self.syms * 8

    def received(self, esn0_db):
        sigma = math.sqrt(SYMBOL_ENERGY / (2.0 * 10.0 ** (esn0_db / 10.0)))
        return self.sent + sigma * self.noise

    def eq_bus(self, esn0_db, w=CARRIER_SHIPPED):
        received = self.received(esn0_db)
        re = narrow_bus(np.clip(np.round(received.real), -511, 511).astype(np.int64), w.eq_w)
        im = narrow_bus(np.clip(np.round(received.imag), -511, 511).astype(np.int64), w.eq_w)
        return re, im

    def fixed_bits(self, esn0_db, w=CARRIER_SHIPPED):
        """Decisions from the LLR signs of the CPR and demapper models, a zero LLR by the coin.

        With w.nearest the CPR output is decided by the nearest point and the
        demapper is left out.
        """
        re, im = self.eq_bus(esn0_db, w)
        fmt = 1 if self.modulation == "16qam" else 0
        scale = narrow_scale(demap_unit.SCALE_RESET & 0xFFF, w.scale_w)
        scale_word = scale | scale << 16
        zero = np.zeros(self.syms, dtype=np.int64)
        llrs = []
        symbols = []
        with carrier_constants(w):
            carrier = cpr_unit.CprModel(self.P, cpr_unit.CTRL_RESET, fmt, QAM_LEVEL)
            demapper = demap_unit.DemapModel(self.P, in_w=w.llr_in_w)
            demapper.reset(fmt, scale_word, QAM_LEVEL)
            for tick in range(self.words + carrier.latency):
                valid = int(tick < self.words)
                if valid:
                    span = slice(tick * self.syms, (tick + 1) * self.syms)
                    x, y = (re[0, span], im[0, span]), (re[1, span], im[1, span])
                else:
                    x = y = (zero, zero)
                out = carrier.step(valid, 0, 0, x, y, 0, 0, cpr_unit.CTRL_RESET, fmt, QAM_LEVEL)
                if out.valid and w.nearest:
                    symbols.append([out.x[0] + 1j * out.x[1], out.y[0] + 1j * out.y[1]])
                elif out.valid:
                    _, word = demapper.step(1, 0, 0, out.x, out.y, fmt, scale_word, QAM_LEVEL)
                    llrs.append(word.reshape(2, self.syms, 4))
        if w.nearest:
            return decide(np.concatenate(symbols, axis=1) / math.sqrt(SYMBOL_ENERGY), self.modulation)
        llr = np.concatenate(llrs, axis=1)[..., : self.bits.shape[-1]]
        return np.where(llr == 0, self.coin, (llr < 0).astype(np.int64)).astype(np.uint8)

    def float_bits(self, esn0_db):
        """Decisions of the floating-point search over 28 symbols, or Viterbi-Viterbi over the reset window."""
        received = self.received(esn0_db) / math.sqrt(SYMBOL_ENERGY)
        if self.modulation == "16qam":
            phase = floatchain.blind_phase_search(received, window=FLOAT_WINDOW)
        else:
            phase = floatchain.viterbi_viterbi(received, window=FLOAT_VV_WINDOW)
        return decide(received * np.exp(-1j * phase), self.modulation)

    def errors(self, decided):
        kept = slice(self.skip, -self.skip)
        errors, slips = quadrant_aligned_errors(self.bits[:, kept], decided[:, kept], self.modulation)
        return errors, self.bits[:, kept].size, slips

    def curve(self, w=None):
        """BER and slips at every Es/N0 point, of the fixed chain at w or of the float chain."""
        rows = []
        for esn0_db in ESN0_POINTS[self.modulation]:
            decided = self.float_bits(esn0_db) if w is None else self.fixed_bits(esn0_db, w)
            errors, trials, slips = self.errors(decided)
            rows.append((esn0_db, errors / trials, slips))
        return rows


def required_esn0(curve, threshold=BER_THRESHOLD):
    """Es/N0 at the threshold BER, from log BER interpolated between the measured points."""
    points = [(e, math.log10(max(b, 1e-9))) for e, b, _ in curve]
    target = math.log10(threshold)
    for (e0, b0), (e1, b1) in zip(points, points[1:]):
        if b0 >= target >= b1:
            break
    else:
        (e0, b0), (e1, b1) = points[:2] if points[0][1] < target else points[-2:]
    if b1 >= b0:
        # a BER that does not fall with Es/N0 never reaches the threshold
        return float("inf") if b0 > target else float("nan")
    return e0 + (target - b0) * (e1 - e0) / (b1 - b0)


# MIMO equalizer

CD_RMS = 128.0
DGD_SYMBOLS = 0.32
JONES_ANGLES = (0.5, 0.3, 1.1)


def narrow_taps(taps, width, tap_w=12):
    """Integer taps as a narrower tap word would hold them, LSB moved up."""
    shift = tap_w - width
    if shift <= 0:
        return taps
    return sat(rnd(taps, shift) << shift, tap_w)


class MimoCase(CarrierCase):
    """The carrier path case sent through a polarization rotation and DGD, then the MIMO model.

    The noisy symbols are interpolated to two samples per symbol without
    excess band, passed through the channel and rounded to the CD bus. The
    taps are the least-squares inverse over the noiseless signal, quantized to
    the tap word.
    """

    def __init__(self, modulation, size, seed):
        super().__init__(modulation, size, seed)
        self.set_channel()
        clean = self.channel(self.sent)
        self.taps = self.fit_taps(clean)

    def set_channel(self, angles=JONES_ANGLES, dgd=DGD_SYMBOLS):
        count = self.sent.shape[1]
        bins = np.fft.fftfreq(2 * count)
        delay = np.exp(1j * np.pi * bins * 2 * dgd)
        first, phase, second = angles
        rotate1 = np.array([[math.cos(first), -math.sin(first)], [math.sin(first), math.cos(first)]])
        rotate2 = np.array([[math.cos(second), -math.sin(second) * np.exp(1j * phase)],
                            [math.sin(second) * np.exp(-1j * phase), math.cos(second)]])
        self.response = np.einsum("ij,jkf,kl->ilf", rotate2, np.array([[delay, 0 * delay], [0 * delay, 1 / delay]]), rotate1)
        self.gain = CD_RMS / math.sqrt(SYMBOL_ENERGY / 2.0)

    def channel(self, symbols):
        """Two-sample-per-symbol CD bus samples (float) of symbols (2, K)."""
        count = symbols.shape[1]
        spectrum = np.fft.fft(symbols, axis=1)
        wide = np.zeros((2, 2 * count), dtype=complex)
        half = count // 2
        wide[:, :half] = spectrum[:, :half]
        wide[:, -half:] = spectrum[:, -half:]
        wide = np.einsum("ijf,jf->if", self.response, wide)
        return np.fft.ifft(wide, axis=1) * 2.0 * self.gain

    def fit_taps(self, clean):
        """Least-squares taps (re, im) of shape (4, 15) at 1.0 = 2^TAP_SHIFT, target symbol k - 4 at output k."""
        unit = mimo_unit
        count = clean.shape[1] // 2
        k = np.arange(unit.NUM_TAPS, count - unit.NUM_TAPS)
        index = 2 * k[:, None] - np.arange(unit.NUM_TAPS)[None, :]
        rows = np.concatenate([clean[0][index], clean[1][index]], axis=1)
        taps = np.zeros((4, unit.NUM_TAPS), dtype=complex)
        for pol in range(2):
            target = self.sent[pol, k - 4]
            solution, *_ = np.linalg.lstsq(rows, target, rcond=None)
            taps[2 * pol] = solution[: unit.NUM_TAPS]
            taps[2 * pol + 1] = solution[unit.NUM_TAPS :]
        scaled = taps * (1 << unit.TAP_SHIFT)
        return np.round(scaled.real).astype(np.int64), np.round(scaled.imag).astype(np.int64)

    def eq_bus(self, esn0_db, w=CARRIER_SHIPPED):
        unit = mimo_unit
        samples = self.channel(self.received(esn0_db))
        re = np.clip(np.round(samples.real), -511, 511).astype(np.int64)
        im = np.clip(np.round(samples.imag), -511, 511).astype(np.int64)
        taps = tuple(narrow_taps(t, w.tap_w) for t in self.taps)
        equalizer = unit.MimoModel(self.P, tap_w=min(w.tap_w, unit.TAP_W))
        out = np.zeros((2, 2, self.sent.shape[1]), dtype=np.int64)
        for word in range(self.words):
            span = slice(word * self.P, (word + 1) * self.P)
            (xr, xi), (yr, yi) = equalizer.step(1, (re[0, span], im[0, span]), (re[1, span], im[1, span]), taps)
            sym = slice(word * self.syms, (word + 1) * self.syms)
            out[0, 0, sym], out[0, 1, sym], out[1, 0, sym], out[1, 1, sym] = xr, xi, yr, yi
        # the equalizer output of symbol k - 4 leaves at k
        out = np.roll(out, -4, axis=2)
        return narrow_bus(out[:, 0], w.eq_w), narrow_bus(out[:, 1], w.eq_w)


# closed loop of the equalizer and carrier path

LOOP_SIZES = {"tiny": (16, 256, 300), "quick": (16, 256, 900), "reduced": (16, 256, 3000)}
LOOP_SETTLED_WORDS = {"tiny": 200, "quick": 400, "reduced": 1000}
LOOP_LEVEL = {"16qam": 57, "qpsk": 128}
LOOP_POINTS = {"16qam": (14.0, 15.0), "qpsk": (7.25, 8.0)}
LOOP_STEP = {"16qam": 8, "qpsk": 4}
LOOP_OFFSET_HZ = 150e6
# channel of the preloaded taps in qpsk, which the loop must adapt away from.
# 16qam starts from the taps of the channel itself, because from a start this
# far off the rde loop settles at a worse error than the float rde, with the
# adaptation words widened as well.
START_ANGLES = {"qpsk": (0.7, 0.4, 0.9), "16qam": JONES_ANGLES}
START_DGD_SYMBOLS = {"qpsk": 0.16, "16qam": DGD_SYMBOLS}


def loop_registers(modulation, N, step=None, scale_w=12):
    """Committed set of the loop: RDE (16QAM) or DD-LMS (QPSK) from reset, NCO preset to the offset."""
    from .chain import reset_values

    level = LOOP_LEVEL[modulation]
    qam = modulation == "16qam"
    mu = LOOP_STEP[modulation] if step is None else step
    scale = narrow_scale(demap_unit.SCALE_RESET & 0xFFF, scale_w)
    regs = reset_values(N)
    regs.update({
        "FOE_NCO": round(LOOP_OFFSET_HZ * 2**20 / SYMBOL_RATE) & 0xF_FFFF,
        "FOE_CTRL": 0x0602,
        "EQ_CTRL": 3 if qam else 2,
        "EQ_STEP": (regs["EQ_STEP"] & 0x001F_0000) | (mu << 8) | mu,
        "EQ_CMA_RADIUS": int(round(13.2 * level * level)) if qam else 2 * level * level,
        "EQ_DD_LEVEL": level,
        "DEMAP_CTRL": int(qam),
        "DEMAP_LEVEL": level,
        "DEMAP_SCALE": scale | scale << 16,
    })
    return {0: regs}


@dataclass(frozen=True)
class LoopConfig:
    """One point of the loop sweeps: the loop widths (``eqchain.LoopWidths``), the carrier widths and the step shift."""

    loop: object = None
    carrier: CarrierWidths = CARRIER_SHIPPED
    step: int = None


class LoopCase(MimoCase):
    """The MIMO case with the taps adapted by the bit-accurate closed loop.

    The symbols also carry a frequency offset of ``LOOP_OFFSET_HZ``, which
    the NCO is preset to remove. The CD words enter the closed-loop model of
    ``eqchain.py`` at the reduced size. The bank is preloaded through tap
    commands with the least-squares taps of a nearby channel in QPSK
    (``START_ANGLES``, ``START_DGD_SYMBOLS``) or of the channel itself in
    16QAM, and the unit adapts in RDE (16QAM) or DD-LMS (QPSK) from the
    start, so the errors counted from ``LOOP_SETTLED_WORDS`` on are those of
    a bank that has adapted to the channel and tracks it.
    """

    def __init__(self, modulation, size, seed):
        P, self.N, words = LOOP_SIZES[size]
        super().__init__(modulation, (P, words), seed)
        self.set_channel(START_ANGLES[modulation], START_DGD_SYMBOLS[modulation])
        self.taps = self.fit_taps(self.channel(self.sent))
        self.set_channel()
        self.first = LOOP_SETTLED_WORDS[size] * self.syms
        self.offset = np.exp(2j * np.pi * LOOP_OFFSET_HZ / SYMBOL_RATE * np.arange(self.sent.shape[1]))

    def received(self, esn0_db):
        return super().received(esn0_db) * self.offset

    def cd_words(self, esn0_db):
        samples = self.channel(self.received(esn0_db))
        re = np.clip(np.round(samples.real), -511, 511).astype(np.int64)
        im = np.clip(np.round(samples.imag), -511, 511).astype(np.int64)
        return [(re[pol] + 1j * im[pol]).reshape(self.words, self.P) for pol in range(2)]

    def preload(self):
        """Tap write commands of the fitted taps at the bank scale, one per tick from tick 0."""
        scale = (1 << (adapt_unit.BANK_W - mimo_unit.TAP_W)) * self.level_gain()
        re, im = self.taps
        return [(tick, 1, tick, (round(re.flat[tick] * scale), round(im.flat[tick] * scale))) for tick in range(re.size)]

    def level_gain(self):
        """Gain from the fitted taps, whose output has the symbol energy of the carrier case, to the level of the loop."""
        level = LOOP_LEVEL[self.modulation]
        return level * (math.sqrt(10.0) if self.modulation == "16qam" else math.sqrt(2.0)) / math.sqrt(SYMBOL_ENERGY)

    def fixed_bits(self, esn0_db, config=LoopConfig()):
        from . import eqchain

        loop = eqchain.SHIPPED if config.loop is None else config.loop
        w = config.carrier
        configs = loop_registers(self.modulation, self.N, config.step, w.scale_w)
        with carrier_constants(w):
            model = eqchain.ChainModel(self.P, self.N, loop)
            result = model.run(None, configs, commands=self.preload(), cd_words=self.cd_words(esn0_db))
        used = self.bits.shape[-1]
        llr = result.llr.reshape(-1, 2, self.syms, 4).transpose(1, 0, 2, 3).reshape(2, -1, 4)[..., :used]
        coin = self.coin[:, : llr.shape[1]]
        return np.where(llr == 0, coin, (llr < 0).astype(np.int64)).astype(np.uint8), result

    def lag(self, decided):
        """Symbol lag of the decisions, with the fewest errors over the last 2,000 symbols of X."""
        used = self.bits.shape[-1]
        tail = np.arange(decided.shape[1] - 2000, decided.shape[1])
        padded = np.zeros((tail.size, 4), dtype=np.uint8)
        padded[:, :used] = decided[0, tail]
        points = channel.map_bits(padded, self.modulation)
        best = None
        for lag in range(-8, 64):
            if (tail - lag).max() >= self.bits.shape[1]:
                continue
            for quarter in range(4):
                turned = decide(points * 1j**quarter, self.modulation)
                errors = int(np.count_nonzero(turned != self.bits[0, tail - lag]))
                if best is None or errors < best[0]:
                    best = (errors, lag)
        return best[1]

    def errors(self, decided):
        lag = self.lag(decided)
        kept = np.arange(max(self.first, lag), min(decided.shape[1], self.bits.shape[1] + lag))
        errors, slips = quadrant_aligned_errors(self.bits[:, kept - lag], decided[:, kept], self.modulation)
        return errors, self.bits[:, kept].size, slips

    def float_bits(self, esn0_db):
        """The floating-point chain on the unrounded CD-bus samples, from the fitted taps: RDE or CMA, then the phase search."""
        samples = self.channel(self.received(esn0_db)) / CD_RMS / math.sqrt(2.0)
        equalizer = floatchain.Equalizer()
        re, im = self.taps
        taps = (re + 1j * im) / float(1 << mimo_unit.TAP_SHIFT) * CD_RMS * math.sqrt(2.0) / math.sqrt(SYMBOL_ENERGY)
        # the float filter takes its output one sample later than the mimo
        taps = np.concatenate([taps[:, 1:], np.zeros((4, 1))], axis=1)
        equalizer.h = np.array([[taps[0], taps[1]], [taps[2], taps[3]]])
        qam = self.modulation == "16qam"
        # the float dd update needs the carrier phase, so qpsk adapts with cma
        symbols = equalizer.adapt(samples, "rde" if qam else "cma", 2e-4, radius=1.0)
        symbols = symbols / np.sqrt(np.mean(np.abs(symbols[:, self.first:]) ** 2, axis=1, keepdims=True))
        symbols = symbols * np.conj(self.offset)
        if qam:
            phase = floatchain.blind_phase_search(symbols, window=FLOAT_WINDOW)
        else:
            phase = floatchain.viterbi_viterbi(symbols, window=FLOAT_VV_WINDOW)
        return decide(symbols * np.exp(-1j * phase), self.modulation)

    def curve(self, config=None):
        """BER and slips at every Es/N0 point, of the fixed loop at ``config`` or of the float chain."""
        rows = []
        for esn0_db in LOOP_POINTS[self.modulation]:
            decided = self.float_bits(esn0_db) if config is None else self.fixed_bits(esn0_db, config)[0]
            errors, trials, slips = self.errors(decided)
            rows.append((esn0_db, errors / trials, slips))
        return rows

    def trials(self):
        """Bits counted per point, both polarizations, at the lag of the shipped loop."""
        return 2 * (self.bits.shape[1] - self.first) * self.bits.shape[-1]


def esn0_interval(curve, trials, threshold=BER_THRESHOLD):
    """Threshold Es/N0 from the two ends of the 99 % interval of every measured BER."""
    ends = []
    for end in (1, 0):
        bounds = [(e, float(floatchain.binomial_interval(round(b * trials), trials)[end]), s) for e, b, s in curve]
        ends.append(required_esn0(bounds, threshold))
    return tuple(sorted(ends))


FOE_AVERAGE = 6
FOE_WORDS = 6400


def foe_errors(modulation, size, seed, est_w=foe_unit.ESTIMATOR_W, taps=None):
    """Errors (Hz) of the fourth-power estimates of the FOE model, or of its float counterpart when
    ``est_w`` is None, on EQ-bus symbols with the loop offset, the phase noise and the lower Es/N0 point."""
    P = LOOP_SIZES[size][0]
    syms = P // 2
    case = CarrierCase(modulation, (P, FOE_WORDS), seed)
    level = LOOP_LEVEL[modulation] * (math.sqrt(10.0) if modulation == "16qam" else math.sqrt(2.0))
    offset = np.exp(2j * np.pi * LOOP_OFFSET_HZ / SYMBOL_RATE * np.arange(case.sent.shape[1]))
    z = case.received(LOOP_POINTS[modulation][0]) * offset * level / math.sqrt(SYMBOL_ENERGY)
    hz = SYMBOL_RATE / (1 << foe_unit.PHASE_W)
    per_estimate = 1 << FOE_AVERAGE
    if est_w is None:
        model = foe_unit.FoeModel(P, taps=taps)
        k = model.positions
        previous = np.concatenate([np.zeros((2, 1)), z[:, :-1]], axis=1)
        products = (z * np.conj(previous)) ** 4
        words = products.reshape(2, FOE_WORDS, syms)[:, :, k].sum(axis=(0, 2))
        sums = words[: FOE_WORDS // per_estimate * per_estimate].reshape(-1, per_estimate).sum(axis=1)
        return np.angle(sums[1:]) / 4.0 / (2 * np.pi) * SYMBOL_RATE - LOOP_OFFSET_HZ
    re = np.clip(np.round(z.real), -511, 511).astype(np.int64)
    im = np.clip(np.round(z.imag), -511, 511).astype(np.int64)
    model = foe_unit.FoeModel(P, est_w=est_w, taps=taps)
    ctrl = 1 | FOE_AVERAGE << 8
    model.reset(ctrl, 0)
    found = []
    for word in range(FOE_WORDS):
        span = slice(word * syms, (word + 1) * syms)
        count = model.estimates
        model.step(1, int(word == 0), 0, (re[0, span], im[0, span]), (re[1, span], im[1, span]), ctrl, 0)
        if model.estimates > count:
            found.append(model.pending[-1][2])
    # the first estimate also holds the product across the reset, so it is left out
    return np.array(found[1:], dtype=float) * hz - LOOP_OFFSET_HZ


def rms_hz(errors):
    """RMS of frequency differences, taken modulo the quarter-turn ambiguity of the fourth power."""
    span = SYMBOL_RATE / 4.0
    wrapped = (np.asarray(errors) + span / 2) % span - span / 2
    return float(np.sqrt(np.mean(wrapped**2)))
