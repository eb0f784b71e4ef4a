"""Smoke bench of the monitor alone: closed-form results and the timing stated in monitor.rst."""

import math
import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
E = 8 if P >= 80 else 2
POSITIONS = [j * SYMS // E for j in range(E)]
EQ_W = 10
STAT = dict(snr=0, evm=1, scale=2, freq=3, cd=4, dgd=5, pdl=6, slips=7, lol=8, tap=9, windows=10)
INDEX = dict(slips=47, lol=56, tap=57)


def div(a, b, k, limit=65535):
    h = (a | b).bit_length() - 1
    s = max(0, h - 23)
    a, b = a >> s, b >> s
    return limit if b == 0 else min(limit, (a << k) // b)


def decide(r, fmt, level_a, level_d):
    if fmt == 0:
        return level_a if r >= 0 else -level_a
    if r >= 0:
        return level_d if r <= 2 * level_d else 3 * level_d
    return -level_d if r >= -2 * level_d else -3 * level_d


def signal_figures(components, fmt, level_a, level_d):
    ps = pe = 0
    for r in components:
        q = decide(r, fmt, level_a, level_d)
        ps += q * q
        pe += (r - q) ** 2
    snr = div(ps, pe, 8)
    evm = min(65535, math.isqrt(div(pe, ps, 32, (1 << 32) - 1)))
    return snr, evm


def tap_figures(taps):
    """taps[f][j] = (re, im), 12-bit signed."""
    energy = [sum((taps[f][j][0] >> 4) ** 2 + (taps[f][j][1] >> 4) ** 2 for f in range(4)) for j in range(15)]
    s0 = sum(energy)
    s1 = sum(j * e for j, e in enumerate(energy))
    s2 = sum(j * j * e for j, e in enumerate(energy))
    dgd = div(s2 * s0 - s1 * s1, s0 * s0, 10)
    a = [complex(sum(t[0] for t in taps[f]) >> 4, sum(t[1] for t in taps[f]) >> 4) for f in range(4)]
    power = int(sum(abs(x) ** 2 for x in a))
    det = a[0] * a[3] - a[1] * a[2]
    det_sq = int(det.real) ** 2 + int(det.imag) ** 2
    pdl = div(det_sq, power * power, 18)
    return dgd, pdl


def pack_taps(taps):
    value = 0
    for f in range(4):
        for j in range(15):
            i = 15 * f + j
            re, im = taps[f][j]
            value |= (re & 0xFFF) << (2 * i * 12)
            value |= (im & 0xFFF) << ((2 * i + 1) * 12)
    return value


def spike_taps():
    taps = [[(0, 0)] * 15 for _ in range(4)]
    taps[0][7] = (1024, 0)
    taps[3][7] = (1024, 0)
    return taps


class MonBench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.ticks = 0
        self.valid_words = 0
        self.last_ticks = []
        self.writes = []
        self.mon_valid = 0

    async def start(self, window=10, fmt=0, level_a=128, level_d=64, gain=0x00CD_0100, cd=0x3FFF0):
        dut = self.dut
        dut.rst.value = 1
        dut.tick.value = 0
        for name in ("s_cpr_valid", "s_cpr_first", "s_cpr_epoch", "s_cpr_x", "s_cpr_y", "lol", "stat_read_valid",
                     "stat_read_index", "cpr_slip_count"):
            getattr(dut, name).value = 0
        dut.s_tap.value = pack_taps(spike_taps())
        dut.foe_estimate.value = 0x8000_0064
        dut.foe_freq.value = (-10) & 0xF_FFFF
        dut.cfg_mon_ctrl.value = window
        dut.cfg_mon_llr_gain.value = gain
        dut.cfg_cd_value.value = cd
        dut.cfg_eq_dd_level.value = level_a
        dut.cfg_demap_ctrl.value = fmt
        dut.cfg_demap_level.value = level_d
        start_clock(dut.clk)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst.value = 0

    def status(self, name):
        return (value_of(self.dut.stat_mon) >> (32 * STAT[name])) & 0xFFFF_FFFF

    async def word(self, x_components, y_components, valid=True, read=None):
        """One tick with one CPR word whose measured positions carry the given components."""
        dut = self.dut
        x = y = 0
        for index, pos in enumerate(POSITIONS):
            for part in range(2):
                x |= (x_components[2 * index + part] & 0x3FF) << ((2 * pos + part) * EQ_W)
                y |= (y_components[2 * index + part] & 0x3FF) << ((2 * pos + part) * EQ_W)
        dut.tick.value = 1
        dut.s_cpr_valid.value = int(valid)
        dut.s_cpr_first.value = int(valid and self.valid_words % 10 == 0)
        dut.s_cpr_x.value = x
        dut.s_cpr_y.value = y
        if read is not None:
            dut.stat_read_valid.value = 1
            dut.stat_read_index.value = INDEX[read]
        before = value_of(dut.stat_mon)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.tick.value = 0
        dut.stat_read_valid.value = 0
        if valid:
            self.valid_words += 1
        self.ticks += 1
        if value_of(dut.stat_mon) & 0xFFFF_FFFF_FFFF_FFFF != before & 0xFFFF_FFFF_FFFF_FFFF:
            self.writes.append(self.ticks)
        self.mon_valid += value_of(dut.m_mon_valid)
        return before

    async def idle(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)


async def run_window(bench, make_components, words=1024):
    x_all, y_all = [], []
    for _ in range(words):
        x, y = make_components()
        x_all += x
        y_all += y
        await bench.word(x, y)
        if bench.rng.random() < 0.3:
            await bench.idle(bench.rng.randint(1, 3))
    last_tick = bench.ticks
    return x_all, y_all, last_tick


@cocotb.test()
async def qpsk_window(dut):
    bench = MonBench(dut)
    await bench.start()
    rng = bench.rng

    def components():
        x = [rng.choice((1, -1)) * 128 + rng.randint(-40, 40) for _ in range(2 * E)]
        y = [rng.randint(-300, 300) for _ in range(2 * E)]
        return x, y

    x_all, y_all, last_tick = await run_window(bench, components)
    for _ in range(140):
        await bench.word([0] * 2 * E, [0] * 2 * E, valid=False)
    snr_x, evm_x = signal_figures(x_all, 0, 128, 64)
    snr_y, evm_y = signal_figures(y_all, 0, 128, 64)
    assert bench.status("snr") == snr_y << 16 | snr_x, (hex(bench.status("snr")), snr_x, snr_y)
    assert bench.status("evm") == evm_y << 16 | evm_x, (hex(bench.status("evm")), evm_x, evm_y)
    scale = [min(4095, (s * 0x100 + 2048) >> 12) for s in (snr_x, snr_y)]
    assert bench.status("scale") == scale[1] << 16 | scale[0]
    assert bench.status("freq") == 0x8000_0000 | 110
    assert bench.status("cd") == 0x3FFF0
    assert bench.status("windows") == 1
    assert bench.writes[0] == last_tick + 128, (bench.writes, last_tick)
    assert bench.mon_valid == 1
    assert value_of(dut.m_mon_evm_x) == evm_x and value_of(dut.m_mon_scale) == scale[1] << 12 | scale[0]


@cocotb.test()
async def qam16_window(dut):
    bench = MonBench(dut)
    await bench.start(fmt=1, level_d=60)
    rng = bench.rng

    def components():
        levels = (-180, -60, 60, 180)
        x = [rng.choice(levels) + rng.randint(-25, 25) for _ in range(2 * E)]
        y = [rng.choice(levels) + rng.randint(-70, 70) for _ in range(2 * E)]
        return x, y

    x_all, y_all, _ = await run_window(bench, components)
    for _ in range(140):
        await bench.word([0] * 2 * E, [0] * 2 * E, valid=False)
    snr_x, evm_x = signal_figures(x_all, 1, 128, 60)
    snr_y, evm_y = signal_figures(y_all, 1, 128, 60)
    assert bench.status("snr") == snr_y << 16 | snr_x, (hex(bench.status("snr")), snr_x, snr_y)
    assert bench.status("evm") == evm_y << 16 | evm_x
    scale = [min(4095, (s * 0xCD + 2048) >> 12) for s in (snr_x, snr_y)]
    assert bench.status("scale") == scale[1] << 16 | scale[0]


@cocotb.test()
async def tap_figures_and_readout(dut):
    bench = MonBench(dut)
    await bench.start()
    rng = bench.rng
    zero = ([0] * 2 * E, [0] * 2 * E)

    # spike: no spread and a unitary matrix
    await run_window(bench, lambda: zero)
    for _ in range(330):
        await bench.word(*zero, valid=False)
    assert (bench.status("dgd"), bench.status("pdl")) == (0, 65535)

    # random taps
    taps = [[(rng.randint(-2048, 2047), rng.randint(-2048, 2047)) for _ in range(15)] for _ in range(4)]
    dut.s_tap.value = pack_taps(taps)
    await run_window(bench, lambda: zero)
    for _ in range(330):
        await bench.word(*zero, valid=False)
    assert (bench.status("dgd"), bench.status("pdl")) == tap_figures(taps), (
        bench.status("dgd"), bench.status("pdl"), tap_figures(taps))

    # read out half, then a window end must keep the snapshot
    dut.s_tap.value = pack_taps(spike_taps())
    for index in range(30):
        word = await bench.word(*zero, valid=False, read="tap")
        word = (word >> (32 * STAT["tap"])) & 0xFFFF_FFFF
        re, im = taps[index // 15][index % 15]
        assert word == index << 24 | (im & 0xFFF) << 12 | (re & 0xFFF), (index, hex(word))
    await run_window(bench, lambda: zero)
    for _ in range(330):
        await bench.word(*zero, valid=False)
    for index in range(30, 60):
        word = await bench.word(*zero, valid=False, read="tap")
        word = (word >> (32 * STAT["tap"])) & 0xFFFF_FFFF
        re, im = taps[index // 15][index % 15]
        assert word == index << 24 | (im & 0xFFF) << 12 | (re & 0xFFF), (index, hex(word))
    assert bench.status("tap") >> 24 == 0
    assert (bench.status("dgd"), bench.status("pdl")) == tap_figures(taps)


@cocotb.test()
async def counters(dut):
    bench = MonBench(dut)
    await bench.start()
    zero = ([0] * 2 * E, [0] * 2 * E)
    slips = 0
    for step in range(20):
        if step % 3 == 0:
            slips += 1
        dut.cpr_slip_count.value = (slips << 16) | (slips * 2 & 0xFFFF)
        await bench.word(*zero)
    # the x half changed on 7 ticks and the y half on 7 ticks
    assert bench.status("slips") == 7 << 16 | 7, hex(bench.status("slips"))
    before = await bench.word(*zero, read="slips")
    assert (before >> (32 * STAT["slips"])) & 0xFFFF_FFFF == 7 << 16 | 7
    assert bench.status("slips") == 0
    dut.lol.value = 1
    await bench.word(*zero)
    dut.lol.value = 0
    await bench.word(*zero)
    assert bench.status("lol") == 1
    # an increment in the cycle of the read is kept
    dut.lol.value = 1
    await bench.word(*zero, read="lol")
    dut.lol.value = 0
    assert bench.status("lol") == 1
