"""Bit-accurate model of the spectral tone unit (dsc_tone), one block at a time."""

import numpy as np

from . import cd as cd_unit
from . import fft, fixed

SPEC_W = 14
TONE_W = 32
MATRIX_TICKS = 5
ORDER = (0, 4, 2, 6, 1, 5, 3, 7)


def delta_ticks(N):
    """Ticks from the last row of a window to its estimate, 10 + log2 N."""
    return 10 + int(N).bit_length() - 1


class Sizes:
    def __init__(self, P, N):
        self.P = P
        self.N = N
        self.row = N // 8
        self.lanes = max(self.row // 16, 4)
        self.w_max = 4 * self.lanes - 8
        self.limit = N // 8 - 1


class Fields:
    def __init__(self, sizes, tone_ctrl, cd_delta):
        self.narrow_field = fixed.field(tone_ctrl, 0, 6)
        self.wide_field = fixed.field(tone_ctrl, 8, 6)
        self.avg = min(max(fixed.field(tone_ctrl, 16, 4), 1), 8)
        self.delta = fixed.field(cd_delta, 0, 12, signed=True)
        self.wide = min(self.wide_field, sizes.w_max)
        self.narrow = min(self.narrow_field, self.wide)
        self.centre = sizes.N // 4 + self.delta
        self.base = min(max((self.centre - self.wide) // 8, 0), sizes.row // 2 - sizes.lanes)


def matrices(sizes, fields, x, y, matrix_w=12):
    """Narrow and wide matrices of one block as two lists of eight parts.

    x and y are the H multiply outputs of the block in the row layout, complex
    integer arrays (8, N/8) with bin k1 + 8·k2 at [k1, k2]. matrix_w is the
    width of the rounded components, 12 in the design.
    """
    shift = SPEC_W - matrix_w
    lanes = np.arange(fields.base, fields.base + sizes.lanes)
    partner = lanes + sizes.row // 2
    bins = np.arange(8)[:, None] + 8 * lanes[None, :]

    def rounded(spectrum, columns):
        re = fft.sat(fft.rnd(np.real(spectrum[:, columns]).astype(np.int64), shift), matrix_w)
        im = fft.sat(fft.rnd(np.imag(spectrum[:, columns]).astype(np.int64), shift), matrix_w)
        return re, im

    low = {"x": rounded(x, lanes), "y": rounded(y, lanes)}
    high = {"x": rounded(x, partner), "y": rounded(y, partner)}
    result = []
    for half in (fields.narrow, fields.wide):
        mask = (bins >= fields.centre - half) & (bins <= fields.centre + half)
        parts = []
        for p in ("x", "y"):
            for q in ("x", "y"):
                ar, ai = low[p]
                br, bi = high[q]
                re = int(np.sum(np.where(mask, ar * br + ai * bi, 0)))
                im = int(np.sum(np.where(mask, ai * br - ar * bi, 0)))
                parts += [re, im]
        result.append(parts)
    return result[0], result[1]


def wide_matrix_float(sizes, fields, x, y):
    """The wide matrix in double precision from the unrounded spectra, as a 2x2 array."""
    lanes = np.arange(fields.base, fields.base + sizes.lanes)
    bins = np.arange(8)[:, None] + 8 * lanes[None, :]
    mask = (bins >= fields.centre - fields.wide) & (bins <= fields.centre + fields.wide)
    low = (x[:, lanes], y[:, lanes])
    high = (x[:, lanes + sizes.row // 2], y[:, lanes + sizes.row // 2])
    return np.array([[np.sum(np.where(mask, low[p] * np.conj(high[q]), 0)) for q in range(2)] for p in range(2)])


def centroid_float(sizes, x, y, block, floor=0.0):
    """Σ |F|² and Σ f·|F|² above the floor over the block's quarter of the lanes, and Σ |F|², in double precision.

    x and y are the forward transform's output rows of the block. The floor
    of block b is float_floor of the last sum of block b − 2, as in the design.
    """
    s = block % 4
    i = np.arange(sizes.row // 4)
    m = np.where(i < sizes.row // 8, i, i - sizes.row // 4)
    power = np.abs(x[:, 4 * i + s]) ** 2 + np.abs(y[:, 4 * i + s]) ** 2
    clipped = np.maximum(power - floor, 0.0)
    f = np.arange(8)[:, None] + 8 * s + 32 * m[None, :]
    return float(np.sum(clipped)), float(np.sum(f * clipped)), float(np.sum(power))


def float_floor(sizes, block_power):
    """One eighth of the mean power of a lane and row of a block whose sum is block_power."""
    return block_power / (2 * sizes.N)


class FloatCentroid:
    """Window sums of centroid_float with the floor of the block two back."""

    def __init__(self, sizes):
        self.sizes = sizes
        self.block_power = [0.0, 0.0]
        self.power = 0.0
        self.moment = 0.0

    def add(self, x, y, block):
        parity = block % 2
        floor = float_floor(self.sizes, self.block_power[parity])
        power, moment, total = centroid_float(self.sizes, x, y, block, floor)
        self.block_power[parity] = total
        self.power += power
        self.moment += moment

    def take(self):
        value = self.moment / self.power
        self.power = self.moment = 0.0
        return value


def centroid_sums(sizes, x, y, block, power_w=10, floor=0):
    """Σ P'' and Σ f·P'' of one block over its rotating quarter of the lanes, and Σ P'.

    P'' is P' less the floor, limited at zero (Spectral tone, Centroid and
    offset estimate).

    x and y are the forward transform's output rows, before the H multiply.
    power_w is the width of the rounded components, 10 in the design, and
    P' keeps the headroom of the sums at other widths.
    """
    shift = SPEC_W - power_w
    reduce = 6 + 2 * (power_w - 10)
    s = block % 4
    count = sizes.row // 4
    i = np.arange(count)
    lanes = 4 * i + s
    m = np.where(i < sizes.row // 8, i, i - sizes.row // 4)
    power = np.zeros((8, count), dtype=np.int64)
    for spectrum in (x, y):
        for part in (np.real(spectrum[:, lanes]), np.imag(spectrum[:, lanes])):
            e = fft.sat(fft.rnd(part.astype(np.int64), shift), power_w)
            power += e * e
    reduced = power >> reduce if reduce >= 0 else power << -reduce
    clipped = np.maximum(reduced - floor, 0)
    f = np.arange(8)[:, None] + 8 * s + 32 * m[None, :]
    return int(np.sum(clipped)), int(np.sum(f * clipped)), int(np.sum(reduced))


def estimate(sizes, power, moment):
    if power == 0:
        return 0
    magnitude = min((2 * abs(moment) + power) // (2 * power), sizes.limit)
    return magnitude if moment >= 0 else -magnitude


def pack_matrix(parts):
    return fixed.pack(parts, TONE_W)


class ToneModel:
    """Blocks are taken in order from the last reset.

    ``block`` takes the spectra of one block with the epoch it carries and the
    committed words in force when its row 0 is taken, which are loaded when
    the epoch differs from the unit's own. x and y are the H multiply output
    rows and ``forward`` the pair of forward output rows of the same block.
    It returns the matrices and, when the block closes a centroid window, the
    estimate record.
    """

    def __init__(self, P, N, tone_ctrl=None, cd_delta=0):
        self.sizes = Sizes(P, N)
        self.reset(tone_ctrl, cd_delta)

    def reset(self, tone_ctrl=None, cd_delta=0):
        """The fields are those committed at the reset; without them, those of block 0."""
        self.blocks = 0
        self.epoch = 0
        self.fields = None if tone_ctrl is None else Fields(self.sizes, tone_ctrl, cd_delta)
        self.window_power = 0
        self.window_moment = 0
        self.window_count = 0
        self.block_power = [0, 0]
        self.status_delta = 0
        self.status_power = 0

    def block(self, x, y, epoch, tone_ctrl, cd_delta, *, forward):
        if self.fields is None or epoch != self.epoch:
            self.fields = Fields(self.sizes, tone_ctrl, cd_delta)
            self.epoch = epoch
            self.window_power = 0
            self.window_moment = 0
            self.window_count = 0
        narrow, wide = matrices(self.sizes, self.fields, x, y)
        parity = self.blocks % 2
        floor = self.block_power[parity] >> self.sizes.N.bit_length()
        power, moment, total = centroid_sums(self.sizes, forward[0], forward[1], self.blocks, floor=floor)
        self.block_power[parity] = total
        self.window_power += power
        self.window_moment += moment
        self.window_count += 1
        record = {
            "block": self.blocks,
            "epoch": self.epoch,
            "narrow": narrow,
            "wide": wide,
            "delta": None,
        }
        if self.window_count == 1 << self.fields.avg:
            delta = estimate(self.sizes, self.window_power, self.window_moment)
            self.status_delta = (delta & 0xFFF) | (1 << 31)
            self.status_power = self.window_power
            record["delta"] = delta
            record["delta_freq"] = (delta << (21 - (self.sizes.N.bit_length() - 1))) & 0xFFFFF
            record["power"] = self.window_power
            record["moment"] = self.window_moment
            self.window_power = 0
            self.window_moment = 0
            self.window_count = 0
        self.blocks += 1
        return record


def block_rows(P, N, fe_x, fe_y, schedule, blocks):
    """Forward and H multiply output of every block, by the CD model's own steps.

    fe_x and fe_y are the FE words of the CD model, and schedule gives the
    committed set of each block. Each entry is ((forward x, forward y),
    (multiplied x, multiplied y)), complex integer arrays in the row layout.
    """
    comp = cd_unit.CdComp(P, N)
    result = []
    for b in range(blocks):
        regs = schedule.for_block(b)
        pairs = [comp.rows(comp.block(np.asarray(stream).reshape(-1), b), regs) for stream in (fe_x, fe_y)]
        result.append(((pairs[0][0], pairs[1][0]), (pairs[0][1], pairs[1][1])))
    return result


def block_spectra(P, N, fe_x, fe_y, schedule, blocks):
    """H multiply output of every block in the row layout, as pairs (x, y)."""
    return [multiplied for _, multiplied in block_rows(P, N, fe_x, fe_y, schedule, blocks)]
