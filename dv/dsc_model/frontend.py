"""Front end: DC removal, skew FIR, IQ correction, gain control, statistics."""

import math

import numpy as np

from . import fixed

LANES = ("XI", "XQ", "YI", "YQ")
SKEW_TAPS = 5
SKEW_HALF = 2
SKEW_COEF_W = 9
SKEW_FRAC = SKEW_COEF_W - 2
# z in half ADC LSB, the IQ outputs one bit wider
SKEW_W = 10
IQ_W = SKEW_W + 1
# fit band of the skew taps in cycles per sample, 0.55 of the Nyquist frequency
SKEW_BAND = 0.275
DC_DELAY = 8
AGC_DELAY = 10
STAT_WRITE_DELAY = 17
STAT_POINTS = 16


def skew_offsets(count=SKEW_TAPS):
    """Tap positions k of a `count`-tap skew FIR; tap k multiplies sample n - k."""
    return np.arange(count) - count // 2


def skew_gains(d, count=SKEW_TAPS, band=SKEW_BAND):
    """Least-squares fit over |f| <= band of the taps to a delay of d/32 sample.

    The normal equations are R h = p with R[j, k] = sinc(2·band·(j − k)) and
    p[k] = sinc(2·band·(k − d/32)).
    """
    k = skew_offsets(count)
    matrix = np.sinc(2.0 * band * (k[:, None] - k[None, :]))
    target = np.sinc(2.0 * band * (k - d / 32.0))
    return np.linalg.solve(matrix, target)


def skew_taps(d):
    """Taps h_k(d), k = -2..2, 7 fractional bits, for delay code d in 1/32 sample."""
    v = float(1 << SKEW_FRAC) * skew_gains(d)
    return (np.sign(v) * np.floor(np.abs(v) + 0.5)).astype(np.int64)


SKEW_TABLE = {d: skew_taps(d) for d in range(-32, 32)}


def dc_constants(P):
    K = 10 + math.ceil(math.log2(P))
    R = (2 * (1 << K) + P) // (2 * P)
    return K, R


class FeFields:
    """Front-end fields decoded from one committed set."""

    def __init__(self, regs):
        ctrl = regs["FE_CTRL"]
        self.dc_en = fixed.field(ctrl, 0, 1)
        self.skew_en = fixed.field(ctrl, 1, 1)
        self.iq_en = fixed.field(ctrl, 2, 1)
        self.agc_en = fixed.field(ctrl, 3, 1)
        self.dc_shift = fixed.field(ctrl, 8, 4)
        self.agc_shift = fixed.field(ctrl, 16, 4)
        skew = regs["FE_SKEW"]
        self.delay = [fixed.field(skew, 8 * l, 6, signed=True) for l in range(4)]
        self.iq = [
            tuple(fixed.field(regs[f"FE_IQ_{p}{c}"], 0, 16, signed=True) for c in "ABC")
            for p in "XY"
        ]
        target = regs["FE_AGC_TARGET"]
        self.target = [fixed.field(target, 0, 16), fixed.field(target, 16, 16)]
        self.gain = [fixed.field(regs["FE_GAIN_X"], 0, 16), fixed.field(regs["FE_GAIN_Y"], 0, 16)]
        self.window = fixed.field(regs["FE_STAT_CTRL"], 0, 5)


class FrontEnd:
    def __init__(self, P):
        self.P = P
        self.K, self.R = dc_constants(P)
        self.points = np.arange(STAT_POINTS) * (P // STAT_POINTS)
        self.stats = []
        self.gains = None

    def dc_removed(self, x, fields):
        """y of every lane (W, 4, P) in quarter LSB."""
        W, _, P = x.shape
        K, R = self.K, self.R
        sums = fixed.wrap(x.sum(axis=2), 16)
        mean = fixed.shift_round(sums * R, K - 6)
        est = np.zeros(4, dtype=np.int64)
        dq = np.zeros((W, 4), dtype=np.int64)
        dq_after = np.zeros((W, 4), dtype=np.int64)
        for w in range(W):
            if w >= DC_DELAY:
                dq[w] = dq_after[w - DC_DELAY]
            s = fields[w].dc_shift
            est = est + (mean[w] << (15 - s)) - (est >> s)
            dq_after[w] = (est + (1 << 18)) >> 19
        en = np.array([f.dc_en for f in fields], dtype=np.int64)
        y = 4 * x - (en[:, None] * dq)[:, :, None]
        self.dc_estimate = est
        return y

    def skewed(self, y, fields):
        """z of every lane (W, 4, P) in half LSB, the skew FIR with taps from each output word."""
        W, _, P = y.shape
        flat = y.transpose(1, 0, 2).reshape(4, W * P)
        padded = np.concatenate(
            [np.zeros((4, SKEW_HALF), np.int64), flat, np.zeros((4, SKEW_HALF), np.int64)], axis=1
        )
        z = np.zeros((W, 4, P), dtype=np.int64)
        for lane in range(4):
            codes = np.array([f.delay[lane] if f.skew_en else 0 for f in fields])
            taps = np.stack([SKEW_TABLE[int(d)] for d in codes])
            acc = np.zeros((W, P), dtype=np.int64)
            for j, k in enumerate(range(-SKEW_HALF, SKEW_HALF + 1)):
                start = SKEW_HALF - k
                seg = padded[lane, start : start + W * P].reshape(W, P)
                acc += taps[:, j : j + 1] * seg
            z[:, lane, :] = fixed.sat((acc + (1 << SKEW_FRAC)) >> (SKEW_FRAC + 1), SKEW_W)
        return z

    def iq_corrected(self, z, fields):
        W = z.shape[0]
        out = []
        for pol in range(2):
            coef = np.array(
                [f.iq[pol] if f.iq_en else (0x4000, 0x4000, 0) for f in fields], dtype=np.int64
            )
            a, b, c = (coef[:, i : i + 1] for i in range(3))
            i_in = z[:, 2 * pol, :]
            q_in = z[:, 2 * pol + 1, :]
            i_out = fixed.sat((a * i_in + (1 << 13)) >> 14, IQ_W)
            q_out = fixed.sat((b * q_in + c * i_in + (1 << 13)) >> 14, IQ_W)
            out.append((i_out, q_out))
        return out

    def run(self, x, regs_per_word):
        """Front end of words x (W, 4, P). Returns FE words (W, P) complex for X and Y."""
        x = np.asarray(x, dtype=np.int64)
        W, _, P = x.shape
        cache = {}
        fields = []
        for regs in regs_per_word:
            key = id(regs)
            if key not in cache:
                cache[key] = FeFields(regs)
            fields.append(cache[key])

        y = self.dc_removed(x, fields)
        z = self.skewed(y, fields)
        corrected = self.iq_corrected(z, fields)

        # gain and agc loop, one word at a time
        out = [np.zeros((W, P), dtype=complex) for _ in range(2)]
        power = np.zeros((W, 2), dtype=np.int64)
        gains = np.zeros((W, 2), dtype=np.int64)
        first = fields[0] if fields else None
        loop = [first.gain[p] << 16 for p in range(2)] if first else [0, 0]
        loop_after = np.zeros((W, 2), dtype=np.int64)
        for w in range(W):
            f = fields[w]
            for pol in range(2):
                if f.agc_en:
                    g = (loop_after[w - AGC_DELAY, pol] if w >= AGC_DELAY else first.gain[pol] << 16) >> 16
                else:
                    g = f.gain[pol]
                gains[w, pol] = g
                i_c, q_c = corrected[pol]
                o_i = fixed.sat((g * i_c[w] + (1 << 11)) >> 12, 10)
                o_q = fixed.sat((g * q_c[w] + (1 << 11)) >> 12, 10)
                out[pol][w] = o_i + 1j * o_q
                sel_i = o_i[self.points]
                sel_q = o_q[self.points]
                pw = int(fixed.sat_u((np.sum(sel_i * sel_i + sel_q * sel_q)) >> 7, 16))
                power[w, pol] = pw
                if f.agc_en:
                    step = (f.target[pol] - pw) * (1 << (16 - f.agc_shift))
                    loop[pol] = int(fixed.sat_u(loop[pol] + step, 32))
                else:
                    loop[pol] = f.gain[pol] << 16
                loop_after[w, pol] = loop[pol]
        self.gains = gains
        self.power = power
        self.stats = self.statistics(z, power, fields)
        return out[0], out[1]

    def statistics(self, z, power, fields):
        """Completed windows: the word that ends each and the registers written.

        The products are counted in quarter LSB squared, four times those of z.
        """
        W = z.shape[0]
        sel = 2 * z[:, :, self.points]
        sums = {}
        for pol, name in enumerate("XY"):
            i_in = sel[:, 2 * pol, :]
            q_in = sel[:, 2 * pol + 1, :]
            sums[name + "II"] = np.sum(i_in * i_in, axis=1)
            sums[name + "QQ"] = np.sum(q_in * q_in, axis=1)
            sums[name + "IQ"] = np.sum(i_in * q_in, axis=1)
        windows = []
        start = 0
        count = 0
        for w in range(W):
            if w > 0 and fields[w] is not fields[w - 1] and w % 10 == 0:
                start = w
            length = 1 << fields[w].window
            if w - start + 1 == length:
                count = (count + 1) & 0xFFFF
                entry = {"end_word": w, "write_word": w + STAT_WRITE_DELAY, "count": count}
                for key, v in sums.items():
                    entry["FE_STAT_" + key] = int(np.sum(v[start : w + 1])) >> fields[w].window
                px = int(np.sum(power[start : w + 1, 0])) >> fields[w].window
                py = int(np.sum(power[start : w + 1, 1])) >> fields[w].window
                entry["FE_POWER"] = (py << 16) | px
                windows.append(entry)
                start = w + 1
        return windows
