"""Bit-accurate model of the equalizer adaptation (dsc_adapt).

The model is stepped once per tick of the unit, valid or not, with the words
that are on its input buses at that tick::

    model = AdaptModel(P, ph_delay=12)
    model.reset(cfg)                  # every cycle with rst high
    taps = model.mimo_taps()          # T(B[n-3]) for the CD word of tick n
    tick = model.step(cd, eq, ph, cfg, command=None)

with, at tick n:

``cd``
    ``(valid, x, y)``, the CD word, ``x`` and ``y`` each ``(re, im)`` of P
    samples.
``eq``
    ``(valid, first, epoch, x, y)``, the EQ word, ``x`` and ``y`` each
    ``(re, im)`` of P/2 symbols.
``ph``
    ``(valid, phi_x, phi_y)``, the phase word, P/2 unsigned 8-bit phases per
    polarization. It belongs to the EQ word given ``ph_delay`` ticks earlier.
``cfg``
    the committed words ``(EQ_CTRL, EQ_STEP, EQ_CMA_RADIUS, EQ_DD_LEVEL,
    EQ_SING)``, read only when the EQ word loads them. ``reset`` takes the
    same tuple.
``command``
    ``None`` or ``(bits, addr, wdata)``, a tap command that executes at this
    tick, with the address and ``{imaginary, real}`` word captured with it.
    The caller decides at which tick a command executes.

``step`` returns a ``Tick`` record. ``m_tap()`` is the value on ``m_tap`` at
the next tick, ``T(B[n-1])`` after step ``n``, ``mimo_taps()`` the taps that
the MIMO applies to the CD word of the next tick, ``T(B[n-2])`` after step
``n``. ``status()`` gives the three status words after the last step with
``TAP_BUSY`` clear, ``snapshot`` the snapshot registers and
``read_tap(addr)`` the value of ``tap_rdata``.
"""

from dataclasses import dataclass

import numpy as np

from dsc_model import fixed

NUM_TAPS = 15
FILTERS = 4
TAP_COUNT = FILTERS * NUM_TAPS
HISTORY = NUM_TAPS - 1
BANK_W = 24
BANK_MAX = (1 << (BANK_W - 1)) - 1
BANK_MIN = -(1 << (BANK_W - 1))
BANK_ONE = 1 << 22
TAP_W = 12
TAP_SHIFT = BANK_W - TAP_W
CD_W = 10
WINDOW_W = 6
EQ_W = 10
PH_W = 8
ERROR_W = 12
METRIC_W = 27
COUNT_W = 16
CENTER = 7

FILTER_OUTPUT = (0, 0, 1, 1)
FILTER_INPUT = (0, 1, 0, 1)

MODE_HOLD = 0
MODE_CMA = 1
MODE_DD = 2
MODE_RDE = 3
UPDATING = (MODE_CMA, MODE_DD, MODE_RDE)

CMD_WRITE = 1
CMD_SNAP = 2
CMD_INIT = 4

CFG_RESET = (0x1, 0x0010_0203, 0x8000, 0x80, 0x0004_0400)
CFG_NAMES = ("EQ_CTRL", "EQ_STEP", "EQ_CMA_RADIUS", "EQ_DD_LEVEL", "EQ_SING")

# ticks from the capture of the phase to the update of the bank
CAPTURE_TO_UPDATE = 9
# the CD word is taken this many ticks before its EQ word
CD_TO_EQ = 6
METRIC_AGE = 6
TAP_OUT_AGE = 2


def positions_per_word(P):
    return 4 if P >= 80 else 2


def sincos_table():
    a = np.arange(256)
    cos = np.round(511 * np.cos(2 * np.pi * a / 256)).astype(np.int64)
    sin = np.round(511 * np.sin(2 * np.pi * a / 256)).astype(np.int64)
    return cos, sin


COS, SIN = sincos_table()


def window_samples(value, window_w=WINDOW_W):
    """The middle of the interval that the upper window_w bits of a CD sample leave, or the whole sample from CD_W bits on."""
    value = fixed.as_int(value)
    if window_w >= CD_W:
        return value
    drop = CD_W - window_w
    return ((value >> drop) << drop) + (1 << (drop - 1))


def clamp(value, low, high):
    return np.clip(fixed.as_int(value), low, high)


def floor_shift(value, shift):
    """Arithmetic right shift, or an exact left shift for a negative shift."""
    return value >> shift if shift >= 0 else value << -shift


def cma_error(yr, yi, radius, error_w=ERROR_W):
    """A wider error keeps more fraction bits of the same product, a narrower one fewer."""
    yr = fixed.as_int(yr)
    yi = fixed.as_int(yi)
    power = yr * yr + yi * yi
    d = (radius - power) >> 8
    drop = 6 - (error_w - ERROR_W)
    er = fixed.sat(floor_shift(yr * d, drop), error_w)
    ei = fixed.sat(floor_shift(yi * d, drop), error_w)
    return er, ei


def rde_error(yr, yi, level, error_w=ERROR_W):
    yr = fixed.as_int(yr)
    yi = fixed.as_int(yi)
    power = yr * yr + yi * yi
    q = level * level
    target = np.where(power < 6 * q, 2 * q, np.where(power < 14 * q, 10 * q, 18 * q))
    d = fixed.sat((target - power) >> 8, ERROR_W)
    drop = 6 - (error_w - ERROR_W)
    er = fixed.sat(floor_shift(yr * d, drop), error_w)
    ei = fixed.sat(floor_shift(yi * d, drop), error_w)
    return er, ei


def _grid_error(yr, yi, phi, level, decide, error_w):
    """Error against the decided point, rotated back by the carrier phase; decide() picks each axis."""
    yr = fixed.as_int(yr)
    yi = fixed.as_int(yi)
    a = fixed.as_int(phi) % 256
    c = COS[a]
    s = SIN[a]
    vr = yr * c + yi * s
    vi = yi * c - yr * s
    sr = decide(vr)
    si = decide(vi)
    ur = sr * level * c - si * level * s
    ui = sr * level * s + si * level * c
    if error_w == ERROR_W:
        return ((ur + 256) >> 9) - yr, ((ui + 256) >> 9) - yi
    extra = error_w - ERROR_W
    if extra > 0:
        er = (((ur << extra) + 256) >> 9) - (yr << extra)
        ei = (((ui << extra) + 256) >> 9) - (yi << extra)
    else:
        er = (((ur + 256) >> 9) - yr) >> -extra
        ei = (((ui + 256) >> 9) - yi) >> -extra
    return fixed.sat(er, error_w), fixed.sat(ei, error_w)


def dd_error(yr, yi, phi, level, error_w=ERROR_W):
    return _grid_error(yr, yi, phi, level, lambda v: np.where(v >= 0, 1, -1), error_w)


def dd16_error(yr, yi, phi, level, error_w=ERROR_W):
    """Decision-directed error on the 16QAM grid of levels A and 3A, within +-726 at 12 bits."""
    edge = 1022 * level

    def decide(v):
        return np.where(v >= 0, np.where(v >= edge, 3, 1), np.where(v < -edge, -3, -1))

    return _grid_error(yr, yi, phi, level, decide, error_w)


def step_update(gradient, mu, shift=None, rounding_mode=fixed.ROUND_HALF_UP):
    """Step of 2^-mu; ``shift`` is the shift that gives it at other widths, mu when None."""
    if mu >= 25:
        return np.zeros_like(gradient)
    shift = mu if shift is None else shift
    if shift <= 0:
        return gradient << -shift
    rounding = (1 << (shift - 1)) if rounding_mode == fixed.ROUND_HALF_UP else 0
    return (gradient + rounding) >> shift


def broadcast(bank_re, bank_im, shift=TAP_SHIFT):
    return bank_re >> shift, bank_im >> shift


def metric(bank_re, bank_im, shift=TAP_SHIFT, tap_w=TAP_W):
    """Singularity metric of a bank, 1.0 = 4096."""
    t_re, t_im = broadcast(bank_re, bank_im, shift)
    scale = tap_w - 8
    a_re = [int(v) >> scale for v in t_re.sum(axis=1)]
    a_im = [int(v) >> scale for v in t_im.sum(axis=1)]
    det_re = a_re[0] * a_re[3] - a_im[0] * a_im[3] - (a_re[1] * a_re[2] - a_im[1] * a_im[2])
    det_im = a_re[0] * a_im[3] + a_im[0] * a_re[3] - (a_re[1] * a_im[2] + a_im[1] * a_re[2])
    return abs(det_re) + abs(det_im)


def center_spike(one=BANK_ONE):
    re = np.zeros((FILTERS, NUM_TAPS), dtype=np.int64)
    im = np.zeros((FILTERS, NUM_TAPS), dtype=np.int64)
    re[0, CENTER] = one
    re[3, CENTER] = one
    return re, im


def start_taps(one=BANK_ONE):
    """Bank at reset and after INIT: the centre spike."""
    return center_spike(one)


def leak(bank, shift):
    """Pull of one update towards zero, B·2^-shift rounded half up; none for a shift of 0."""
    if shift <= 0:
        return np.zeros_like(bank)
    return (bank + (1 << (shift - 1))) >> shift


def negate(value, high=BANK_MAX):
    return np.minimum(-fixed.as_int(value), high)


def reseed(bank_re, bank_im, high=BANK_MAX):
    """Y-output taps orthogonal to the X-output taps."""
    re = bank_re.copy()
    im = bank_im.copy()
    xx_re, xx_im = bank_re[0][::-1], bank_im[0][::-1]
    xy_re, xy_im = bank_re[1][::-1], bank_im[1][::-1]
    re[3] = xx_re
    im[3] = negate(xx_im, high)
    re[2] = negate(xy_re, high)
    im[2] = xy_im
    return re, im


def pack_bank_taps(t_re, t_im):
    return fixed.pack_complex(np.ravel(t_re), np.ravel(t_im), TAP_W)


@dataclass(frozen=True)
class Fields:
    mode: int
    qam_dd: int
    mu_cma: int
    mu_dd: int
    leak: int
    radius: int
    level: int
    threshold: int
    period: int

    @classmethod
    def from_words(cls, words):
        ctrl, step, radius, level, sing = (int(w) for w in words)
        return cls(
            mode=fixed.field(ctrl, 0, 2),
            qam_dd=fixed.field(ctrl, 2, 1),
            mu_cma=fixed.field(step, 0, 5),
            mu_dd=fixed.field(step, 8, 5),
            leak=fixed.field(step, 16, 5),
            radius=fixed.field(radius, 0, 16),
            level=fixed.field(level, 0, 9),
            threshold=fixed.field(sing, 0, 16),
            period=fixed.field(sing, 16, 8),
        )


@dataclass
class EqEntry:
    valid: bool
    loaded: bool
    fields: Fields
    out_x: tuple
    out_y: tuple
    positions: np.ndarray


@dataclass
class Captured:
    entry: EqEntry
    mode: int
    phi_x: np.ndarray
    phi_y: np.ndarray
    windows: tuple
    forced: bool = False
    grid: bool = False


@dataclass
class Tick:
    """What one tick did; ``reinit`` is the event of the following cycle."""

    update_valid: bool = False
    mode: int = MODE_HOLD
    grid: bool = False
    check: bool = False
    reinit: bool = False
    updated: bool = False
    command: int = 0
    saturated: bool = False
    forced: bool = False
    forced_without_phase: bool = False
    reseed_meets_load: bool = False
    negation_saturated: bool = False
    late_check: bool = False


@dataclass(frozen=True)
class Widths:
    """Word widths and decimation of the unit; the defaults are those of dsc_adapt.

    A bank of ``bank_w`` bits and a tap word of ``tap_w`` bits keep two
    integer bits. ``error_w`` moves the LSB of the error, ``gradient_w`` keeps
    the upper bits of the gradient sum (all of them when None), ``groups`` is
    G (``positions_per_word`` when None), ``ph_w`` the phase bus, rounded
    half up to that many bits, and ``window_w`` the bits kept of each window
    sample (``window_samples``). The step shift is corrected so that a setting
    of ``mu`` gives the same step at every width.
    """

    bank_w: int = BANK_W
    tap_w: int = TAP_W
    error_w: int = ERROR_W
    gradient_w: int = None
    rounding: str = fixed.ROUND_HALF_UP
    groups: int = None
    ph_w: int = PH_W
    window_w: int = WINDOW_W

    @property
    def gradient_full(self):
        return 25 + self.error_w - ERROR_W

    def shift(self, mu):
        drop = 0 if self.gradient_w is None else self.gradient_full - self.gradient_w
        return mu + (self.error_w - ERROR_W) - drop + (BANK_W - self.bank_w)


SHIPPED = Widths()


def round_phase(phi, ph_w):
    """The 8-bit phase as a bus of ph_w bits carries it, rounded half up, back in 256 per turn."""
    if ph_w >= PH_W:
        return phi
    drop = PH_W - ph_w
    return (((phi + (1 << (drop - 1))) >> drop) << drop) % (1 << PH_W)


class AdaptModel:
    def __init__(self, P, ph_delay=12, cfg=CFG_RESET, widths=SHIPPED):
        self.P = P
        self.syms = P // 2
        self.ph_delay = ph_delay
        self.widths = widths
        self.groups = positions_per_word(P) if widths.groups is None else widths.groups
        self.spacing = self.syms // self.groups
        self.bank_max = (1 << (widths.bank_w - 1)) - 1
        self.bank_min = -(1 << (widths.bank_w - 1))
        self.tap_shift = widths.bank_w - widths.tap_w
        self.reset(cfg)

    def reset(self, cfg=CFG_RESET):
        self.fields = Fields.from_words(cfg)
        self.epoch = 0
        self.ticks = 0
        self.eq_count = 0
        self.cd_count = 0
        zero = np.zeros(HISTORY, dtype=np.int64)
        self.history = {"x": (zero, zero), "y": (zero, zero)}
        self.bank = start_taps(1 << (self.widths.bank_w - 2))
        start = broadcast(*self.bank, self.tap_shift)
        # banks after the last ticks, newest last, for the metric and m_tap
        self.past = [self.bank] * (METRIC_AGE + 1)
        self.tap_out = start
        self.tap_next = start
        self.eq_line = [None] * self.ph_delay
        self.cd_line = [None] * (self.ph_delay + CD_TO_EQ)
        self.capture_line = [None] * CAPTURE_TO_UPDATE
        self.forced = False
        self.discard_until = -1
        self.check_count = 0
        self.status_mode = MODE_HOLD
        self.reinit_count = 0
        self.sing_metric = 0
        self.snapshot = (np.zeros((FILTERS, NUM_TAPS), dtype=np.int64),
                         np.zeros((FILTERS, NUM_TAPS), dtype=np.int64))
        self.reinits = 0
        self.checks = 0

    def positions(self, count):
        return np.arange(self.groups) * self.spacing + count % self.spacing

    def _take_cd(self, valid, x, y):
        k = self.positions(self.cd_count)
        index = HISTORY + 2 * k[:, None] - np.arange(NUM_TAPS)[None, :]
        windows = []
        for name, (re, im) in (("x", x), ("y", y)):
            hist_re, hist_im = self.history[name]
            full_re = np.concatenate([hist_re, fixed.as_int(re)])
            full_im = np.concatenate([hist_im, fixed.as_int(im)])
            windows.append((full_re[index], full_im[index]))
            if valid:
                self.history[name] = (full_re[-HISTORY:], full_im[-HISTORY:])
        if valid:
            self.cd_count += 1
        return tuple(windows)

    def _take_eq(self, valid, first, epoch, x, y, cfg):
        loaded = bool(valid and first and epoch != self.epoch)
        if loaded:
            self.fields = Fields.from_words(cfg)
            self.epoch = epoch
        k = self.positions(self.eq_count)
        out_x = (fixed.as_int(x[0])[k], fixed.as_int(x[1])[k])
        out_y = (fixed.as_int(y[0])[k], fixed.as_int(y[1])[k])
        if valid:
            self.eq_count += 1
        return EqEntry(bool(valid), loaded, self.fields, out_x, out_y, k)

    def _capture(self, entry, windows, ph_valid, phi_x, phi_y):
        """Effective mode of a word, fixed when its phase is captured."""
        if entry is None or not entry.valid:
            return None
        mode = entry.fields.mode
        if mode == MODE_DD and not ph_valid:
            mode = MODE_HOLD
        forced = False
        if entry.loaded:
            self.forced = False
        elif self.forced and entry.fields.mode in UPDATING:
            mode = MODE_CMA
            forced = True
        k = entry.positions
        ph_w = self.widths.ph_w
        phi_x = round_phase(fixed.as_int(phi_x)[k], ph_w)
        phi_y = round_phase(fixed.as_int(phi_y)[k], ph_w)
        grid = bool(mode == MODE_RDE and entry.fields.qam_dd and ph_valid)
        word = Captured(entry, mode, phi_x, phi_y, windows, forced, grid)
        self.last_capture = (forced, forced and entry.fields.mode == MODE_DD and not ph_valid, entry.loaded)
        return word

    def _errors(self, word):
        entry = word.entry
        width = self.widths.error_w
        if word.mode == MODE_CMA:
            ex = cma_error(*entry.out_x, entry.fields.radius, width)
            ey = cma_error(*entry.out_y, entry.fields.radius, width)
        elif word.grid:
            ex = dd16_error(*entry.out_x, word.phi_x, entry.fields.level, width)
            ey = dd16_error(*entry.out_y, word.phi_y, entry.fields.level, width)
        elif word.mode == MODE_RDE:
            ex = rde_error(*entry.out_x, entry.fields.level, width)
            ey = rde_error(*entry.out_y, entry.fields.level, width)
        else:
            ex = dd_error(*entry.out_x, word.phi_x, entry.fields.level, width)
            ey = dd_error(*entry.out_y, word.phi_y, entry.fields.level, width)
        return ex, ey

    def gradient(self, word):
        """Gradient (real, imaginary) of every tap, shape (4, 15)."""
        errors = self._errors(word)
        w = self.widths
        # rows: errors of the outputs X and Y; columns: windows of the inputs X and Y
        er = np.stack([fixed.as_int(e[0]) for e in errors])
        ei = np.stack([fixed.as_int(e[1]) for e in errors])
        s_re = np.stack([window_samples(win[0], w.window_w) for win in word.windows])
        s_im = np.stack([window_samples(win[1], w.window_w) for win in word.windows])
        g_re = (np.einsum("pg,qgj->pqj", er, s_re) + np.einsum("pg,qgj->pqj", ei, s_im)).reshape(FILTERS, NUM_TAPS)
        g_im = (np.einsum("pg,qgj->pqj", ei, s_re) - np.einsum("pg,qgj->pqj", er, s_im)).reshape(FILTERS, NUM_TAPS)
        if w.gradient_w is not None and w.gradient_w < w.gradient_full:
            drop = w.gradient_full - w.gradient_w
            g_re, g_im = g_re >> drop, g_im >> drop
        return g_re, g_im

    def _apply(self, word):
        mu = word.entry.fields.mu_dd if word.mode == MODE_DD or word.grid else word.entry.fields.mu_cma
        g_re, g_im = self.gradient(word)
        shift = self.widths.shift(mu)
        rounding = self.widths.rounding
        pull = word.entry.fields.leak
        sum_re = self.bank[0] + step_update(g_re, mu, shift, rounding) - leak(self.bank[0], pull)
        sum_im = self.bank[1] + step_update(g_im, mu, shift, rounding) - leak(self.bank[1], pull)
        low, high = self.bank_min, self.bank_max
        saturated = bool(np.any((sum_re > high) | (sum_re < low) | (sum_im > high) | (sum_im < low)))
        self.bank = (clamp(sum_re, low, high), clamp(sum_im, low, high))
        return saturated

    def _command(self, command, before):
        bits, addr, wdata = command
        bits = int(bits) & 0x7
        if bits & CMD_INIT:
            self.bank = start_taps(1 << (self.widths.bank_w - 2))
            return CMD_INIT
        if bits & CMD_SNAP:
            self.snapshot = (before[0].copy(), before[1].copy())
            return CMD_SNAP
        if bits & CMD_WRITE:
            addr = int(addr) & 0x3F
            if addr < TAP_COUNT:
                re = self.bank[0].copy()
                im = self.bank[1].copy()
                drop = BANK_W - self.widths.bank_w
                re[addr // NUM_TAPS, addr % NUM_TAPS] = floor_shift(fixed.to_signed(int(wdata), BANK_W), drop)
                im[addr // NUM_TAPS, addr % NUM_TAPS] = floor_shift(fixed.to_signed(int(wdata) >> BANK_W, BANK_W), drop)
                self.bank = (re, im)
            return CMD_WRITE
        return 0

    def step(self, cd, eq, ph, cfg, command=None):
        n = self.ticks
        result = Tick()
        before = self.bank

        # input stages
        windows = self._take_cd(*cd)
        entry = self._take_eq(*eq, cfg)
        self.cd_line.append(windows)
        self.eq_line.append(entry)
        # the CD word of an EQ word was taken six ticks before it
        cd_windows = self.cd_line.pop(0)
        delayed = self.eq_line.pop(0)

        # capture and update stages
        self.last_capture = (False, False, False)
        captured = self._capture(delayed, cd_windows, *ph)
        result.forced, result.forced_without_phase, loaded_capture = self.last_capture
        self.capture_line.append(captured)
        word = self.capture_line.pop(0)

        reseeded = False
        if word is not None and n > self.discard_until:
            result.update_valid = True
            result.mode = word.mode
            result.grid = word.grid
            self.status_mode = word.mode
            period = word.entry.fields.period
            if period == 0:
                self.check_count = 0
            elif self.check_count >= 10 * period - 1:
                result.late_check = self.check_count > 10 * period - 1
                self.check_count = 0
                result.check = True
            else:
                self.check_count += 1
            if result.check:
                self.checks += 1
                self.sing_metric = metric(*self.past[-METRIC_AGE], self.tap_shift, self.widths.tap_w)
                if word.mode in UPDATING and self.sing_metric < word.entry.fields.threshold:
                    reseeded = True
            if reseeded:
                self.bank = reseed(*before, self.bank_max)
                low = self.bank_min
                result.negation_saturated = bool(np.any(before[0][1] == low) or np.any(before[1][0] == low))
            elif word.mode in UPDATING:
                result.saturated = self._apply(word)
                result.updated = True

        if reseeded:
            result.reinit = True
            # the flag is set even when the word captured at this tick loaded new fields
            result.reseed_meets_load = loaded_capture
            self.reinits += 1
            self.reinit_count = (self.reinit_count + 1) % (1 << COUNT_W)
            self.discard_until = n + self.ph_delay + 17
            self.forced = True

        if command is not None:
            result.command = self._command(command, before)

        # output registers
        self.tap_out = self.tap_next
        self.tap_next = broadcast(*before, self.tap_shift)
        self.past = self.past[1:] + [self.bank]
        self.ticks += 1
        return result

    def m_tap(self):
        """(re, im) of the 12-bit taps on m_tap at the next tick."""
        return self.tap_next

    def mimo_taps(self):
        """Taps the MIMO applies to the CD word of the next tick."""
        return self.tap_out

    def m_tap_word(self):
        return pack_bank_taps(*self.tap_next)

    def status(self, busy=0):
        eq_status = self.status_mode | (int(self.forced) << 2) | (int(busy) << 3)
        return eq_status, self.reinit_count, self.sing_metric

    def stat_word(self, busy=0):
        eq_status, count, value = self.status(busy)
        return eq_status | (count << 32) | (value << 64)

    def read_tap(self, addr):
        """tap_rdata, {imaginary, real}, for the snapshot tap at addr."""
        addr = int(addr) & 0x3F
        if addr >= TAP_COUNT:
            return 0
        re = int(self.snapshot[0][addr // NUM_TAPS, addr % NUM_TAPS])
        im = int(self.snapshot[1][addr // NUM_TAPS, addr % NUM_TAPS])
        return (re & 0xFF_FFFF) | ((im & 0xFF_FFFF) << BANK_W)
