"""Fixed-point forward and inverse transforms, N = 8 x N/8, in the hardware's row layout.

Complex values are carried as pairs of int64 arrays (re, im). A block is an
(8, M) array pair with M = N/8: row n1 and lane n2 of the forward input hold
sample n1·M + n2, row k1 and lane k2 of the forward output hold bin
k1 + 8·k2.
"""

import math

import numpy as np

from . import fixed

TABLE_SIZE = 2048
BITREV3 = (0, 4, 2, 6, 1, 5, 3, 7)


def rnd(v, s):
    """Round half away from zero after a shift by s: floor((v + 2^(s-1) - [v<0]) / 2^s).

    A negative s shifts left exactly.
    """
    v = np.asarray(v, dtype=np.int64)
    if s <= 0:
        return v << (-s)
    return (v + (1 << (s - 1)) - (v < 0)) >> s


def sat(v, w):
    return fixed.sat(v, w)


class Twiddles:
    """The table of 2048 entries and the W_8 constant with `width` bits, 2 of them integer."""

    def __init__(self, width=12):
        self.frac = width - 2
        scale = float(1 << self.frac)
        t = np.arange(TABLE_SIZE)
        self.cos = np.array([math.floor(scale * math.cos(2 * math.pi * k / TABLE_SIZE) + 0.5) for k in t], np.int64)
        self.sin = np.array([math.floor(scale * math.sin(2 * math.pi * k / TABLE_SIZE) + 0.5) for k in t], np.int64)
        self.c8_frac = self.frac - 2
        self.c8 = math.floor((1 << self.c8_frac) / math.sqrt(2.0) + 0.5)

    def multiply(self, re, im, t, inverse, shift, width):
        """Multiply by c(t) -/+ j s(t), then rnd(frac + shift) and sat."""
        c = self.cos[t % TABLE_SIZE]
        s = self.sin[t % TABLE_SIZE]
        if inverse:
            pr = re * c - im * s
            pi = re * s + im * c
        else:
            pr = re * c + im * s
            pi = im * c - re * s
        return sat(rnd(pr, self.frac + shift), width), sat(rnd(pi, self.frac + shift), width)

    def rot8(self, re, im, k, inverse):
        """Multiply by W_8^k (forward) or W_8^-k (inverse), k = 0..3."""
        c, f = self.c8, self.c8_frac
        if k == 0:
            return re, im
        if not inverse:
            if k == 1:
                return rnd(c * (re + im), f), rnd(c * (im - re), f)
            if k == 2:
                return im, -re
            return rnd(c * (im - re), f), -rnd(c * (re + im), f)
        if k == 1:
            return rnd(c * (re - im), f), rnd(c * (re + im), f)
        if k == 2:
            return -im, re
        return -rnd(c * (re + im), f), rnd(c * (re - im), f)


TWIDDLES = Twiddles()
COS, SIN = TWIDDLES.cos, TWIDDLES.sin
C8 = TWIDDLES.c8


def cmul_j(re, im, k):
    """Multiply by j^k exactly."""
    k %= 4
    if k == 0:
        return re, im
    if k == 1:
        return -im, re
    if k == 2:
        return -re, -im
    return im, -re


def twiddle(re, im, t, inverse, shift, width):
    """Multiply by c(t) -/+ j s(t) with 10 fraction bits, then rnd(10 + shift) and sat."""
    return TWIDDLES.multiply(re, im, t, inverse, shift, width)


def radices(M):
    stages = int(round(math.log2(M)))
    if 1 << stages != M:
        raise ValueError(f"row size {M} is not a power of two")
    return [4] * (stages // 2) if stages % 2 == 0 else [2] + [4] * (stages // 2)


def digit_reverse(M):
    """out[k] = i: element i of the last stage holds output index k."""
    rad = radices(M)
    G = M
    qs = []
    for rho in rad:
        qs.append(G // rho)
        G //= rho
    perm = np.zeros(M, dtype=np.int64)
    for i in range(M):
        rest = i
        k = 0
        weight = 1
        for rho, Q in zip(rad, qs):
            m = rest // Q
            rest -= m * Q
            k += m * weight
            weight *= rho
        perm[k] = i
    return perm


def row_transform(re, im, inverse, width, tw=TWIDDLES):
    """M-point DFT (or unnormalized IDFT) along the last axis, stage by stage."""
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    lead = re.shape[:-1]
    M = re.shape[-1]
    rad = radices(M)
    G = M
    for r, rho in enumerate(rad):
        Q = G // rho
        last = r == len(rad) - 1
        shift = 1 if (rho == 4 or not inverse) else 0
        zr = re.reshape(lead + (M // G, rho, Q))
        zi = im.reshape(lead + (M // G, rho, Q))
        out_r = np.empty_like(zr)
        out_i = np.empty_like(zi)
        p = np.arange(Q)
        for m in range(rho):
            br = np.zeros(lead + (M // G, Q), dtype=np.int64)
            bi = np.zeros_like(br)
            for q in range(rho):
                if rho == 4:
                    k = (q * m) * (1 if inverse else 3)
                else:
                    k = 2 * q * m
                tr, ti = cmul_j(zr[..., q, :], zi[..., q, :], k)
                br = br + tr
                bi = bi + ti
            if last:
                out_r[..., m, :] = sat(rnd(br, shift), width)
                out_i[..., m, :] = sat(rnd(bi, shift), width)
            else:
                t = (p * m * TABLE_SIZE // G) % TABLE_SIZE
                out_r[..., m, :], out_i[..., m, :] = tw.multiply(br, bi, t, inverse, shift, width)
        re = out_r.reshape(lead + (M,))
        im = out_i.reshape(lead + (M,))
        G = Q
    perm = digit_reverse(M)
    return re[..., perm], im[..., perm]


def rot8(re, im, k, inverse):
    """Multiply by W_8^k (forward) or W_8^-k (inverse) with C8 = 181, k = 0..3."""
    return TWIDDLES.rot8(re, im, k, inverse)


def general_twiddle(re, im, N, inverse, width, tw=TWIDDLES):
    """Row k1 (axis 0, natural order), lane n2 (axis 1): W_N^(n2·k1)."""
    M = N // 8
    k1 = np.arange(8)[:, None]
    n2 = np.arange(M)[None, :]
    t = (n2 * k1 * (TABLE_SIZE // N)) % TABLE_SIZE
    return tw.multiply(re, im, t, inverse, 0, width)


def forward_columns(ar, ai, tw=TWIDDLES):
    """8-point DIF down the rows (..., 8, M) in natural order; rows by k1."""
    u = [(ar[..., p, :] + ar[..., p + 4, :], ai[..., p, :] + ai[..., p + 4, :]) for p in range(4)]
    v = [tw.rot8(ar[..., p, :] - ar[..., p + 4, :], ai[..., p, :] - ai[..., p + 4, :], p, False) for p in range(4)]
    rows = [None] * 8
    for h, ks in ((u, (0, 4, 2, 6)), (v, (1, 5, 3, 7))):
        e0 = (h[0][0] + h[2][0], h[0][1] + h[2][1])
        e1 = (h[1][0] + h[3][0], h[1][1] + h[3][1])
        f0 = (h[0][0] - h[2][0], h[0][1] - h[2][1])
        f1 = cmul_j(h[1][0] - h[3][0], h[1][1] - h[3][1], 3)
        outs = [
            (e0[0] + e1[0], e0[1] + e1[1]),
            (e0[0] - e1[0], e0[1] - e1[1]),
            (f0[0] + f1[0], f0[1] + f1[1]),
            (f0[0] - f1[0], f0[1] - f1[1]),
        ]
        for k1, val in zip(ks, outs):
            rows[k1] = val
    return np.stack([r[0] for r in rows], axis=-2), np.stack([r[1] for r in rows], axis=-2)


def inverse_columns(br, bi, tw=TWIDDLES):
    """8-point DIT down rows by k1; the unscaled rows by n1 as a list of eight (re, im) pairs."""
    c = [(br[..., BITREV3[t], :], bi[..., BITREV3[t], :]) for t in range(8)]
    z = [None] * 8
    for w in range(4):
        a, b = c[2 * w], c[2 * w + 1]
        z[2 * w] = (a[0] + b[0], a[1] + b[1])
        z[2 * w + 1] = (a[0] - b[0], a[1] - b[1])
    y = [None] * 8
    for base in (0, 4):
        for i in (0, 1):
            h = z[base + 2 + i]
            if i == 1:
                h = cmul_j(h[0], h[1], 1)
            y[base + i] = (z[base + i][0] + h[0], z[base + i][1] + h[1])
            y[base + 2 + i] = (z[base + i][0] - h[0], z[base + i][1] - h[1])
    x = [None] * 8
    for i in range(4):
        h = tw.rot8(y[4 + i][0], y[4 + i][1], i, True)
        x[i] = (y[i][0] + h[0], y[i][1] + h[1])
        x[i + 4] = (y[i][0] - h[0], y[i][1] - h[1])
    return x


def forward(xr, xi, N, in_w=10, out_w=14):
    """Forward transform of one or more blocks (..., 8, M). Returns rows by k1."""
    B = in_w
    br, bi = forward_columns(2 * np.asarray(xr, dtype=np.int64), 2 * np.asarray(xi, dtype=np.int64))
    br, bi = general_twiddle(br, bi, N, False, B + 4)
    br, bi = row_transform(br, bi, False, B + 4)
    return sat(br, out_w), sat(bi, out_w)


def inverse(Xr, Xi, N, in_w=14, out_w=10):
    """Inverse transform of blocks (..., 8, M) given with rows by k1. Returns rows by n1."""
    B = in_w
    br, bi = row_transform(np.asarray(Xr, np.int64), np.asarray(Xi, np.int64), True, B)
    br, bi = general_twiddle(br, bi, N, True, B)
    x = inverse_columns(br, bi)
    xr = np.stack([sat(rnd(v[0], 4), out_w) for v in x], axis=-2)
    xi = np.stack([sat(rnd(v[1], 4), out_w) for v in x], axis=-2)
    return xr, xi


def scale_exponents(N):
    S = len(radices(N // 8))
    SF = S - 1
    SI = int(round(math.log2(N))) - SF
    return SF, SI


def bins_to_rows(X):
    """Natural-order spectrum (..., N) to the row layout (..., 8, M): row k1, lane k2 = bin k1 + 8·k2."""
    N = X.shape[-1]
    return X.reshape(X.shape[:-1] + (N // 8, 8)).swapaxes(-1, -2)


def rows_to_bins(R):
    M = R.shape[-1]
    return R.swapaxes(-1, -2).reshape(R.shape[:-2] + (8 * M,))
