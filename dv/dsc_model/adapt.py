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
    ``(valid, phi_x, phi_y)``, the phase word, P/2 unsigned 12-bit phases per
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
EQ_W = 10
PH_W = 12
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

CFG_RESET = (0x1, 0x0403, 0x8000, 0x80, 0x0004_0400)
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


def clamp(value, low, high):
    return np.clip(fixed.as_int(value), low, high)


def cma_error(yr, yi, radius):
    yr = fixed.as_int(yr)
    yi = fixed.as_int(yi)
    power = yr * yr + yi * yi
    d = (radius - power) >> 8
    er = fixed.sat((yr * d) >> 6, ERROR_W)
    ei = fixed.sat((yi * d) >> 6, ERROR_W)
    return er, ei


def rde_error(yr, yi, level):
    yr = fixed.as_int(yr)
    yi = fixed.as_int(yi)
    power = yr * yr + yi * yi
    q = level * level
    target = np.where(power < 6 * q, 2 * q, np.where(power < 14 * q, 10 * q, 18 * q))
    d = fixed.sat((target - power) >> 8, ERROR_W)
    er = fixed.sat((yr * d) >> 6, ERROR_W)
    ei = fixed.sat((yi * d) >> 6, ERROR_W)
    return er, ei


def dd_error(yr, yi, phi, level):
    yr = fixed.as_int(yr)
    yi = fixed.as_int(yi)
    a = ((fixed.as_int(phi) + 8) >> 4) % 256
    c = COS[a]
    s = SIN[a]
    vr = yr * c + yi * s
    vi = yi * c - yr * s
    sr = np.where(vr >= 0, 1, -1)
    si = np.where(vi >= 0, 1, -1)
    ur = sr * level * c - si * level * s
    ui = sr * level * s + si * level * c
    er = ((ur + 256) >> 9) - yr
    ei = ((ui + 256) >> 9) - yi
    return er, ei


def step_update(gradient, mu):
    if mu >= 25:
        return np.zeros_like(gradient)
    rounding = (1 << (mu - 1)) if mu >= 1 else 0
    return (gradient + rounding) >> mu


def broadcast(bank_re, bank_im):
    return bank_re >> TAP_SHIFT, bank_im >> TAP_SHIFT


def metric(bank_re, bank_im):
    """Singularity metric of a bank, 1.0 = 4096."""
    t_re, t_im = broadcast(bank_re, bank_im)
    a_re = [int(v) >> 4 for v in t_re.sum(axis=1)]
    a_im = [int(v) >> 4 for v in t_im.sum(axis=1)]
    det_re = a_re[0] * a_re[3] - a_im[0] * a_im[3] - (a_re[1] * a_re[2] - a_im[1] * a_im[2])
    det_im = a_re[0] * a_im[3] + a_im[0] * a_re[3] - (a_re[1] * a_im[2] + a_im[1] * a_re[2])
    return abs(det_re) + abs(det_im)


def center_spike():
    re = np.zeros((FILTERS, NUM_TAPS), dtype=np.int64)
    im = np.zeros((FILTERS, NUM_TAPS), dtype=np.int64)
    re[0, CENTER] = BANK_ONE
    re[3, CENTER] = BANK_ONE
    return re, im


def negate(value):
    return np.minimum(-fixed.as_int(value), BANK_MAX)


def reseed(bank_re, bank_im):
    """Y-output taps orthogonal to the X-output taps."""
    re = bank_re.copy()
    im = bank_im.copy()
    xx_re, xx_im = bank_re[0][::-1], bank_im[0][::-1]
    xy_re, xy_im = bank_re[1][::-1], bank_im[1][::-1]
    re[3] = xx_re
    im[3] = negate(xx_im)
    re[2] = negate(xy_re)
    im[2] = xy_im
    return re, im


def pack_bank_taps(t_re, t_im):
    return fixed.pack_complex(np.ravel(t_re), np.ravel(t_im), TAP_W)


@dataclass(frozen=True)
class Fields:
    mode: int
    mu_cma: int
    mu_dd: int
    radius: int
    level: int
    threshold: int
    period: int

    @classmethod
    def from_words(cls, words):
        ctrl, step, radius, level, sing = (int(w) for w in words)
        return cls(
            mode=fixed.field(ctrl, 0, 2),
            mu_cma=fixed.field(step, 0, 5),
            mu_dd=fixed.field(step, 8, 5),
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


@dataclass
class Tick:
    """What one tick did; ``reinit`` is the event of the following cycle."""

    update_valid: bool = False
    mode: int = MODE_HOLD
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


class AdaptModel:
    def __init__(self, P, ph_delay=12, cfg=CFG_RESET):
        self.P = P
        self.syms = P // 2
        self.ph_delay = ph_delay
        self.groups = positions_per_word(P)
        self.spacing = self.syms // self.groups
        self.reset(cfg)

    def reset(self, cfg=CFG_RESET):
        self.fields = Fields.from_words(cfg)
        self.epoch = 0
        self.ticks = 0
        self.eq_count = 0
        self.cd_count = 0
        zero = np.zeros(HISTORY, dtype=np.int64)
        self.history = {"x": (zero, zero), "y": (zero, zero)}
        self.bank = center_spike()
        spike = broadcast(*self.bank)
        # banks after the last ticks, newest last, for the metric and m_tap
        self.past = [self.bank] * (METRIC_AGE + 1)
        self.tap_out = spike
        self.tap_next = spike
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
        word = Captured(entry, mode, fixed.as_int(phi_x)[k], fixed.as_int(phi_y)[k], windows, forced)
        self.last_capture = (forced, forced and entry.fields.mode == MODE_DD and not ph_valid, entry.loaded)
        return word

    def _errors(self, word):
        entry = word.entry
        if word.mode == MODE_CMA:
            ex = cma_error(*entry.out_x, entry.fields.radius)
            ey = cma_error(*entry.out_y, entry.fields.radius)
        elif word.mode == MODE_RDE:
            ex = rde_error(*entry.out_x, entry.fields.level)
            ey = rde_error(*entry.out_y, entry.fields.level)
        else:
            ex = dd_error(*entry.out_x, word.phi_x, entry.fields.level)
            ey = dd_error(*entry.out_y, word.phi_y, entry.fields.level)
        return ex, ey

    def gradient(self, word):
        """Gradient (real, imaginary) of every tap, shape (4, 15)."""
        errors = self._errors(word)
        g_re = np.zeros((FILTERS, NUM_TAPS), dtype=np.int64)
        g_im = np.zeros((FILTERS, NUM_TAPS), dtype=np.int64)
        for f in range(FILTERS):
            er, ei = errors[FILTER_OUTPUT[f]]
            s_re, s_im = word.windows[FILTER_INPUT[f]]
            g_re[f] = (er[:, None] * s_re + ei[:, None] * s_im).sum(axis=0)
            g_im[f] = (ei[:, None] * s_re - er[:, None] * s_im).sum(axis=0)
        return g_re, g_im

    def _apply(self, word):
        mu = word.entry.fields.mu_dd if word.mode == MODE_DD else word.entry.fields.mu_cma
        g_re, g_im = self.gradient(word)
        sum_re = self.bank[0] + step_update(g_re, mu)
        sum_im = self.bank[1] + step_update(g_im, mu)
        saturated = bool(np.any((sum_re > BANK_MAX) | (sum_re < BANK_MIN)
                                | (sum_im > BANK_MAX) | (sum_im < BANK_MIN)))
        self.bank = (clamp(sum_re, BANK_MIN, BANK_MAX), clamp(sum_im, BANK_MIN, BANK_MAX))
        return saturated

    def _command(self, command, before):
        bits, addr, wdata = command
        bits = int(bits) & 0x7
        if bits & CMD_INIT:
            self.bank = center_spike()
            return CMD_INIT
        if bits & CMD_SNAP:
            self.snapshot = (before[0].copy(), before[1].copy())
            return CMD_SNAP
        if bits & CMD_WRITE:
            addr = int(addr) & 0x3F
            if addr < TAP_COUNT:
                re = self.bank[0].copy()
                im = self.bank[1].copy()
                re[addr // NUM_TAPS, addr % NUM_TAPS] = fixed.to_signed(int(wdata), BANK_W)
                im[addr // NUM_TAPS, addr % NUM_TAPS] = fixed.to_signed(int(wdata) >> BANK_W, BANK_W)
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
                self.sing_metric = metric(*self.past[-METRIC_AGE])
                if word.mode in UPDATING and self.sing_metric < word.entry.fields.threshold:
                    reseeded = True
            if reseeded:
                self.bank = reseed(*before)
                result.negation_saturated = bool(np.any(before[0][1] == BANK_MIN) or np.any(before[1][0] == BANK_MIN))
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
        self.tap_next = broadcast(*before)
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
