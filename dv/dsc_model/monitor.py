"""Word-level model of the monitor, from monitor.rst."""

import math
from dataclasses import dataclass, field

NUM_TAPS = 15
RESULT_DELAY = 128
TAP_DELAY = 320

# status words of stat_mon, in address order
STAT_NAMES = (
    "MON_SNR", "MON_EVM", "MON_SCALE", "MON_FREQ", "MON_CD", "MON_DGD", "MON_PDL", "MON_SLIP_COUNT",
    "MON_LOL_COUNT", "MON_TAP", "MON_WINDOWS",
)
INDEX_SLIP_COUNT = 47
INDEX_LOL_COUNT = 56
INDEX_TAP = 57

# fields in use from reset, with the QPSK levels that level words of 0 give
CFG_DEFAULTS = dict(
    mon_ctrl=0xA, mon_llr_gain=0x00CD_0100, cd_value=0, eq_dd_level=0x80, demap_ctrl=0, demap_level=0x40,
)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def div(a, b, k, limit=65535):
    h = (a | b).bit_length() - 1
    s = max(0, h - 23)
    a >>= s
    b >>= s
    if b == 0:
        return limit
    return min(limit, (a << k) // b)


def positions(P):
    count = 8 if P >= 80 else 2
    return [j * (P // 2) // count for j in range(count)]


def decide(r, fmt, level_a, level_d):
    if fmt == 0:
        return level_a if r >= 0 else -level_a
    if r >= 0:
        return level_d if r <= 2 * level_d else 3 * level_d
    return -level_d if r >= -2 * level_d else -3 * level_d


def signal_results(ps, pe, gain):
    snr = div(ps, pe, 8)
    evm = min(65535, math.isqrt(div(pe, ps, 32, (1 << 32) - 1)))
    scale = min(4095, (snr * gain + 2048) >> 12)
    return snr, evm, scale


def tap_results(taps):
    """DGD and PDL of a snapshot; taps[15*f + j] = (re, im), signed."""
    energy = []
    for j in range(NUM_TAPS):
        energy.append(sum((taps[15 * f + j][0] >> 4) ** 2 + (taps[15 * f + j][1] >> 4) ** 2 for f in range(4)))
    s0 = sum(energy)
    s1 = sum(j * e for j, e in enumerate(energy))
    s2 = sum(j * j * e for j, e in enumerate(energy))
    dgd = div(s2 * s0 - s1 * s1, s0 * s0, 10)
    ar = [sum(taps[15 * f + j][0] for j in range(NUM_TAPS)) >> 4 for f in range(4)]
    ai = [sum(taps[15 * f + j][1] for j in range(NUM_TAPS)) >> 4 for f in range(4)]
    power = sum(ar[f] ** 2 + ai[f] ** 2 for f in range(4))
    # det = a_XX a_YY - a_XY a_YX
    det_re = ar[0] * ar[3] - ai[0] * ai[3] - (ar[1] * ar[2] - ai[1] * ai[2])
    det_im = ar[0] * ai[3] + ai[0] * ar[3] - (ar[1] * ai[2] + ai[1] * ar[2])
    pdl = div(det_re * det_re + det_im * det_im, power * power, 18)
    return dgd, pdl


@dataclass
class MonOutputs:
    stat: list = field(default_factory=lambda: [0] * 11)
    valid: int = 0
    evm_x: int = 0
    evm_y: int = 0
    slips: int = 0
    scale: int = 0


class MonitorModel:
    """The monitor from the end of a reset, tick by tick.

    ``tick()`` takes the word and side inputs of one tick and returns the
    outputs after that clock edge. ``idle()`` is a cycle without a tick.
    ``read`` is the status index of a read whose setup cycle is that cycle.
    """

    def __init__(self, P):
        self.P = P
        self.positions = positions(P)
        self.reset(CFG_DEFAULTS)

    def reset(self, cfg):
        self.fields = dict(CFG_DEFAULTS)
        self.fields.update(cfg)
        self.epoch = 0
        self.ticks = 0
        self.count = 0
        self.sums = [[0, 0], [0, 0]]
        self.window_slips = 0
        self.previous_slips = (0, 0)
        self.slip_count = [0, 0]
        self.lol_count = 0
        self.windows = 0
        self.snapshot = None
        self.pointer = 0
        self.pending = []
        self.results = dict(snr=0, evm=0, scale=0, freq=0, cd=0, dgd=0, pdl=0)
        self.out = MonOutputs()
        self.out.stat = self._status()

    def _status(self):
        r = self.results
        tap = 0
        if self.snapshot is not None:
            re, im = self.snapshot[self.pointer]
            tap = (im & 0xFFF) << 12 | (re & 0xFFF)
        return [
            r["snr"][1] << 16 | r["snr"][0] if r["snr"] else 0,
            r["evm"][1] << 16 | r["evm"][0] if r["evm"] else 0,
            r["scale"][1] << 16 | r["scale"][0] if r["scale"] else 0,
            r["freq"],
            r["cd"],
            r["dgd"],
            r["pdl"],
            self.slip_count[1] << 16 | self.slip_count[0],
            self.lol_count,
            self.pointer << 24 | tap,
            self.windows,
        ]

    def _read(self, read):
        """Clear on read and pointer advance in the setup cycle; returns True for a read of MON_TAP."""
        if read == INDEX_SLIP_COUNT:
            self.slip_count = [0, 0]
        elif read == INDEX_LOL_COUNT:
            self.lol_count = 0
        elif read == INDEX_TAP:
            self.pointer = 0 if self.pointer == 59 else self.pointer + 1
            return True
        return False

    def idle(self, read=None):
        previous = self.out
        self._read(read)
        out = MonOutputs(valid=previous.valid, evm_x=previous.evm_x, evm_y=previous.evm_y,
                         slips=previous.slips, scale=previous.scale)
        out.stat = self._status()
        self.out = out
        return out

    def tick(self, cfg, valid, first, epoch, x, y, taps, foe_estimate, foe_freq, slip_count, lol, read=None):
        """x and y are lists of P/2 (re, im) pairs; taps is 60 (re, im) pairs."""
        pointer_before = self.pointer
        tap_read = self._read(read)
        out = MonOutputs()

        # counters
        halves = (slip_count & 0xFFFF, slip_count >> 16 & 0xFFFF)
        for p in range(2):
            if halves[p] != self.previous_slips[p]:
                self.slip_count[p] = min(0xFFFF, self.slip_count[p] + 1)
                self.window_slips += 1
        self.previous_slips = halves
        if lol:
            self.lol_count = min(0xFFFF, self.lol_count + 1)

        # symbol sums
        if valid:
            if first and epoch != self.epoch:
                full = dict(CFG_DEFAULTS)
                full.update(cfg)
                self.fields = full
                self.epoch = epoch
            fields = self.fields
            fmt = fields["demap_ctrl"] & 1
            level_a = fields["eq_dd_level"] & 0x1FF
            level_d = fields["demap_level"] & 0x1FF
            for p, word in enumerate((x, y)):
                for k in self.positions:
                    for r in word[k]:
                        r = int(r)
                        q = decide(r, fmt, level_a, level_d)
                        self.sums[p][0] += q * q
                        self.sums[p][1] += (r - q) ** 2
            size = 1 << min(max(fields["mon_ctrl"] & 0x1F, 10), 16)
            if self.count >= size - 1:
                self._end_window(fields, taps, foe_estimate, foe_freq, tap_read or pointer_before != 0)
                self.count = 0
            else:
                self.count += 1

        # scheduled writes
        due = [item for item in self.pending if item[0] == self.ticks]
        self.pending = [item for item in self.pending if item[0] != self.ticks]
        for _, kind, values in due:
            if kind == "signal":
                self.results.update(values)
                self.windows = (self.windows + 1) & 0xFFFF
                out.valid = 1
                out.evm_x, out.evm_y = values["evm"]
                out.slips = values["slips"]
                out.scale = values["scale"][1] << 12 | values["scale"][0]
            else:
                self.results.update(values)
        self.ticks += 1
        out.stat = self._status()
        self.out = out
        return out

    def _end_window(self, fields, taps, foe_estimate, foe_freq, snapshot_blocked):
        fmt = fields["demap_ctrl"] & 1
        gain = fields["mon_llr_gain"] >> 16 & 0xFFFF if fmt else fields["mon_llr_gain"] & 0xFFFF
        figures = [signal_results(ps, pe, gain) for ps, pe in self.sums]
        residual = (signed(foe_estimate, 20) - signed(foe_freq, 20)) & 0x1F_FFFF
        values = dict(
            snr=(figures[0][0], figures[1][0]),
            evm=(figures[0][1], figures[1][1]),
            scale=(figures[0][2], figures[1][2]),
            freq=residual | (foe_estimate & 0x8000_0000),
            cd=fields["cd_value"] & 0x3_FFFF,
            slips=min(255, self.window_slips),
        )
        self.pending.append((self.ticks + RESULT_DELAY, "signal", values))
        self.sums = [[0, 0], [0, 0]]
        self.window_slips = 0
        if not snapshot_blocked:
            self.snapshot = [(signed(int(re), 12), signed(int(im), 12)) for re, im in taps]
            dgd, pdl = tap_results(self.snapshot)
            self.pending.append((self.ticks + TAP_DELAY, "taps", dict(dgd=dgd, pdl=pdl)))
