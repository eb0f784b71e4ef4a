"""Bit-accurate model of the carrier recovery (dsc_cpr)."""

from collections import deque
from dataclasses import dataclass

import numpy as np

from dsc_model import fixed, foe

EQ_W = 10
PH_W = 12
PHI_W = 14
TRACK_W = 22
GROUP = 4
WINDOW_HALF = 3
CORDIC_Z = 14
CORDIC_ITERATIONS = 10
CTRL_RESET = 0x3
STAGES = 26
TRACK_TO_OUTPUT = 3
FOE_LATENCY = 7


def groups_per_word(P):
    return P // 2 // GROUP


def lookahead(P):
    """Words D that the window reaches ahead of a word."""
    return -(-WINDOW_HALF // groups_per_word(P))


def latency(P):
    return lookahead(P) + STAGES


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
    nco: int
    freq: int
    x: tuple
    y: tuple
    groups_x: tuple
    groups_y: tuple


@dataclass
class Ports:
    """Outputs of dsc_cpr in the cycle after a tick.

    ``x``, ``y`` are the (re, im) symbol arrays, ``ph_x``, ``ph_y`` the total
    phases (4096 per turn) and ``unwrapped`` the per-group phases (PHI of X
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
    """Unwrapping and slow track of one polarization."""

    def __init__(self):
        self.quadrant = 0
        self.last_theta = None
        self.track = 0
        self.outside = False

    def unwrap(self, theta):
        j = jumps(theta, self.last_theta)
        quadrant = (self.quadrant + np.cumsum(j)) % 16
        self.quadrant = int(quadrant[-1])
        self.last_theta = int(theta[-1])
        return (theta + 1024 * quadrant) % (1 << PHI_W)


class CprModel:
    """Tick-by-tick model of dsc_cpr at size P.

    Call ``step`` once per tick, valid or not, with the values on the input
    ports at that tick: ``valid``, ``first``, ``epoch``, the FOE words ``x``
    and ``y`` as (re, im) arrays of P/2 symbols, ``nco`` and ``freq`` as on
    m_foe_nco and m_foe_freq (20-bit words; ``freq`` may also be a signed
    int), and ``ctrl``, the committed CPR_CTRL word. It returns ``Ports``, the
    outputs as they stand after the tick's clock edge and until the next tick.

    The word given at tick ``t`` is on m_cpr_* and m_ph_* in the ``Ports``
    returned by the step of tick ``t + latency(P) - 1``, so it is on the bus
    during tick ``t + latency(P)``. The track takes the word three ticks
    before the output register does, so its slip is counted, CPR_PHASE takes
    its last group and ``event`` is set in the step of tick
    ``t + latency(P) - 4``. ``reset(ctrl)`` is a cycle with ``rst`` high.
    """

    def __init__(self, P, ctrl=CTRL_RESET):
        self.P = P
        self.syms = P // 2
        self.groups = groups_per_word(P)
        self.ahead = lookahead(P)
        self.latency = latency(P)
        self.reset(ctrl)

    def reset(self, ctrl=CTRL_RESET):
        self.shift = fixed.field(ctrl, 0, 4)
        self.epoch = 0
        blank = self._blank()
        self.words = deque([blank] * (2 * self.ahead + 1))
        self.polarizations = (Polarization(), Polarization())
        self.started = False
        self.out_line = deque([None] * (STAGES - 1))
        self.track_line = deque([None] * (STAGES - 1 - TRACK_TO_OUTPUT))
        self.slip_count = [0, 0]
        self.phase = [0, 0]
        self.slips = 0
        self.output = Ports(0, 0, 0, None, None, None, None, None, (0, 0), (0, 0), 0)

    def _blank(self):
        zero = np.zeros(self.groups, dtype=np.int64)
        return Word(0, 0, 0, 0, 0, 0, None, None, (zero, zero), (zero, zero))

    def _thetas(self, name):
        sums = [np.concatenate([getattr(w, name)[part] for w in self.words]) for part in (0, 1)]
        total = [np.convolve(s, np.ones(2 * WINDOW_HALF + 1, dtype=np.int64), mode="same") for s in sums]
        start = self.ahead * self.groups
        middle = slice(start, start + self.groups)
        return estimate(-total[0][middle], -total[1][middle])

    def _track(self, polarization, phi, shift):
        """Slow-track check and update of one valid word; returns 1 on a slip."""
        last = int(phi[-1])
        if not self.started:
            polarization.track = last << 8
            polarization.outside = False
            return 0
        centre = polarization.track >> 8
        d = fixed.wrap(phi - centre, PHI_W)
        outside = bool(np.any((d > 512) | (d < -512)))
        error = fixed.to_signed((last << 8) - polarization.track, TRACK_W)
        polarization.track = (polarization.track + (error >> shift)) % (1 << TRACK_W)
        slip = outside and not polarization.outside
        polarization.outside = outside
        return int(slip)

    def _process(self, word):
        """Estimate, unwrap, rotate and track the word whose window is complete."""
        if not word.valid:
            return None, None
        theta_x = self._thetas("groups_x")
        theta_y = self._thetas("groups_y")
        results = []
        slips = []
        for polarization, theta, symbols in zip(self.polarizations, (theta_x, theta_y), (word.x, word.y)):
            phi = polarization.unwrap(theta)
            slips.append(self._track(polarization, phi, word.shift))
            r = ((phi + 2) >> 2) % 1024
            per_symbol = np.repeat(r, GROUP)
            re, im = foe.rotate(fixed.as_int(symbols[0]), fixed.as_int(symbols[1]), per_symbol)
            total = 4 * ((angles(word.nco, word.freq, self.syms) + per_symbol) % 1024)
            results.append(((re, im), total, phi))
        self.started = True
        (x, ph_x, phi_x), (y, ph_y, phi_y) = results
        out = (word, x, y, ph_x, ph_y, (phi_x, phi_y))
        track = (slips, (int(phi_x[-1]), int(phi_y[-1])))
        return out, track

    def step(self, valid, first, epoch, x, y, nco, freq, ctrl):
        if valid and first and epoch != self.epoch:
            self.shift = fixed.field(ctrl, 0, 4)
            self.epoch = epoch
        if valid:
            x = (fixed.as_int(x[0]), fixed.as_int(x[1]))
            y = (fixed.as_int(y[0]), fixed.as_int(y[1]))
            word = Word(1, first, epoch, self.shift, nco, freq, x, y, group_sums(*x), group_sums(*y))
        else:
            word = self._blank()
            word.first, word.epoch = first, epoch
        self.words.append(word)
        self.words.popleft()

        out, track = self._process(self.words[self.ahead])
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
