"""Bit-accurate model of the CD estimator (dsc_cd_est), stepped once per tick."""

from . import fft, fixed

CTRL_RESET = {2048: 0x0907_7702, 256: 0x0605_7702}
COARSE_RESET = {2048: 0x0005_1388, 256: 0x0002_09C4}
FINE_RESET = 0x000C_00FA
CENTER_RESET = 0
CDV_W = 18
FIRST_REQUEST_TICKS = 2
SCORE_TICKS = 7
REQUEST_TICKS = 8
# ticks from the last fine comparison to the result
REFINE_TICKS = 17
FIT_HALF = 3
FRACTION_W = 8


def block_energy(parts, shift):
    g = fft.sat(fft.rnd(fixed.as_int(parts), shift), 16)
    return int(sum(int(v) * int(v) for v in g))


class Fields:
    def __init__(self, ctrl, coarse, fine, center):
        self.flush = fixed.field(ctrl, 0, 6)
        self.coarse_acc = fixed.field(ctrl, 8, 3)
        self.fine_acc = fixed.field(ctrl, 12, 3)
        self.coarse_shift = fixed.field(ctrl, 16, 5)
        self.fine_shift = fixed.field(ctrl, 24, 5)
        self.coarse_step = fixed.field(coarse, 0, 16)
        self.coarse_half = fixed.field(coarse, 16, 8)
        self.fine_step = fixed.field(fine, 0, 16)
        self.fine_half = fixed.field(fine, 16, 8)
        self.center = fixed.field(center, 0, 18, signed=True)


def presented(value):
    return int(fixed.sat(value, CDV_W))


def vertex_offset(energies, best, step):
    """Offset of the fine result from the best candidate, in ps/nm.

    The least-squares parabola through the energies of candidates best - 3 to
    best + 3 has its vertex 3·D1/(2·|D2|) steps from the best, taken to eight
    fraction bits, at most one step, and applied only where the window is
    complete and D2 < 0.
    """
    if best < FIT_HALF or best + FIT_HALF >= len(energies):
        return 0
    e = {k: energies[best + k] for k in range(-FIT_HALF, FIT_HALF + 1)}
    slope = 3 * (e[3] - e[-3]) + 2 * (e[2] - e[-2]) + (e[1] - e[-1])
    curve = 5 * (e[3] + e[-3]) - 3 * (e[1] + e[-1]) - 4 * e[0]
    if curve >= 0:
        return 0
    numerator = 3 * abs(slope)
    denominator = -2 * curve
    scale = 1 << FRACTION_W
    quotient = scale if numerator >= denominator else (numerator * scale) // denominator
    offset = (quotient * step + scale // 2) >> FRACTION_W
    return -offset if slope < 0 else offset


class CdEstModel:
    """``tick`` takes the inputs sampled on one tick and returns the outputs after it.

    Matrices are given as (block, narrow parts, wide parts) or None.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.busy = 0
        self.done_flag = 0
        self.aborted = 0
        self.fine = 0
        self.index = 0
        self.best_value = 0
        self.best_energy = 0
        self.fields = None
        self.ticks = 0
        self.pending = {}
        self.outstanding = False
        self.acked = False
        self.ack_block = 0
        self.counted = 0
        self.energy = 0
        self.scored = 0
        self.coarse_best = 0
        self.best_index = 0
        self.fine_energies = []
        self.request = None
        self.done = None
        self.requests = []

    def _schedule(self, offset, action, value=None):
        self.pending.setdefault(self.ticks + offset, []).append((action, value))

    def _candidate(self):
        f = self.fields
        if self.fine:
            return self.coarse_best + (self.index - f.fine_half) * f.fine_step
        return f.center + (self.index - f.coarse_half) * f.coarse_step

    def _issue(self):
        self.outstanding = True
        self.acked = False
        self.counted = 0
        self.energy = 0
        self.request = presented(self._candidate())
        self.requests.append(self.request)

    def tick(self, start, abort, matrix, ack, ack_block, ctrl, coarse, fine, center):
        self.request = None
        self.done = None
        actions = []

        if start:
            self.fields = Fields(ctrl, coarse, fine, center)
            self.busy = 1
            self.done_flag = 0
            self.aborted = 0
            self.fine = 0
            self.index = 0
            self.scored = 0
            self.outstanding = False
            self.acked = False
            self.pending = {}
            self._schedule(FIRST_REQUEST_TICKS, "first")
        elif abort and self.busy:
            self.busy = 0
            self.aborted = 1
            self.outstanding = False
            self.pending = {}
        else:
            actions = self.pending.pop(self.ticks, [])

        if self.busy and not start:
            if ack and self.outstanding and not self.acked:
                self.acked = True
                self.ack_block = ack_block
            elif matrix is not None and self.outstanding and self.acked:
                block, narrow, wide = matrix
                f = self.fields
                accumulate = f.fine_acc if self.fine else f.coarse_acc
                margin = fixed.to_signed(block - (self.ack_block + f.flush), 32)
                if margin >= 0 and self.counted < 1 << accumulate:
                    parts = wide if self.fine else narrow
                    shift = f.fine_shift if self.fine else f.coarse_shift
                    self.energy += block_energy(parts, shift)
                    self.counted += 1
                    if self.counted == 1 << accumulate:
                        self.outstanding = False
                        self._schedule(SCORE_TICKS, "score", self.energy)

        for action, value in actions:
            if action == "first":
                self._issue()
            elif action == "score":
                if self.scored == 0 or value > self.best_energy:
                    self.best_energy = value
                    self.best_value = self.requests[-1]
                    self.best_index = self.index
                if self.fine:
                    self.fine_energies.append(value)
                self.scored += 1
                f = self.fields
                half = f.fine_half if self.fine else f.coarse_half
                if self.index < 2 * half:
                    following = "candidate"
                elif not self.fine:
                    # FINE rises with the last coarse comparison, a tick before the first fine request
                    self.fine = 1
                    following = "pass"
                else:
                    following = "done"
                delay = REFINE_TICKS if following == "done" else REQUEST_TICKS - SCORE_TICKS
                self._schedule(delay, following)
            elif action == "candidate":
                self.index += 1
                self._issue()
            elif action == "pass":
                self.index = 0
                self.scored = 0
                self.fine_energies = []
                self.coarse_best = self.best_value
                self._issue()
            elif action == "done":
                offset = vertex_offset(self.fine_energies, self.best_index, self.fields.fine_step)
                self.best_value = presented(self.best_value + offset)
                self.busy = 0
                self.done_flag = 1
                self.done = self.best_value

        self.ticks += 1
        return {
            "req_valid": int(self.request is not None),
            "req_value": self.request,
            "busy": self.busy,
            "done_valid": int(self.done is not None),
            "result": self.done,
            "status": self.status(),
        }

    def status(self):
        return [
            self.busy | (self.done_flag << 1) | (self.aborted << 2) | (self.fine << 3) | ((self.index & 0xFF) << 8),
            self.best_value & 0x3_FFFF,
            (self.best_energy >> 9) & 0xFFFF_FFFF,
        ]
