"""Bit-accurate model of the clock recovery (dsc_timing), stepped once per tick."""

from . import fixed
from .foe import cordic

CTRL_RESET = 0x0005_A600
LOCK_RESET = 0x0010_1000
STEP = 1 << 26
THETA_TICKS = 16
INTEGRATE_TICKS = 17
SUM_TICKS = 18
ADD_TICKS = 19
STEP_DIV = 128
STEP_LATENCY = 8


def sat32(value):
    return max(min(value, (1 << 31) - 1), -(1 << 31))


def highest(values):
    folded = 0
    for v in values:
        folded |= v if v >= 0 else -v - 1
    return folded.bit_length() - 1


def phase_error(parts, scale_w=16, det_w=16, z_bits=20, iterations=16):
    """θ of one wide matrix (eight signed parts), in 2^-16 turn of the determinant.

    The keyword arguments are the widths of the scaled parts and of the
    scaled determinant and the CORDIC's angle width and iterations.
    """
    shift = max(0, highest(parts) - (scale_w - 2))
    xr, xi, ar, ai, br, bi, yr, yi = [v >> shift for v in parts]
    d_re = (xr * yr - xi * yi) - (ar * br - ai * bi)
    d_im = (xr * yi + xi * yr) - (ar * bi + ai * br)
    shift = max(0, highest([d_re, d_im]) - (det_w - 2))
    z = cordic(d_re >> shift, d_im >> shift, z_bits, iterations)
    drop = z_bits - 16
    return fixed.to_signed((z + (1 << drop >> 1)) >> drop, 16)


class Fields:
    def __init__(self, ctrl, lock):
        self.enable = fixed.field(ctrl, 0, 1)
        self.kp = fixed.field(ctrl, 8, 4)
        self.ki = fixed.field(ctrl, 12, 4)
        self.kf = fixed.field(ctrl, 16, 4)
        self.threshold = fixed.field(lock, 0, 16)
        self.count = max(fixed.field(lock, 16, 8), 1)


def scaled(value, shift):
    return value << shift if shift >= 0 else value >> -shift


class TimingModel:
    """``tick`` takes the inputs sampled on one tick and returns the outputs after it."""

    def __init__(self, ctrl=CTRL_RESET, lock=LOCK_RESET):
        self.reset(ctrl, lock)

    def reset(self, ctrl=CTRL_RESET, lock=LOCK_RESET):
        self.fields = Fields(ctrl, lock)
        self.epoch = 0
        self.ticks = 0
        self.pending = {}
        self.theta = 0
        self.theta_status = 0
        self.theta_prev = None
        self.integrator = 0
        self.accumulator = 0
        self.proportional = 0
        self.control = 0
        self.good = 0
        self.bad = 0
        self.lock = 0
        self.advances = 0
        self.delays = 0
        self.held = 0
        self.step_dir = 0

    def _schedule(self, offset, action, value=None):
        self.pending.setdefault(self.ticks + offset, []).append((action, value))

    def tick(self, valid, epoch, parts, hold, ctrl, lock, enable=0):
        if valid:
            if epoch != self.epoch:
                self.fields = Fields(ctrl, lock)
                self.epoch = epoch
            self._schedule(THETA_TICKS, "theta", phase_error(parts))
        fields = self.fields
        held = bool(hold) or not (fields.enable or enable)
        actions = self.pending.pop(self.ticks, [])
        term = 0
        lock_before = self.lock

        for action, value in actions:
            if action == "theta":
                self.theta = value
                self._schedule(INTEGRATE_TICKS - THETA_TICKS, "integrate")
            elif action == "integrate":
                theta = self.theta
                self.theta_status = theta
                change = 0 if self.theta_prev is None else fixed.to_signed(theta - self.theta_prev, 16)
                self.theta_prev = theta
                if not held:
                    self.integrator = sat32(
                        self.integrator + scaled(theta, 16 - fields.ki) + scaled(change, 16 - fields.kf)
                    )
                self.proportional = scaled(theta, 16 - fields.kp)
                if not held:
                    magnitude = abs(theta)
                    if magnitude <= fields.threshold:
                        self.good = min(self.good + 1, 255)
                        self.bad = 0
                    else:
                        self.bad = min(self.bad + 1, 255)
                        self.good = 0
                    if self.good >= fields.count:
                        self.lock = 1
                    elif self.bad >= fields.count:
                        self.lock = 0
                self._schedule(SUM_TICKS - INTEGRATE_TICKS, "sum")
            elif action == "sum":
                self.control = sat32(self.proportional + self.integrator)
                self._schedule(ADD_TICKS - SUM_TICKS, "add")
            elif action == "add":
                term = self.control

        step = None
        if held:
            self.good = 0
            self.bad = 0
            self.lock = 0
        else:
            total = sat32(self.accumulator + term)
            if total >= STEP:
                step = 1
                self.accumulator = total - STEP
                self.advances = (self.advances + 1) & 0xFFFF
            elif total <= -STEP:
                step = 0
                self.accumulator = total + STEP
                self.delays = (self.delays + 1) & 0xFFFF
            else:
                self.accumulator = total
        if step is not None:
            self.step_dir = step
        self.held = int(held)
        self.ticks += 1
        return {
            "step_valid": int(step is not None),
            "step_dir": self.step_dir,
            "lock": self.lock,
            "event": int(self.lock and not lock_before),
            "status": self.status(),
        }

    def status(self):
        return [
            # the status copy of θ is written with I and LOCK, a tick after θ itself
            self.lock | (self.held << 1) | ((self.theta_status & 0xFFFF) << 16),
            self.integrator & 0xFFFF_FFFF,
            self.advances | (self.delays << 16),
        ]
