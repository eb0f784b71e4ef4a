"""Monitor against its reference model, every output compared in every cycle."""

import math
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_model import monitor as monm
from dsc_model.monitor import MonitorModel
from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
EQ_W = 10
TAP_W = 12
CFG_PORTS = dict(
    mon_ctrl="cfg_mon_ctrl",
    mon_llr_gain="cfg_mon_llr_gain",
    cd_value="cfg_cd_value",
    eq_dd_level="cfg_eq_dd_level",
    demap_ctrl="cfg_demap_ctrl",
    demap_level="cfg_demap_level",
)


def pack_word(symbols):
    value = 0
    for k, (re, im) in enumerate(symbols):
        value |= (re & 0x3FF) << (2 * k * EQ_W)
        value |= (im & 0x3FF) << ((2 * k + 1) * EQ_W)
    return value


def pack_taps(taps):
    value = 0
    for i, (re, im) in enumerate(taps):
        value |= (re & 0xFFF) << (2 * i * TAP_W)
        value |= (im & 0xFFF) << ((2 * i + 1) * TAP_W)
    return value


def spike_taps(scale=1024):
    taps = [(0, 0)] * 60
    taps[7] = (scale, 0)
    taps[45 + 7] = (scale, 0)
    return taps


def clip10(value):
    return max(-512, min(511, value))


class Harness:
    def __init__(self, dut, seed, gaps=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.gaps = gaps
        self.model = MonitorModel(P)
        self.cfg = dict(monm.CFG_DEFAULTS)
        self.taps = spike_taps()
        self.foe_estimate = 0
        self.foe_freq = 0
        self.slip_count = 0
        self.epoch = 0
        self.valid_words = 0
        self.cycles = 0
        self.tap_history = []
        self.window_ends = []
        self.mon_pulses = []

    def drive_cfg(self, **cfg):
        self.cfg.update(cfg)
        for name, port in CFG_PORTS.items():
            getattr(self.dut, port).value = self.cfg[name] & 0xFFFF_FFFF

    async def start(self, **cfg):
        dut = self.dut
        for name in ("s_cpr_valid", "s_cpr_first", "s_cpr_epoch", "s_cpr_x", "s_cpr_y", "lol", "stat_read_valid",
                     "stat_read_index", "cpr_slip_count", "foe_estimate", "foe_freq", "tick"):
            getattr(dut, name).value = 0
        dut.s_tap.value = pack_taps(self.taps)
        self.drive_cfg(**cfg)
        start_clock(dut.clk)
        await self.reset(4)

    async def reset(self, cycles):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst.value = 1
        dut.tick.value = 0
        dut.stat_read_valid.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.model.reset(self.cfg)
        self.epoch = 0
        self.valid_words = 0
        self.slip_count = 0
        dut.cpr_slip_count.value = 0

    async def word(self, x, y, valid=True, lol=0, read=None, new_epoch=False):
        """One tick with a CPR word, after random gap cycles."""
        dut = self.dut
        while self.gaps and self.rng.random() < self.gaps:
            await self.idle()
        first = int(valid and self.valid_words % 10 == 0)
        if new_epoch:
            assert first, "a new epoch starts on the first word of a block"
            self.epoch = (self.epoch + 1) & 3
        dut.s_cpr_valid.value = int(valid)
        dut.s_cpr_first.value = first
        dut.s_cpr_epoch.value = self.epoch
        dut.s_cpr_x.value = pack_word(x)
        dut.s_cpr_y.value = pack_word(y)
        dut.s_tap.value = pack_taps(self.taps)
        dut.foe_estimate.value = self.foe_estimate
        dut.foe_freq.value = self.foe_freq
        dut.cpr_slip_count.value = self.slip_count
        dut.lol.value = lol
        windows_before = len(self.model.pending)
        expected = await self._cycle(True, read, lambda: self.model.tick(
            self.cfg, valid, first, self.epoch, x, y, self.taps, self.foe_estimate, self.foe_freq,
            self.slip_count, lol, read))
        dut.lol.value = 0
        if valid:
            self.valid_words += 1
        self.tap_history.append(list(self.taps))
        if len(self.model.pending) > windows_before:
            self.window_ends.append(self.model.ticks - 1)
        if expected.valid:
            self.mon_pulses.append(self.model.ticks - 1)
        return expected

    async def idle(self, read=None):
        return await self._cycle(False, read, lambda: self.model.idle(read))

    async def _cycle(self, tick, read, step):
        dut = self.dut
        dut.tick.value = int(tick)
        dut.stat_read_valid.value = int(read is not None)
        dut.stat_read_index.value = read if read is not None else self.rng.choice((40, 46, 48, 58))
        before = value_of(dut.stat_mon)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.tick.value = 0
        dut.stat_read_valid.value = 0
        self.read_value = None
        if read is not None:
            slot = {monm.INDEX_SLIP_COUNT: 7, monm.INDEX_LOL_COUNT: 8, monm.INDEX_TAP: 9}.get(read)
            if slot is not None:
                self.read_value = (before >> (32 * slot)) & 0xFFFF_FFFF
                expected_read = self.model.out.stat[slot]
                assert self.read_value == expected_read, (
                    f"cycle {self.cycles}: read of status {read} returned {self.read_value:#x}, expected "
                    f"{expected_read:#x}")
        expected = step()
        self.cycles += 1
        self.compare(expected)
        return expected

    def compare(self, expected):
        dut = self.dut
        stat = value_of(dut.stat_mon)
        problems = []
        for k, name in enumerate(monm.STAT_NAMES):
            seen = (stat >> (32 * k)) & 0xFFFF_FFFF
            if seen != expected.stat[k]:
                problems.append(f"{name} {seen:#x}, expected {expected.stat[k]:#x}")
        if value_of(dut.m_mon_valid) != expected.valid:
            problems.append(f"m_mon_valid {value_of(dut.m_mon_valid)}, expected {expected.valid}")
        elif expected.valid:
            seen = (value_of(dut.m_mon_evm_x), value_of(dut.m_mon_evm_y), value_of(dut.m_mon_slips),
                    value_of(dut.m_mon_scale))
            want = (expected.evm_x, expected.evm_y, expected.slips, expected.scale)
            if seen != want:
                problems.append(f"m_mon_* {seen}, expected {want}")
        if problems:
            raise AssertionError(f"cycle {self.cycles}, tick {self.model.ticks - 1}: " + "; ".join(problems))

    async def window_of(self, make, words=None, **kwargs):
        words = words or (1 << min(max(self.cfg["mon_ctrl"] & 0x1F, 10), 16))
        for _ in range(words):
            x, y = make()
            await self.word(x, y, **kwargs)

    async def settle(self, ticks=330):
        zero = [(0, 0)] * SYMS
        for _ in range(ticks):
            await self.word(zero, zero, valid=False)


def qpsk_symbols(h, level, sigma):
    noise = h.np_rng.normal(0.0, sigma, (SYMS, 2))
    bits = h.np_rng.integers(0, 2, (SYMS, 2)) * 2 - 1
    values = np.rint(bits * level + noise).astype(int)
    return [(clip10(int(a)), clip10(int(b))) for a, b in values]


def qam16_symbols(h, level, sigma):
    noise = h.np_rng.normal(0.0, sigma, (SYMS, 2))
    points = h.np_rng.choice((-3, -1, 1, 3), (SYMS, 2))
    values = np.rint(points * level + noise).astype(int)
    return [(clip10(int(a)), clip10(int(b))) for a, b in values]


def expected_pe(levels, sigma, decide):
    """Mean squared distance to the decision per component, for equiprobable levels and rounded Gaussian noise."""
    total = 0.0
    r = np.arange(-512, 512)
    for level in levels:
        upper = np.where(r == 511, np.inf, r + 0.5)
        lower = np.where(r == -512, -np.inf, r - 0.5)
        cdf = lambda v: 0.5 * (1.0 + np.vectorize(math.erf)((v - level) / (sigma * math.sqrt(2.0))))
        prob = cdf(upper) - cdf(lower)
        q = np.array([decide(int(v)) for v in r])
        total += float(np.sum(prob * (r - q) ** 2))
    return total / len(levels)


@cocotb.test()
async def snr_and_evm_at_three_levels(dut):
    """QPSK windows at Es/N0 of 10, 15 and 20 dB and a 16QAM window at 20 dB against the model and the noise."""
    h = Harness(dut, SEED)
    await h.start(mon_ctrl=12)
    level = 128
    for es_n0 in (10.0, 15.0, 20.0):
        # Es/N0 over both components: Es = 2 A^2, N0 = 2 sigma^2
        sigma = level / math.sqrt(10 ** (es_n0 / 10))
        await h.window_of(lambda: (qpsk_symbols(h, level, sigma), qpsk_symbols(h, level, sigma * 1.25)))
        await h.settle(140)
        for p, scale in ((0, 1.0), (1, 1.25)):
            pe = expected_pe((level, -level), sigma * scale, lambda r: level if r >= 0 else -level)
            snr_expected = 10 * math.log10(level ** 2 / pe)
            snr = (h.model.results["snr"][p]) / 256
            evm = h.model.results["evm"][p] / 65536
            true_snr = es_n0 - 20 * math.log10(scale)
            # four standard errors of a sum of 2E*4096 squared Gaussian errors
            components = 2 * len(monm.positions(P)) * 4096
            bound = 10 * math.log10(1 + 4 * math.sqrt(2.0 / components))
            assert abs(10 * math.log10(snr) - snr_expected) < bound, (es_n0, p, snr, snr_expected, bound)
            assert abs(evm - math.sqrt(pe) / level) < 2 * math.sqrt(2.0 / components) * math.sqrt(pe) / level
            assert abs(10 * math.log10(snr) - true_snr) < bound + 0.1, (es_n0, p, snr, true_snr)

    d = 64
    h.drive_cfg(demap_ctrl=1, demap_level=d)
    sigma = math.sqrt(10 * d * d / 10 ** 2.0)
    await h.window_of(lambda: (qam16_symbols(h, d, sigma), qam16_symbols(h, d, sigma)), new_epoch=False)
    await h.settle(140)
    assert h.model.fields["demap_ctrl"] == 0, "fields change only with a new epoch"
    await h.window_of(lambda: (qam16_symbols(h, d, sigma), qam16_symbols(h, d, sigma)))
    await h.settle(10)
    # a new epoch on the next block start loads 16QAM
    while h.valid_words % 10:
        await h.word([(0, 0)] * SYMS, [(0, 0)] * SYMS)
    await h.word(qam16_symbols(h, d, sigma), qam16_symbols(h, d, sigma), new_epoch=True)
    await h.window_of(lambda: (qam16_symbols(h, d, sigma), qam16_symbols(h, d, sigma)))
    await h.settle(140)
    assert h.model.fields["demap_ctrl"] == 1

    def decide16(r):
        return monm.decide(r, 1, 0, d)
    pe = expected_pe((-3 * d, -d, d, 3 * d), sigma, decide16)
    snr_expected = 10 * math.log10(10 * d * d / 2 / pe)
    snr = h.model.results["snr"][0] / 256
    assert abs(10 * math.log10(snr) - snr_expected) < 0.3, (snr, snr_expected)


def unitary(rng):
    a = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, _ = np.linalg.qr(a)
    return q


def taps_of(matrices, scale=1024):
    """matrices[j] is the 2x2 tap matrix at delay j, with 1.0 at `scale`."""
    taps = [(0, 0)] * 60
    for j, m in matrices.items():
        for f, (i, k) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
            value = m[i, k] * scale
            taps[15 * f + j] = (int(round(value.real)), int(round(value.imag)))
    return taps


@cocotb.test()
async def dgd_and_pdl_of_known_taps(dut):
    """First-order PMD of 2, 4 and 6 half symbols and PDL of 6 dB and 2 dB, each under random rotations."""
    h = Harness(dut, SEED + 1, gaps=0.2)
    await h.start()
    zero = [(0, 0)] * SYMS
    for tau in (2, 4, 6):
        u = unitary(h.np_rng)
        early = np.outer(u[:, 0], u[:, 0].conj())
        late = np.outer(u[:, 1], u[:, 1].conj())
        h.taps = taps_of({7 - tau // 2: early, 7 + tau // 2: late})
        await h.window_of(lambda: (zero, zero))
        await h.settle()
        dgd = h.model.results["dgd"]
        assert abs(math.sqrt(dgd / 256) - tau) < 0.05 * tau, (tau, dgd)
    for pdl_db in (6.0, 2.0):
        rho = 10 ** (-pdl_db / 20)
        u, v = unitary(h.np_rng), unitary(h.np_rng)
        h.taps = taps_of({7: u @ np.diag([1.0, rho]) @ v.conj().T}, scale=1800)
        await h.window_of(lambda: (zero, zero))
        await h.settle()
        m = h.model.results["pdl"] / 65536
        rho2 = (2 - m - 2 * math.sqrt(1 - m)) / m
        # the tap sums keep about seven bits at this amplitude, which bounds the accuracy
        assert abs(-10 * math.log10(rho2) - pdl_db) < 0.3, (pdl_db, m)
        assert h.model.results["dgd"] < 8


@cocotb.test()
async def snapshot_while_taps_update(dut):
    """The taps change on every tick; a readout that spans a window end returns the snapshot of one tick."""
    h = Harness(dut, SEED + 2, gaps=0.2)
    await h.start()
    zero = [(0, 0)] * SYMS

    def moving():
        h.taps = [(h.rng.randint(-2048, 2047), h.rng.randint(-2048, 2047)) for _ in range(60)]
        return zero, zero

    await h.window_of(moving)
    snapshot_tick = h.window_ends[-1]
    expected = h.tap_history[snapshot_tick]
    await h.settle(340)
    assert h.model.results["dgd"] == monm.tap_results(expected)[0]
    # read half, then let a window end pass with the pointer in the middle
    reads = []
    for _ in range(30):
        x, y = moving()
        await h.word(x, y, read=monm.INDEX_TAP)
        reads.append(h.read_value)
    await h.window_of(moving)
    assert h.window_ends[-1] > snapshot_tick
    await h.settle(340)
    for _ in range(30):
        await h.idle(read=monm.INDEX_TAP)
        reads.append(h.read_value)
    for index, word in enumerate(reads):
        re, im = expected[index]
        assert word == index << 24 | (im & 0xFFF) << 12 | (re & 0xFFF), (index, hex(word))
    assert h.model.results["dgd"] == monm.tap_results(expected)[0]
    # the next window end after the run takes a new snapshot
    await h.window_of(moving)
    await h.settle(340)
    assert h.model.snapshot == [tuple(t) for t in h.tap_history[h.window_ends[-1]]]
    # a read in the cycle of a window end keeps the old snapshot
    old = list(h.model.snapshot)
    size = 1 << 10
    while h.model.count != size - 1:
        await h.word(*moving())
    await h.word(*moving(), read=monm.INDEX_TAP)
    assert h.model.snapshot == old
    await h.settle(340)


@cocotb.test()
async def counters_fields_and_resets(dut):
    """Slip and loss-of-lock counters with reads in and between ticks, fields by epoch, and resets mid-window."""
    h = Harness(dut, SEED + 3, gaps=0.25)
    await h.start(mon_ctrl=11)
    rng = h.rng
    for count in range(9000):
        if rng.random() < 0.03:
            slips = h.slip_count
            x_half = (slips + rng.choice((0, 1, 1, 2))) & 0xFFFF
            y_half = ((slips >> 16) + rng.choice((0, 1))) & 0xFFFF
            h.slip_count = y_half << 16 | x_half
        if rng.random() < 0.003:
            h.foe_estimate = rng.getrandbits(1) << 31 | rng.getrandbits(20)
            h.foe_freq = rng.getrandbits(20)
        new_epoch = False
        if h.valid_words % 10 == 0 and rng.random() < 0.03:
            h.drive_cfg(
                mon_ctrl=rng.choice((0, 10, 10, 11, 31)),
                mon_llr_gain=rng.getrandbits(32),
                cd_value=rng.getrandbits(32),
                eq_dd_level=rng.randint(40, 200),
                demap_ctrl=rng.getrandbits(2),
                demap_level=rng.randint(20, 120),
            )
            new_epoch = True
        read = None
        if rng.random() < 0.02:
            read = rng.choice((monm.INDEX_SLIP_COUNT, monm.INDEX_LOL_COUNT, monm.INDEX_TAP))
        symbols = lambda: [(rng.randint(-400, 400), rng.randint(-400, 400)) for _ in range(SYMS)]
        valid = rng.random() < 0.95
        await h.word(symbols(), symbols(), valid=valid or new_epoch, lol=int(rng.random() < 0.01), read=read,
                     new_epoch=new_epoch)
        if rng.random() < 0.02:
            await h.idle(read=rng.choice((None, monm.INDEX_SLIP_COUNT, monm.INDEX_LOL_COUNT, monm.INDEX_TAP)))
        if rng.random() < 0.0006:
            await h.reset(rng.randint(1, 4))
            # an access in the first cycle after the reset
            await h.idle(read=rng.choice((monm.INDEX_SLIP_COUNT, monm.INDEX_LOL_COUNT, monm.INDEX_TAP)))
    assert len(h.mon_pulses) >= 3, h.mon_pulses


@cocotb.test()
async def counters_saturate_and_clear(dut):
    """Slip and loss-of-lock events on every tick saturate both counters at 0xFFFF; a read clears them."""
    h = Harness(dut, SEED + 4, gaps=0.0)
    await h.start()
    zero = [(0, 0)] * SYMS
    ticks = 0x1_0000 + 40
    for count in range(1, ticks + 1):
        h.slip_count = (count & 0xFFFF) << 16 | (3 * count) & 0xFFFF
        await h.word(zero, zero, lol=1)
        if count == 0xFFFE:
            assert h.model.lol_count == 0xFFFE and h.model.slip_count == [0xFFFE, 0xFFFE]
    assert h.model.lol_count == 0xFFFF and h.model.slip_count == [0xFFFF, 0xFFFF]

    # a read returns the saturated count, and an event in the cycle of the read is kept
    h.slip_count ^= 0x0001_0001
    await h.word(zero, zero, lol=1, read=monm.INDEX_SLIP_COUNT)
    assert h.read_value == 0xFFFF_FFFF and h.model.slip_count == [1, 1]
    await h.word(zero, zero, lol=1, read=monm.INDEX_LOL_COUNT)
    assert h.read_value == 0xFFFF and h.model.lol_count == 1

    # a read without an event clears, in a tick and between ticks
    await h.word(zero, zero, read=monm.INDEX_LOL_COUNT)
    assert h.read_value == 1 and h.model.lol_count == 0
    await h.idle(read=monm.INDEX_SLIP_COUNT)
    assert h.read_value == 0x0001_0001 and h.model.slip_count == [0, 0]
    await h.idle(read=monm.INDEX_SLIP_COUNT)
    assert h.read_value == 0

    # only one half changing counts in that half alone
    for _ in range(5):
        h.slip_count = (h.slip_count + 0x1_0000) & 0xFFFF_FFFF
        await h.word(zero, zero)
    await h.idle(read=monm.INDEX_SLIP_COUNT)
    assert h.read_value == 5 << 16, hex(h.read_value)
