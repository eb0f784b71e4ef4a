"""Bit-accurate model of the carrier recovery (dsc_cpr)."""

from collections import deque
from dataclasses import dataclass

import numpy as np

from dsc_model import fixed, foe

EQ_W = 10
PH_W = 8
PHI_W = 14
TRACK_W = 22
SLOPE_W = 18
LOST_WORDS = 128
GROUP = 4
# groups each side of the Viterbi-Viterbi window for VV_WINDOW codes 0 to 3
VV_HALVES = (3, 7, 14, 14)
VV_WINDOW_RESET = 2
# a set value replaces the half-window of the field (width study only)
WINDOW_HALF = None
# groups each side of the phase-search window, HB
BPS_HALF = 6
CORDIC_Z = 14
CORDIC_ITERATIONS = 10
CTRL_RESET = 0x203
DEMAP_CTRL_RESET = 0
# level in use from reset: a DEMAP_LEVEL of 0 in QPSK
DEMAP_LEVEL_RESET = 0x40
FORMAT_16QAM = 1
STAGES = 28
TRACK_TO_OUTPUT = 3
FOE_LATENCY = 7
COARSE = 16
FINE = 8
COARSE_STEP = 64
FINE_STEP = 8
DISTANCE_CLAMP = 127
TRIAL_W = 10
TRIAL_SHIFT = TRIAL_W - 2
GAIN_ONE = 1024
GAIN_W = 12
GAIN_FRACTION = 12
GAIN_ACC_W = GAIN_W + GAIN_FRACTION
GAIN_DELAY = 5


def groups_per_word(P):
    return P // 2 // GROUP


def vv_half(ctrl):
    """Groups each side of the Viterbi-Viterbi window for a CPR_CTRL word."""
    if WINDOW_HALF is not None:
        return WINDOW_HALF
    return VV_HALVES[fixed.field(ctrl, 8, 2)]


def lookahead(P):
    """Words D that the widest window of any VV_WINDOW code reaches ahead of a word."""
    widest = max(VV_HALVES) if WINDOW_HALF is None else WINDOW_HALF
    return -(-max(widest, BPS_HALF) // groups_per_word(P))


def bps_lookahead(P):
    """Words DB that the phase-search window reaches ahead of a word."""
    return -(-BPS_HALF // groups_per_word(P))


def latency(P):
    return 2 * lookahead(P) + STAGES


def ph_delay(P):
    """PH_DELAY of dsc_adapt: from the EQ bus to the phase bus, in ticks."""
    return FOE_LATENCY + latency(P)


def cordic(x, y, z_bits=CORDIC_Z, iterations=CORDIC_ITERATIONS):
    """The vectoring CORDIC of foe.cordic on integer arrays."""
    steps = foe.atan_steps(z_bits, iterations)
    x = fixed.as_int(x)
    y = fixed.as_int(y)
    flip = x < 0
    z = np.where(flip, 1 << (z_bits - 1), 0).astype(np.int64)
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    for i in range(iterations):
        up = y >= 0
        x, y, z = (
            np.where(up, x + (y >> i), x - (y >> i)),
            np.where(up, y - (x >> i), y + (x >> i)),
            np.where(up, z + steps[i], z - steps[i]),
        )
    return z % (1 << z_bits)


def fourth_power(re, im):
    """u = z^4 scaled by 2^-22, rounded as the unit rounds it."""
    re = fixed.as_int(re)
    im = fixed.as_int(im)
    sr = np.clip((re * re - im * im + 64) >> 7, -2047, 2047)
    si = np.clip((2 * re * im + 64) >> 7, -2047, 2047)
    ur = (sr * sr - si * si + 128) >> 8
    ui = (2 * sr * si + 128) >> 8
    return ur, ui


def group_sums(re, im):
    ur, ui = fourth_power(re, im)
    return ur.reshape(-1, GROUP).sum(axis=1), ui.reshape(-1, GROUP).sum(axis=1)


def highest_bit(value):
    """Index of the highest set bit of non-negative integers, -1 for zero."""
    value = fixed.as_int(value)
    high = np.full(value.shape, -1, dtype=np.int64)
    for bit in range(48):
        high = np.where((value >> bit) != 0, bit, high)
    return high


def estimate(sum_re, sum_im):
    """theta (1/4096 turn, -512 to 511) from negated window sums."""
    sum_re = fixed.as_int(sum_re)
    sum_im = fixed.as_int(sum_im)
    u_re = np.where(sum_re >= 0, sum_re, -sum_re - 1)
    u_im = np.where(sum_im >= 0, sum_im, -sum_im - 1)
    shift = np.maximum(0, highest_bit(u_re | u_im) - 10)
    z = cordic(sum_re >> shift, sum_im >> shift)
    g = ((z + 8) >> 4) % 1024
    return np.where(g >= 512, g - 1024, g)


def signed_index(index, bits):
    return index - (1 << bits) if index >= 1 << (bits - 1) else index


def trial_table(phases, shift=TRIAL_SHIFT):
    """Rotation entries (cos, sin) at 1.0 = 2^shift for phases in 1/4096 turn."""
    angle = 2 * np.pi * np.asarray(phases) / 4096
    one = 1 << shift
    return np.round(one * np.cos(angle)).astype(np.int64), np.round(one * np.sin(angle)).astype(np.int64)


COARSE_PHASE = np.array([COARSE_STEP * signed_index(i, 4) for i in range(COARSE)])
FINE_PHASE = np.array([FINE_STEP * signed_index(j, 3) for j in range(FINE)])
COARSE_COS, COARSE_SIN = trial_table(COARSE_PHASE)
FINE_COS, FINE_SIN = trial_table(FINE_PHASE)


def trial_rotate(re, im, c, s):
    """rot(x, c, s) of the blind phase search, not clamped."""
    half = 1 << (TRIAL_SHIFT - 1)
    return (re * c + im * s + half) >> TRIAL_SHIFT, (im * c - re * s + half) >> TRIAL_SHIFT


def distance(re, im, level):
    """delta(w): clamped squared distance to the nearest 16QAM point, scaled by 2^-4."""

    def component(x):
        x = np.abs(x)
        a = np.where(x < 2 * level, np.abs(x - level), np.abs(x - 3 * level))
        return np.minimum(a, DISTANCE_CLAMP)

    return (component(re) ** 2 + component(im) ** 2) >> 4


def coarse_metrics(re, im, level):
    """C[m][i] of the groups of a word, shape (groups, 16)."""
    u_re, u_im = trial_rotate(re[:, None], im[:, None], COARSE_COS[None, :], COARSE_SIN[None, :])
    return distance(u_re, u_im, level).reshape(-1, GROUP, COARSE).sum(axis=1)


def fine_metrics(re, im, level, winners):
    """F[m][j] of the groups of a word at the fine trials of each group's coarse winner."""
    b = np.repeat(winners, GROUP)
    u_re, u_im = trial_rotate(re, im, COARSE_COS[b], COARSE_SIN[b])
    v_re, v_im = trial_rotate(u_re[:, None], u_im[:, None], FINE_COS[None, :], FINE_SIN[None, :])
    return distance(v_re, v_im, level).reshape(-1, GROUP, FINE).sum(axis=1)


def bps_estimate(coarse, fine):
    """theta from the coarse winners and fine window metrics of the groups."""
    return ((COARSE_PHASE[coarse] + FINE_PHASE[fine] + 512) % 1024) - 512


def apply_gain(re, im, gain):
    """Symbols scaled by gain/1024, rounded and clamped to the EQ bus."""
    scale = lambda v: np.clip((fixed.as_int(v) * gain + GAIN_ONE // 2) >> 10, -511, 511)
    return scale(re), scale(im)


def gain_power(re, im):
    """Power of the first symbol of every group, as the gain loop measures it."""
    return int(np.sum(re[::GROUP] ** 2 + im[::GROUP] ** 2))


def gain_target(level, groups):
    return 10 * groups * level * level


class Gain:
    """Gain loop of one polarization: the word at the input is scaled by the
    gain before the tick and updated by the word taken GAIN_DELAY ticks earlier."""

    def __init__(self, groups):
        self.groups = groups
        self.acc = GAIN_ONE << GAIN_FRACTION
        self.line = deque([None] * GAIN_DELAY)

    @property
    def gain(self):
        return self.acc >> GAIN_FRACTION

    def take(self, re, im, active, level, shift):
        """Scales one word (unity when not active) and advances the loop by one tick."""
        if active:
            re, im = apply_gain(re, im, self.gain)
        entry = None
        if active and shift:
            entry = (gain_target(level, self.groups) - gain_power(re, im), shift)
        self.line.append(entry)
        due = self.line.popleft()
        if due is not None:
            error, step = due
            self.acc = min(max(self.acc + (error >> step), 0), (1 << GAIN_ACC_W) - 1)
        return re, im


def rsh(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def limit_slope(value):
    return min(max(value, -(1 << (SLOPE_W - 1))), (1 << (SLOPE_W - 1)) - 1)


def jumps(theta, previous):
    """Quadrant jumps j of a word; previous is the last theta before it, or None."""
    before = np.concatenate([[0 if previous is None else previous], theta[:-1]])
    delta = theta - before
    j = np.where(delta >= 512, -1, np.where(delta < -512, 1, 0))
    if previous is None:
        j[0] = 0
    return j


def angles(nco, freq, syms):
    """NCO angles a[k] of foe.rst, 1024 per turn, from the A and F of the word."""
    k = np.arange(syms, dtype=np.int64)
    a = int(nco) % (1 << foe.PHASE_W)
    f = fixed.to_signed(freq, foe.PHASE_W)
    return ((a + k * f + 512) >> 10) % 1024


@dataclass
class Word:
    valid: int
    first: int
    epoch: int
    shift: int
    vv_half: int
    format: int
    level: int
    nco: int
    freq: int
    symbols: tuple
    sums: tuple
    coarse: tuple
    winners: tuple = None
    fine: tuple = None


@dataclass
class Ports:
    """Outputs of dsc_cpr in the cycle after a tick.

    ``x``, ``y`` are the (re, im) symbol arrays, ``ph_x``, ``ph_y`` the total
    phases on the phase bus (256 per turn, rounded half up) and ``unwrapped`` the per-group phases (PHI of X
    and Y) of the word on m_cpr_*, all None when ``valid`` is 0.
    ``slip_count``, ``phase`` and ``stat`` are the status after the tick and
    ``event`` is the level of evt_cpr_slip in the cycle after it.
    """

    valid: int
    first: int
    epoch: int
    x: tuple
    y: tuple
    ph_x: np.ndarray
    ph_y: np.ndarray
    unwrapped: tuple
    slip_count: tuple
    phase: tuple
    event: int

    @property
    def stat(self):
        count = (self.slip_count[0] & 0xFFFF) | (self.slip_count[1] & 0xFFFF) << 16
        phase = self.phase[0] | self.phase[1] << 16
        return count | phase << 32


class Polarization:
    """Unwrapping and second-order slip track of one polarization."""

    def __init__(self, syms):
        self.syms = syms
        self.quadrant = 0
        self.last_theta = None
        self.track = 0
        self.slope = 0
        self.error = 0
        self.last_freq = 0
        self.outside = False
        self.lost = 0
        self.words = 0
        # largest |dm| of the last word, phase seeds and limited slopes, for diagnosis
        self.distance = 0
        self.seeds = 0
        self.limited = 0

    def unwrap(self, theta):
        j = jumps(theta, self.last_theta)
        quadrant = (self.quadrant + np.cumsum(j)) % 16
        self.quadrant = int(quadrant[-1])
        self.last_theta = int(theta[-1])
        return (theta + 1024 * quadrant) % (1 << PHI_W)

    def _limit(self, slope):
        limited = limit_slope(slope)
        self.limited += limited != slope
        return limited

    def follow(self, phi, shift, freq=0):
        """Track check and update for a valid word rotated with NCO frequency ``freq``; returns 1 on a slip."""
        modulus = 1 << TRACK_W
        freq = int(fixed.to_signed(freq, foe.PHASE_W))
        if self.words >= 2:
            step = self.syms * (freq - self.last_freq) % modulus
            self.track = (self.track - step) % modulus
            self.slope = (self.slope - step) % modulus
        self.last_freq = freq
        last = int(phi[-1]) << 8
        error = fixed.to_signed(last - self.track, TRACK_W)
        slip = 0
        reseed = False
        if self.words >= 2:
            d = fixed.wrap(phi - (self.track >> 8), PHI_W)
            self.distance = int(np.abs(d).max())
            if abs(int(d[-1])) > 512:
                slip = int(not self.outside)
                self.outside = True
            elif np.all((d >= -256) & (d <= 256)):
                self.outside = False
            self.lost = self.lost + 1 if self.outside else 0
            reseed = self.lost == LOST_WORDS
            if reseed:
                self.lost = 0
                self.seeds += 1
        if self.words == 0:
            self.track, self.slope, self.error = last, 0, 0
        elif self.words == 1:
            self.slope = self._limit(error) % modulus
            self.track, self.error = (last + self.slope) % modulus, 0
        else:
            self.slope = self._limit(fixed.to_signed(self.slope + rsh(self.error, 2 * shift + 1), TRACK_W)) % modulus
            if reseed:
                self.track, self.error = (last + self.slope) % modulus, 0
            else:
                self.track = (self.track + self.slope + rsh(self.error, shift)) % modulus
                self.error = error
        self.words += 1
        return slip


class CprModel:
    """Tick-by-tick model of dsc_cpr at size P.

    Call ``step`` once per tick, valid or not, with the values on the input
    ports at that tick: ``valid``, ``first``, ``epoch``, the FOE words ``x``
    and ``y`` as (re, im) arrays of P/2 symbols, ``nco`` and ``freq`` as on
    m_foe_nco and m_foe_freq (20-bit words; ``freq`` may also be a signed
    int), and the committed words CPR_CTRL, DEMAP_CTRL and DEMAP_LEVEL. It
    returns ``Ports``, the outputs as they stand after the tick's clock edge
    and until the next tick.

    The word given at tick ``t`` is on m_cpr_* and m_ph_* in the ``Ports``
    returned by the step of tick ``t + latency(P) - 1``, so it is on the bus
    during tick ``t + latency(P)``. The track takes the word three ticks
    before the output register does, so its slip is counted, CPR_PHASE takes
    its last group and ``event`` is set in the step of tick
    ``t + latency(P) - 4``. ``reset(...)`` is a cycle with ``rst`` high, with
    the committed words of that cycle.
    """

    def __init__(self, P, ctrl=CTRL_RESET, demap_ctrl=DEMAP_CTRL_RESET, demap_level=DEMAP_LEVEL_RESET):
        self.P = P
        self.syms = P // 2
        self.groups = groups_per_word(P)
        self.ahead = lookahead(P)
        self.latency = latency(P)
        # statistics since construction, kept across resets
        self.formats = set()
        self.last_format = None
        self.switches = 0
        self.ties = [0, 0]
        self.reset(ctrl, demap_ctrl, demap_level)

    def reset(self, ctrl=CTRL_RESET, demap_ctrl=DEMAP_CTRL_RESET, demap_level=DEMAP_LEVEL_RESET):
        self._load(ctrl, demap_ctrl, demap_level)
        self.epoch = 0
        self.words = deque([self._blank() for _ in range(3 * self.ahead + 1)])
        self.polarizations = (Polarization(self.syms), Polarization(self.syms))
        self.gains = (Gain(self.groups), Gain(self.groups))
        self.out_line = deque([None] * (STAGES - 1))
        self.track_line = deque([None] * (STAGES - 1 - TRACK_TO_OUTPUT))
        self.slip_count = [0, 0]
        self.phase = [0, 0]
        self.slips = 0
        self.output = Ports(0, 0, 0, None, None, None, None, None, (0, 0), (0, 0), 0)

    def _load(self, ctrl, demap_ctrl, demap_level):
        self.shift = fixed.field(ctrl, 0, 4)
        self.gain_shift = fixed.field(ctrl, 4, 4)
        self.vv_half = vv_half(ctrl)
        self.format = fixed.field(demap_ctrl, 0, 1)
        self.level = fixed.field(demap_level, 0, 9)

    def _blank(self):
        zero = np.zeros(self.groups, dtype=np.int64)
        coarse = np.zeros((self.groups, COARSE), dtype=np.int64)
        fine = np.zeros((self.groups, FINE), dtype=np.int64)
        winners = np.zeros(self.groups, dtype=np.int64)
        return Word(0, 0, 0, 0, 0, 0, 0, 0, 0, None, ((zero, zero), (zero, zero)), (coarse, coarse), (winners, winners), (fine, fine))

    def _window(self, values, centre, half):
        """Window sums of 2·half + 1 groups for the groups of word ``centre`` of the buffer."""
        line = np.concatenate(values)
        kernel = np.ones(2 * half + 1, dtype=np.int64)
        if line.ndim == 1:
            total = np.convolve(line, kernel, mode="same")
        else:
            total = np.stack([np.convolve(column, kernel, mode="same") for column in line.T], axis=1)
        start = centre * self.groups
        return total[start : start + self.groups]

    def _winners(self, index):
        """Coarse winners of buffer word ``index``, whose coarse window is complete."""
        word = self.words[index]
        span = [self.words[k] for k in range(index - self.ahead, index + self.ahead + 1)]
        winners = []
        fine = []
        for pol in range(2):
            metric = self._window([w.coarse[pol] for w in span], self.ahead, BPS_HALF)
            b = np.argmin(metric, axis=1)
            if word.valid:
                self.ties[0] += int(np.count_nonzero((metric == metric.min(axis=1, keepdims=True)).sum(axis=1) > 1))
            winners.append(b)
            if word.valid:
                fine.append(fine_metrics(*word.symbols[pol], word.level, b))
            else:
                fine.append(np.zeros((self.groups, FINE), dtype=np.int64))
        word.winners = tuple(winners)
        word.fine = tuple(fine)

    def _thetas(self, index, pol):
        """Viterbi-Viterbi and BPS estimates of buffer word ``index``."""
        span = [self.words[k] for k in range(index - self.ahead, index + self.ahead + 1)]
        half = self.words[index].vv_half
        sums = [self._window([w.sums[pol][part] for w in span], self.ahead, half) for part in (0, 1)]
        vv = estimate(-sums[0], -sums[1])

        winners = np.concatenate([w.winners[pol] for w in span])
        fine = np.concatenate([w.fine[pol] for w in span])
        start = self.ahead * self.groups
        best = np.empty(self.groups, dtype=np.int64)
        for m in range(self.groups):
            n = start + m
            near = np.arange(n - BPS_HALF, n + BPS_HALF + 1)
            shared = near[winners[near] == winners[n]]
            metric = fine[shared].sum(axis=0)
            best[m] = np.argmin(metric)
            self.ties[1] += int(np.count_nonzero(metric == metric.min()) > 1)
        bps = bps_estimate(winners[start : start + self.groups], best)
        return vv, bps

    def _process(self, index):
        """Estimate, unwrap, rotate and track buffer word ``index``."""
        word = self.words[index]
        if not word.valid:
            return None, None
        if self.last_format is not None and word.format != self.last_format:
            self.switches += 1
        self.formats.add(word.format)
        self.last_format = word.format
        results = []
        slips = []
        for pol, polarization in enumerate(self.polarizations):
            vv, bps = self._thetas(index, pol)
            theta = bps if word.format == FORMAT_16QAM else vv
            phi = polarization.unwrap(theta)
            slips.append(polarization.follow(phi, word.shift, word.freq))
            r = ((phi + 2) >> 2) % 1024
            per_symbol = np.repeat(r, GROUP)
            re, im = foe.rotate(*word.symbols[pol], per_symbol)
            total = ((angles(word.nco, word.freq, self.syms) + per_symbol + 2) >> 2) % 256
            results.append(((re, im), total, phi))
        (x, ph_x, phi_x), (y, ph_y, phi_y) = results
        out = (word, x, y, ph_x, ph_y, (phi_x, phi_y))
        track = (slips, (int(phi_x[-1]), int(phi_y[-1])))
        return out, track

    def step(self, valid, first, epoch, x, y, nco, freq, ctrl, demap_ctrl=DEMAP_CTRL_RESET, demap_level=DEMAP_LEVEL_RESET):
        if valid and first and epoch != self.epoch:
            self._load(ctrl, demap_ctrl, demap_level)
            self.epoch = epoch
        active = bool(valid) and self.format == FORMAT_16QAM
        symbols = tuple(
            gain.take(*((fixed.as_int(z[0]), fixed.as_int(z[1])) if valid else (None, None)), active, self.level, self.gain_shift)
            for gain, z in zip(self.gains, (x, y))
        )
        if valid:
            word = Word(
                1, first, epoch, self.shift, self.vv_half, self.format, self.level, nco, freq, symbols,
                tuple(group_sums(*z) for z in symbols),
                tuple(coarse_metrics(*z, self.level) for z in symbols),
            )
        else:
            word = self._blank()
            word.first, word.epoch = first, epoch
        self.words.append(word)
        self.words.popleft()

        self._winners(2 * self.ahead)
        out, track = self._process(self.ahead)
        self.out_line.append(out)
        self.track_line.append(track)
        out = self.out_line.popleft()
        track = self.track_line.popleft()

        event = 0
        if track is not None:
            slips, phase = track
            for pol in range(2):
                self.slip_count[pol] = (self.slip_count[pol] + slips[pol]) % (1 << 16)
            self.phase = list(phase)
            event = int(any(slips))
            self.slips += event
        if out is None:
            self.output = Ports(0, 0, 0, None, None, None, None, None, tuple(self.slip_count), tuple(self.phase), event)
        else:
            source, xo, yo, ph_x, ph_y, unwrapped = out
            self.output = Ports(
                1, source.first, source.epoch, xo, yo, ph_x, ph_y, unwrapped,
                tuple(self.slip_count), tuple(self.phase), event,
            )
        return self.output


def pack_phases(phases):
    return fixed.pack(phases, PH_W)
