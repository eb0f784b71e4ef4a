"""Bit-accurate model of the demapper (dsc_demap)."""

import numpy as np

from dsc_model import fixed

EQ_W = 10
LLR_W = 5
LLR_MAX = 15
LLR_PER_SYM = 4
LATENCY = 6
MODE_QPSK = 0
MODE_16QAM = 1
CTRL_RESET = 0
SCALE_RESET = 0x0040_0040
LEVEL_RESET = 0x40


class Fields:
    """DEMAP_CTRL, DEMAP_SCALE and DEMAP_LEVEL decoded from their words."""

    def __init__(self, ctrl, scale, level):
        self.format = fixed.field(ctrl, 0, 1)
        self.diff = fixed.field(ctrl, 1, 1)
        self.scale_x = fixed.field(scale, 0, 12)
        self.scale_y = fixed.field(scale, 16, 12)
        self.level = fixed.field(level, 0, 9)


def metric_16qam(r, d):
    r = fixed.as_int(r)
    sign = np.where(r > 2 * d, 2 * r - 2 * d, np.where(r < -2 * d, 2 * r + 2 * d, r))
    amplitude = 2 * d - np.abs(r)
    return sign, amplitude


def differential(z_re, z_im, p_re, p_im):
    """Metrics of the quarter-turn step from p to z, in-phase and quadrature."""
    vr = z_re * p_re + z_im * p_im
    vi = z_im * p_re - z_re * p_im
    wr = np.clip((vr - vi + 128) >> 8, -2047, 2047)
    wi = np.clip((vr + vi + 128) >> 8, -2047, 2047)
    return wr, wi


def scale_llr(metric, scale):
    return np.clip((fixed.as_int(metric) * scale + 512) >> 10, -LLR_MAX, LLR_MAX)


class DemapModel:
    """LLR words from symbol words, with the epoch-loaded fields and the differential history."""

    def __init__(self, P, in_w=EQ_W):
        """``in_w`` narrows the symbol input, headroom kept and LSB moved up."""
        self.P = P
        self.syms = P // 2
        self.in_w = in_w
        self.reset(CTRL_RESET, SCALE_RESET, LEVEL_RESET)

    def reset(self, ctrl, scale, level):
        self.fields = Fields(ctrl, scale, level)
        self.epoch = 0
        self.previous = {"x": (0, 0), "y": (0, 0)}

    def load(self, valid, first, epoch, ctrl, scale, level):
        if valid and first and epoch != self.epoch:
            self.fields = Fields(ctrl, scale, level)
            self.epoch = epoch

    def _polarization(self, name, re, im, scale):
        f = self.fields
        re = self._narrow(fixed.as_int(re))
        im = self._narrow(fixed.as_int(im))
        llr = np.zeros((self.syms, LLR_PER_SYM), dtype=np.int64)
        if f.format == MODE_16QAM:
            sign_i, amp_i = metric_16qam(re, f.level)
            sign_q, amp_q = metric_16qam(im, f.level)
            metrics = (sign_i, sign_q, amp_i, amp_q)
        elif f.diff:
            prev_re = np.concatenate([[self.previous[name][0]], re[:-1]])
            prev_im = np.concatenate([[self.previous[name][1]], im[:-1]])
            metrics = differential(re, im, prev_re, prev_im)
        else:
            metrics = (re, im)
        for j, metric in enumerate(metrics):
            llr[:, j] = scale_llr(metric, scale)
        self.previous[name] = (int(re[-1]), int(im[-1]))
        return llr

    def _narrow(self, value):
        drop = EQ_W - self.in_w
        if drop <= 0:
            return value
        rounded = np.where(value < 0, -((-value + (1 << (drop - 1))) >> drop), (value + (1 << (drop - 1))) >> drop)
        return fixed.sat(rounded << drop, EQ_W)

    def step(self, valid, first, epoch, x, y, ctrl, scale, level):
        """One symbol word (x, y as (re, im) of P/2 symbols) with the committed words at its tick.

        Returns (mode, llrs of shape (P, 4)) for a valid word and None otherwise.
        """
        self.load(valid, first, epoch, ctrl, scale, level)
        if not valid:
            return None
        llr_x = self._polarization("x", *x, self.fields.scale_x)
        llr_y = self._polarization("y", *y, self.fields.scale_y)
        return self.fields.format, np.concatenate([llr_x, llr_y])


def unpack_llrs(word, P):
    return fixed.unpack(word, P * LLR_PER_SYM, LLR_W).reshape(P, LLR_PER_SYM)
