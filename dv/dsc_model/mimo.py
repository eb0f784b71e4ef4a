"""Bit-accurate model of the 2x2 T/2 MIMO equalizer datapath (dsc_mimo)."""

import numpy as np

from dsc_model import fixed

NUM_TAPS = 15
HISTORY = NUM_TAPS - 1
FILTERS = 4
CD_W = 10
TAP_W = 12
MIMO_TAP_W = 10
EQ_W = 10
TAP_SHIFT = 10
LATENCY = 6


def pack_taps(re, im):
    """Taps (4, 15) real and imaginary to the s_tap integer, tap 15·f + j."""
    return fixed.pack_complex(np.ravel(re), np.ravel(im), TAP_W)


def round_output(acc, shift=MIMO_TAP_W - 2):
    return fixed.sat(fixed.shift_round(acc, shift, fixed.ROUND_HALF_UP), EQ_W)


class MimoModel:
    """One EQ word per CD word, with 14 samples of history per polarization.

    Samples and taps are (real, imaginary) pairs of int64 arrays. Taps are
    indexed [filter, j] with filters XX, XY, YX, YY, and given as on the tap
    bus of ``bus_w`` bits (1.0 = 2^(bus_w - 2)). The filters multiply the
    upper ``tap_w`` bits of each, 1.0 = 2^(tap_w - 2).
    """

    def __init__(self, P, tap_w=MIMO_TAP_W, bus_w=TAP_W):
        self.P = P
        self.tap_shift = tap_w - 2
        self.drop = bus_w - tap_w
        self.reset()

    def reset(self):
        zero = np.zeros(HISTORY, dtype=np.int64)
        self.history = {"x": (zero.copy(), zero.copy()), "y": (zero.copy(), zero.copy())}

    def _windows(self, name, re, im):
        hist_re, hist_im = self.history[name]
        full_re = np.concatenate([hist_re, fixed.as_int(re)])
        full_im = np.concatenate([hist_im, fixed.as_int(im)])
        # window[k, j] is sample n0 - j with n0 = 2k, offset by the history
        index = HISTORY + 2 * np.arange(self.P // 2)[:, None] - np.arange(NUM_TAPS)[None, :]
        return full_re[index], full_im[index], full_re[-HISTORY:], full_im[-HISTORY:]

    def step(self, valid, x, y, taps):
        """Filter one CD word; x, y are (re, im), taps (re, im) of shape (4, 15).

        Returns ((x_re, x_im), (y_re, y_im)) of P/2 symbols each. An invalid
        word leaves the history unchanged and its output is only computed.
        """
        xr, xi, x_hist_re, x_hist_im = self._windows("x", *x)
        yr, yi, y_hist_re, y_hist_im = self._windows("y", *y)
        hr, hi = (fixed.as_int(t) >> self.drop for t in taps)

        def fir(f, sr, si):
            acc_re = sr @ hr[f] - si @ hi[f]
            acc_im = si @ hr[f] + sr @ hi[f]
            return acc_re, acc_im

        xx_re, xx_im = fir(0, xr, xi)
        xy_re, xy_im = fir(1, yr, yi)
        yx_re, yx_im = fir(2, xr, xi)
        yy_re, yy_im = fir(3, yr, yi)
        shift = self.tap_shift
        out_x = (round_output(xx_re + xy_re, shift), round_output(xx_im + xy_im, shift))
        out_y = (round_output(yx_re + yy_re, shift), round_output(yx_im + yy_im, shift))
        if valid:
            self.history["x"] = (x_hist_re, x_hist_im)
            self.history["y"] = (y_hist_re, y_hist_im)
        return out_x, out_y


def direct(x, y, taps, P):
    """Straight convolution of whole sample streams, as a cross-check of MimoModel.

    x, y are complex int streams starting at sample 0 with zero history before.
    """
    hr, hi = (fixed.as_int(t) >> (TAP_W - MIMO_TAP_W) for t in taps)
    h = hr + 1j * hi
    count = len(x) // 2
    out_x = np.zeros(count, dtype=complex)
    out_y = np.zeros(count, dtype=complex)
    for k in range(count):
        n0 = 2 * k
        sx = np.array([x[n0 - j] if n0 - j >= 0 else 0 for j in range(NUM_TAPS)])
        sy = np.array([y[n0 - j] if n0 - j >= 0 else 0 for j in range(NUM_TAPS)])
        out_x[k] = np.sum(h[0] * sx + h[1] * sy)
        out_y[k] = np.sum(h[2] * sx + h[3] * sy)

    def rnd(v):
        return round_output(np.round(v.real).astype(np.int64)) + 1j * round_output(np.round(v.imag).astype(np.int64))

    return rnd(out_x), rnd(out_y)
