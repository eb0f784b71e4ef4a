"""Bit-accurate model of the frequency recovery (dsc_foe): NCO, rotation and estimator."""

import math

import numpy as np

from dsc_model import fixed

EQ_W = 10
PHASE_W = 20
ANGLE_W = 10
LATENCY = 7
ESTIMATE_TICKS = 21
FREQ_TICKS = 22
CTRL_RESET = 0x4903
NCO_RESET = 0
CORDIC_Z = 20
CORDIC_ITERATIONS = 16
ESTIMATOR_W = 12


def sin_table():
    a = np.arange(1 << ANGLE_W)
    cos = np.round(511 * np.cos(2 * np.pi * a / 1024)).astype(np.int64)
    sin = np.round(511 * np.sin(2 * np.pi * a / 1024)).astype(np.int64)
    return cos, sin


COS, SIN = sin_table()


def atan_steps(z_bits=CORDIC_Z, iterations=CORDIC_ITERATIONS):
    steps = []
    for i in range(iterations):
        full = round(2 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi))
        steps.append((full + (1 << (23 - z_bits))) >> (24 - z_bits))
    return steps


def cordic(x, y, z_bits=CORDIC_Z, iterations=CORDIC_ITERATIONS):
    """Vectoring CORDIC on Python ints; the angle of (x, y) in 2^z_bits per turn."""
    steps = atan_steps(z_bits, iterations)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << (z_bits - 1)
    for i in range(iterations):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + steps[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - steps[i]
    return z % (1 << z_bits)


def angle_estimate(sum_re, sum_im):
    """Frequency estimate (2^-20 turn per symbol) from a window sum."""
    u_re = sum_re if sum_re >= 0 else -sum_re - 1
    u_im = sum_im if sum_im >= 0 else -sum_im - 1
    high = (u_re | u_im).bit_length() - 1
    shift = max(0, high - 14)
    z = cordic(sum_re >> shift, sum_im >> shift)
    g = ((z + 8) >> 4) % (1 << 16)
    return 4 * fixed.to_signed(g, 16)


def rotate(re, im, angles):
    c = COS[angles]
    s = SIN[angles]
    vr = re * c + im * s + 256
    vi = im * c - re * s + 256
    return np.clip(vr >> 9, -511, 511), np.clip(vi >> 9, -511, 511)


def fourth_power(a_re, a_im, b_re, b_im, est_w=ESTIMATOR_W):
    """A wider estimator word keeps more fraction bits in both squarings, a narrower one fewer."""
    extra = est_w - ESTIMATOR_W
    high = (1 << (est_w - 1)) - 1
    dr = a_re * b_re + a_im * b_im
    di = a_im * b_re - a_re * b_im
    er = np.clip(_round_shift(dr, 7 - extra), -high, high)
    ei = np.clip(_round_shift(di, 7 - extra), -high, high)
    qr = np.clip(_round_shift(er * er - ei * ei, 9 + extra), -high, high)
    qi = np.clip(_round_shift(2 * er * ei, 9 + extra), -high, high)
    return qr * qr - qi * qi, 2 * qr * qi


def _round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value << -shift


class Fields:
    def __init__(self, ctrl, nco):
        self.track = fixed.field(ctrl, 0, 1)
        self.preload = fixed.field(ctrl, 1, 1)
        self.avg = min(fixed.field(ctrl, 8, 4), 12)
        self.smooth = fixed.field(ctrl, 12, 4)
        self.freq = fixed.field(nco, 0, PHASE_W, signed=True)


class FoeModel:
    """Word-by-word model driven once per tick, valid or not.

    ``step`` returns the rotated word with the A and F it used. ``estimate``
    and ``freq`` hold the status values after the tick's edge.
    """

    def __init__(self, P, nco_w=PHASE_W, est_w=ESTIMATOR_W, taps=None):
        """``nco_w`` is the NCO phase and frequency width (the frequency is
        rounded to it), ``est_w`` the estimator word and ``taps`` the estimator
        positions per word (8 from P = 80, else 2, when None)."""
        self.P = P
        self.syms = P // 2
        self.nco_w = nco_w
        self.est_w = est_w
        self.taps = (8 if P >= 80 else 2) if taps is None else taps
        self.positions = np.arange(self.taps) * (self.syms // self.taps)
        self.reset(CTRL_RESET, NCO_RESET)

    def _nco(self, freq):
        drop = PHASE_W - self.nco_w
        if drop <= 0:
            return freq
        return fixed.to_signed(((freq + (1 << (drop - 1))) >> drop << drop) % (1 << PHASE_W), PHASE_W)

    def reset(self, ctrl, nco):
        self.fields = Fields(ctrl, nco)
        self.epoch = 0
        self.phase = 0
        self.freq = self._nco(self.fields.freq)
        self.previous = {"x": (0, 0), "y": (0, 0)}
        self.count = 0
        self.sum = (0, 0)
        self.pending = []
        self.estimate = 0
        self.estimated = 0
        self.estimates = 0
        self.overridden = 0
        self.met = 0
        self.tick = 0

    def _word_sum(self, name, re, im):
        prev_re = np.concatenate([[self.previous[name][0]], re[:-1]])
        prev_im = np.concatenate([[self.previous[name][1]], im[:-1]])
        k = self.positions
        fr, fi = fourth_power(re[k], im[k], prev_re[k], prev_im[k], self.est_w)
        self.previous[name] = (int(re[-1]), int(im[-1]))
        return int(fr.sum()), int(fi.sum())

    def tracked(self, est, shift):
        """F moved towards the estimate by 2^-shift of the difference, rounded half up."""
        difference = est - self.freq
        if shift:
            difference = (difference + (1 << (shift - 1))) >> shift
        return self.freq + difference

    def step(self, valid, first, epoch, x, y, ctrl, nco):
        """One tick; x, y are (re, im) of P/2 symbols. Returns (x, y, A, F) of the word."""
        held_track = self.fields.track
        held_smooth = self.fields.smooth
        loaded = bool(valid and first and epoch != self.epoch)
        if loaded:
            self.fields = Fields(ctrl, nco)
            self.epoch = epoch
            self.count = 0
            self.sum = (0, 0)
            if self.fields.preload:
                self.freq = self._nco(self.fields.freq)
        phase, freq = self.phase, self.freq
        k = np.arange(self.syms, dtype=np.int64)
        angles = (((phase + k * freq + 512) >> 10) % (1 << ANGLE_W)).astype(np.int64)
        x_out = rotate(fixed.as_int(x[0]), fixed.as_int(x[1]), angles)
        y_out = rotate(fixed.as_int(y[0]), fixed.as_int(y[1]), angles)

        if valid:
            self.phase = (phase + self.syms * freq) % (1 << PHASE_W)
            sx = self._word_sum("x", fixed.as_int(x[0]), fixed.as_int(x[1]))
            sy = self._word_sum("y", fixed.as_int(y[0]), fixed.as_int(y[1]))
            self.sum = (self.sum[0] + sx[0] + sy[0], self.sum[1] + sx[1] + sy[1])
            self.count += 1
            if self.count == 1 << self.fields.avg:
                est = angle_estimate(*self.sum)
                # the estimate carries TRACK of the fields its window was taken with
                self.pending.append((self.tick + ESTIMATE_TICKS, self.tick + FREQ_TICKS, est, self.fields.track))
                self.estimates += 1
                self.count = 0
                self.sum = (0, 0)

        for write_tick, freq_tick, est, window_track in self.pending:
            if write_tick == self.tick:
                self.estimate = est
                self.estimated = 1
            if freq_tick == self.tick and held_track and window_track:
                self.met += int(loaded)
                # only a load that presets the frequency wins over the estimate
                if loaded and self.fields.preload:
                    self.overridden += 1
                else:
                    self.freq = self._nco(self.tracked(est, held_smooth))
        self.pending = [p for p in self.pending if p[1] > self.tick]
        self.tick += 1
        return x_out, y_out, phase, freq

    def status(self):
        estimate = fixed.wrap_u(self.estimate, PHASE_W) | (self.estimated << 31)
        return int(estimate), int(fixed.wrap_u(self.freq, PHASE_W))
