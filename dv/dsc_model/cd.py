"""CD compensation: overlap-save framer, transforms, H_CD multiply, deframer."""

import numpy as np

from . import fft, fixed

FE_W = 10
SPEC_W = 14
CD_W = 10
COEF_W = 10
COEF_ONE = 1 << (COEF_W - 2)
PHASE_W = 14
PSI_W = 10
# sine and cosine of the first octant, entries 0 to 2^(PSI_W - 3)
OCTANT = 1 << (PSI_W - 3)
SINCOS_COS = np.floor(COEF_ONE * np.cos(2 * np.pi * np.arange(OCTANT + 1) / (1 << PSI_W)) + 0.5).astype(np.int64)
SINCOS_SIN = np.floor(COEF_ONE * np.sin(2 * np.pi * np.arange(OCTANT + 1) / (1 << PSI_W)) + 0.5).astype(np.int64)
# T of the matched filter, 1.0 = 2^RRC_FRAC
RRC_FRAC = 10


def word_latency(P, N):
    """Λ: CD word w is loaded on the tick of FE word w + Λ."""
    stages = len(fft.radices(N // 8))
    return 41 + 6 * stages - -(-(N // 8 + 1) // P)


def row_completion(P, N):
    """C_j and E_j: the word (minus 10b) on which row j completes and on which it leaves."""
    ovl = N - 10 * P
    row = N // 8
    C = [(-ovl + (j + 1) * row - 1) // P for j in range(8)]
    E = []
    for j in range(8):
        E.append(max(C[j], 0) if j == 0 else max(C[j], E[j - 1] + 1))
    return C, E


def cd_fields(regs):
    v = fixed.field(regs["CD_VALUE"], 0, 18, signed=True)
    s = fixed.field(regs["CD_SCALE"], 0, 32)
    d = fixed.field(regs["CD_DELTA"], 0, 12, signed=True)
    return v, s, d


def coef_phase(N, regs):
    """ψ for every bin in the row layout (8, N/8): phase in 2^-PSI_W turn."""
    row = N // 8
    v, s, d = cd_fields(regs)
    drop = 32 - PHASE_W
    mask = (1 << PHASE_W) - 1
    beta = ((v * s) >> 20) & 0xFFFF_FFFF
    dh = d >> 3
    dl = d - 8 * dh
    ms = -N // 16 - dh
    k2 = np.arange(row, dtype=np.int64)
    m = ms + (k2 + N // 16) % row
    slope = ((16 * beta * m) & 0xFFFF_FFFF) >> drop
    base = ((64 * beta * m * m) & 0xFFFF_FFFF) >> drop
    r = np.arange(8, dtype=np.int64)[:, None] - dl
    rowterm = ((beta * r * r) & 0xFFFF_FFFF) >> drop
    half = 1 << (PHASE_W - PSI_W - 1)
    theta = (base[None, :] + ((r * slope[None, :]) & mask) + rowterm + half) & mask
    return theta >> (PHASE_W - PSI_W)


def coef_phase_term(N, regs):
    """Phase term e = (cos, -sin) of every bin in the row layout (8, N/8), 1.0 = COEF_ONE."""
    psi = coef_phase(N, regs)
    o = psi >> (PSI_W - 3)
    f = psi & (OCTANT - 1)
    g = np.where(o % 2 == 0, f, OCTANT - f)
    c = SINCOS_COS[g]
    s = SINCOS_SIN[g]
    cos = np.select([o == 0, o == 1, o == 2, o == 3, o == 4, o == 5, o == 6], [c, s, -s, -c, -c, -s, s], c)
    sin = np.select([o == 0, o == 1, o == 2, o == 3, o == 4, o == 5, o == 6], [s, c, c, s, -s, -c, -c], -s)
    return cos, -sin


# receive matched filter


def rrc_amplitude(u):
    """Root-raised-cosine magnitude A at u, the distance from the centre in units of the symbol rate."""
    u = np.asarray(u, dtype=float)
    taper = np.cos(5 * np.pi * (np.clip(u, 0.45, 0.55) - 0.45))
    return np.where(u <= 0.45, 1.0, np.where(u >= 0.55, 0.0, taper))


def rrc_table(N):
    """T(a) = round(1024·A(2a/N)) for a = 0 to N/2, round half away from zero."""
    scaled = 1024.0 * rrc_amplitude(2.0 * np.arange(N // 2 + 1) / N)
    table = np.floor(scaled + 0.5).astype(np.int64)
    if np.any(np.abs(scaled - np.floor(scaled) - 0.5) < 1e-9):
        raise ValueError(f"T has a tie at N = {N}")
    return table


def rrc_band(N):
    """BS and BE, the first and last distance with 0 < T(a) < 1024."""
    table = rrc_table(N)
    inside = np.flatnonzero((table > 0) & (table < 1024))
    return int(inside[0]), int(inside[-1])


def delta_margin(N):
    """DM, the largest |δ| for which the edge lanes hold the whole roll-off band."""
    return 3 * N // 64


def centred_bins(N):
    """f_k of every bin in the row layout (8, N/8)."""
    k = np.arange(N)
    return fft.bins_to_rows(np.where(k < N // 2, k, k - N))


LANE_INNER = 0
LANE_EDGE = 1
LANE_OUTER = 2


def lane_classes(N):
    """Class of every lane k2 from the bins it holds and the reach of δ."""
    start, end = rrc_band(N)
    margin = delta_margin(N)
    distance = np.abs(centred_bins(N))
    edge = np.any((distance >= start - margin) & (distance <= end + margin), axis=0)
    inner = np.all(distance < start - margin, axis=0)
    return np.where(edge, LANE_EDGE, np.where(inner, LANE_INNER, LANE_OUTER))


def coef_magnitude(N, regs):
    """T of every bin in the row layout: T(|f_k - δ|) in edge lanes, 1024 or 0 elsewhere."""
    _, _, d = cd_fields(regs)
    table = rrc_table(N)
    distance = np.minimum(np.abs(centred_bins(N) - d), N // 2)
    classes = lane_classes(N)[None, :]
    return np.where(classes == LANE_EDGE, table[distance], np.where(classes == LANE_INNER, 1024, 0))


def coef_rows(N, regs):
    """Coefficients h (re, im) of every bin in the row layout (8, N/8), 1.0 = COEF_ONE."""
    er, ei = coef_phase_term(N, regs)
    magnitude = coef_magnitude(N, regs)
    return fft.rnd(magnitude * er, RRC_FRAC), fft.rnd(magnitude * ei, RRC_FRAC)


def coef_exact(N, regs):
    """exp(-j·2π·β·(f_k - δ)²) in double precision, in the row layout."""
    v, s, d = cd_fields(regs)
    beta = v * s * 2.0**-52
    k = np.arange(N)
    fk = np.where(k < N // 2, k, k - N)
    return fft.bins_to_rows(np.exp(-2j * np.pi * beta * (fk - d) ** 2.0))


def magnitude_exact(N, regs):
    """A(2·|f_k - δ|/N) in the edge lanes, 1 in the inner and 0 in the outer lanes, in the row layout."""
    _, _, d = cd_fields(regs)
    classes = lane_classes(N)[None, :]
    edge = rrc_amplitude(2.0 * np.abs(centred_bins(N) - d) / N)
    return np.where(classes == LANE_EDGE, edge, np.where(classes == LANE_INNER, 1.0, 0.0))


def hmul(xr, xi, hr, hi):
    yr = fft.sat(fft.rnd(xr * hr - xi * hi, COEF_W - 2), SPEC_W)
    yi = fft.sat(fft.rnd(xr * hi + xi * hr, COEF_W - 2), SPEC_W)
    return yr, yi


class CdComp:
    def __init__(self, P, N):
        self.P = P
        self.N = N
        self.hop = 10 * P
        self.ovl = N - self.hop
        self.row = N // 8
        self._coef = {}

    def block(self, stream, b):
        """Samples 10Pb - overlap to 10Pb + 10P - 1 of a polarization; earlier ones are zero."""
        start = self.hop * b - self.ovl
        out = np.zeros(self.N, dtype=stream.dtype)
        lo = max(start, 0)
        hi = min(start + self.N, len(stream))
        if hi > lo:
            out[lo - start : hi - start] = stream[lo:hi]
        return out

    def kept(self, block_out):
        """The middle 10P samples of a block, from offset overlap/2."""
        k0 = self.ovl // 2
        return block_out[k0 : k0 + self.hop]

    def coefficients(self, regs):
        key = (regs["CD_VALUE"], regs["CD_SCALE"], regs["CD_DELTA"])
        if key not in self._coef:
            self._coef[key] = coef_rows(self.N, regs)
        return self._coef[key]

    def rows(self, samples, regs):
        """Forward output and H multiply output of one block, complex (8, N/8) in the row layout."""
        xr = np.real(samples).astype(np.int64).reshape(8, self.row)
        xi = np.imag(samples).astype(np.int64).reshape(8, self.row)
        fr, fi = fft.forward(xr, xi, self.N, FE_W, SPEC_W)
        hr, hi = self.coefficients(regs)
        yr, yi = hmul(fr, fi, hr, hi)
        return fr + 1j * fi, yr + 1j * yi

    def inverse(self, spectrum):
        yr = np.real(spectrum).astype(np.int64)
        yi = np.imag(spectrum).astype(np.int64)
        tr, ti = fft.inverse(yr, yi, self.N, SPEC_W, CD_W)
        return (tr + 1j * ti).reshape(self.N)

    def process_block(self, samples, regs):
        """One block of N complex samples (FE scale) to N output samples (CD scale)."""
        return self.inverse(self.rows(samples, regs)[1])

    def run(self, fe_x, fe_y, sets):
        """CD words for every complete block: (10·blocks, P) complex per polarization."""
        blocks = len(sets)
        outs = []
        for stream in (fe_x, fe_y):
            flat = np.asarray(stream).reshape(-1)
            words = np.zeros((10 * blocks, self.P), dtype=complex)
            for b in range(blocks):
                y = self.process_block(self.block(flat, b), sets[b])
                words[10 * b : 10 * b + 10] = self.kept(y).reshape(10, self.P)
            outs.append(words)
        return outs[0], outs[1]
