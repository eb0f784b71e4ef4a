import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dsc_model import fixed, mimo
from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
CD_W = mimo.CD_W
EQ_W = mimo.EQ_W


def spike_taps(gain=1024):
    re = np.zeros((4, 15), dtype=np.int64)
    im = np.zeros((4, 15), dtype=np.int64)
    re[0, 7] = gain
    re[3, 7] = gain
    return re, im


def random_taps(rng, kind):
    if kind == "spike":
        return spike_taps()
    if kind == "half":
        return spike_taps(512)
    if kind == "small":
        re, im = spike_taps(int(rng.integers(600, 1100)))
        re = re + rng.integers(-96, 97, (4, 15))
        im = im + rng.integers(-96, 97, (4, 15))
        return re, im
    if kind == "full":
        return rng.integers(-2048, 2048, (4, 15)), rng.integers(-2048, 2048, (4, 15))
    if kind == "extreme":
        sign = int(rng.choice([-1, 1]))
        value = 2047 if sign > 0 else -2048
        return np.full((4, 15), value, dtype=np.int64), np.zeros((4, 15), dtype=np.int64)
    raise ValueError(kind)


def random_samples(rng, kind):
    if kind == "full_scale":
        pick = rng.integers(0, 4)
        if pick == 0:
            return np.full(P, 511), np.full(P, 511)
        if pick == 1:
            return np.full(P, -512), np.full(P, -512)
        return rng.choice([-512, 511], P), rng.choice([-512, 511], P)
    return rng.integers(-512, 512, P), rng.integers(-512, 512, P)


class MimoBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.gaps = random.Random(seed)
        self.model = mimo.MimoModel(P)
        self.taps = spike_taps()
        self.tap_word = mimo.pack_taps(*self.taps)
        self.tick_taps = None
        self.expected = []
        self.ticks = 0
        self.previous = None
        self.previous_tick = False
        self.previous_rst = True
        self.epoch = 0
        self.compared = 0
        self.saturated = set()
        self.inputs = {"x": [], "y": []}

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.tick.value = 0
        dut.s_cd_valid.value = 0
        dut.s_cd_first.value = 0
        dut.s_cd_epoch.value = 0
        dut.s_cd_x.value = 0
        dut.s_cd_y.value = 0
        dut.s_tap.value = self.tap_word
        start_clock(dut.clk)
        for _ in range(4):
            await self.cycle(rst=1)

    def sample(self):
        dut = self.dut
        return (
            value_of(dut.m_eq_valid),
            value_of(dut.m_eq_first),
            value_of(dut.m_eq_epoch),
            value_of(dut.m_eq_x),
            value_of(dut.m_eq_y),
        )

    def check_hold(self, now):
        if self.previous is None:
            return
        if self.previous_rst:
            assert now[0] == 0, "m_eq_valid set in the cycle after a reset cycle"
            return
        if not self.previous_tick:
            assert now == self.previous, "m_eq_* changed in a cycle without a tick"

    def check_tick(self, now):
        index = self.ticks - mimo.LATENCY
        if index < 0:
            assert now[0] == 0, f"m_eq_valid set on tick {self.ticks} after reset, before the pipeline filled"
            return
        valid, first, epoch, out_x, out_y = self.expected[index]
        assert now[0] == valid, f"tick {self.ticks}: m_eq_valid {now[0]}, expected {valid}"
        assert now[1] == first, f"tick {self.ticks}: m_eq_first {now[1]}, expected {first}"
        assert now[2] == epoch, f"tick {self.ticks}: m_eq_epoch {now[2]}, expected {epoch}"
        if not valid:
            return
        if out_x is None:
            return
        for name, word, (exp_re, exp_im) in (("x", now[3], out_x), ("y", now[4], out_y)):
            got_re, got_im = fixed.unpack_complex(word, SYMS, EQ_W)
            bad = np.flatnonzero((got_re != exp_re) | (got_im != exp_im))
            assert bad.size == 0, (
                f"tick {self.ticks} (word of tick {index}): m_eq_{name} position {bad[0]} is "
                f"{got_re[bad[0]]}{got_im[bad[0]]:+d}j, expected {exp_re[bad[0]]}{exp_im[bad[0]]:+d}j"
            )
            for part in (exp_re, exp_im):
                if np.any(part == 511):
                    self.saturated.add(511)
                if np.any(part == -512):
                    self.saturated.add(-512)
        self.compared += 1

    async def cycle(self, rst=0, tick=0, valid=0, first=0, x=None, y=None, taps=None):
        """Sample this cycle's outputs, then drive the inputs taken at the next edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        now = self.sample()
        self.check_hold(now)
        if tick and not rst:
            self.check_tick(now)
        self.previous = now
        self.previous_tick = bool(tick and not rst)
        self.previous_rst = bool(rst)

        if taps is not None:
            self.taps = taps
            self.tap_word = mimo.pack_taps(*taps)
        dut.s_tap.value = self.tap_word
        dut.rst.value = rst
        dut.tick.value = tick
        if rst:
            self.model.reset()
            self.expected = []
            self.ticks = 0
            self.tick_taps = None
            self.epoch = 0
            return
        if not tick:
            return
        x = x if x is not None else (np.zeros(P, dtype=np.int64),) * 2
        y = y if y is not None else (np.zeros(P, dtype=np.int64),) * 2
        dut.s_cd_valid.value = valid
        dut.s_cd_first.value = first
        dut.s_cd_epoch.value = self.epoch
        dut.s_cd_x.value = fixed.pack_complex(x[0], x[1], CD_W)
        dut.s_cd_y.value = fixed.pack_complex(y[0], y[1], CD_W)
        if self.tick_taps is None:
            out_x, out_y = self.model.step(valid, x, y, self.taps)
            out_x = out_y = None
        else:
            out_x, out_y = self.model.step(valid, x, y, self.tick_taps)
        if valid:
            self.inputs["x"].append(x)
            self.inputs["y"].append(y)
        self.expected.append((valid, first, self.epoch, out_x, out_y))
        self.tick_taps = (self.taps[0].copy(), self.taps[1].copy())
        self.ticks += 1

    async def traffic(self, words, density=0.6, tap_kinds=("small",), tap_change=0.3,
                      sample_kind="random", invalid=0.1, first_rate=0.1):
        sent = 0
        while sent < words:
            taps = None
            if self.rng.random() < tap_change:
                taps = random_taps(self.rng, tap_kinds[int(self.rng.integers(len(tap_kinds)))])
            if self.gaps.random() >= density:
                await self.cycle(taps=taps)
                continue
            valid = int(self.rng.random() >= invalid)
            first = int(self.rng.random() < first_rate)
            if first and self.rng.random() < 0.5:
                self.epoch = (self.epoch + 1) % 4
            x = random_samples(self.rng, sample_kind)
            y = random_samples(self.rng, sample_kind)
            await self.cycle(tick=1, valid=valid, first=first, x=x, y=y, taps=taps)
            sent += 1

    async def flush(self):
        for _ in range(mimo.LATENCY + 1):
            await self.cycle(tick=1)
        for _ in range(3):
            await self.cycle()


@cocotb.test()
async def center_spike(dut):
    """Unit taps on XX and YY pass input sample 2k - 7 to output k, seen in the model and the RTL."""
    bench = MimoBench(dut, SEED)
    await bench.start()
    await bench.cycle(taps=spike_taps())
    await bench.traffic(40, density=0.7, tap_change=0.0, invalid=0.0)
    await bench.flush()
    x = np.concatenate([re + 1j * im for re, im in bench.inputs["x"]])
    y = np.concatenate([re + 1j * im for re, im in bench.inputs["y"]])
    got = [e[3] for e in bench.expected if e[0]]
    model_x = np.concatenate([re + 1j * im for re, im in got[1:]])
    padded = np.concatenate([np.zeros(7, dtype=complex), x])
    assert np.array_equal(model_x, padded[2 * SYMS: len(x) + 7: 2][: len(model_x)]), "model is not a delay of 7"
    taps = spike_taps()
    direct_x, direct_y = mimo.direct(x, y, taps, P)
    assert np.array_equal(model_x, direct_x[SYMS:]), "model differs from the direct convolution"
    assert bench.compared >= 30, f"only {bench.compared} words compared"


@cocotb.test()
async def random_taps_and_gaps(dut):
    """Random words, gaps, invalid words and epochs, with taps changed between and during gaps."""
    bench = MimoBench(dut, SEED + 10)
    await bench.start()
    await bench.traffic(300, density=0.6, tap_kinds=("small", "full", "half", "spike"), tap_change=0.35)
    await bench.traffic(60, density=1.0, tap_kinds=("small", "full"), tap_change=0.5)
    await bench.flush()
    assert bench.compared >= 300, f"only {bench.compared} words compared"

    x = np.concatenate([re + 1j * im for re, im in bench.inputs["x"]])
    y = np.concatenate([re + 1j * im for re, im in bench.inputs["y"]])
    assert len(x) == P * sum(1 for e in bench.expected if e[0])


@cocotb.test()
async def saturation(dut):
    """Full-scale inputs and taps drive every output to both clamp limits."""
    bench = MimoBench(dut, SEED + 20)
    await bench.start()
    await bench.traffic(120, density=0.8, tap_kinds=("extreme", "full"), tap_change=0.3,
                        sample_kind="full_scale")
    await bench.traffic(40, density=0.8, tap_kinds=("extreme", "full", "small"), tap_change=0.3)
    await bench.flush()
    assert bench.saturated == {511, -512}, f"clamp limits reached: {sorted(bench.saturated)}"
    assert bench.compared >= 125


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with words in flight clears valid and history, and a tick in the first cycle after it is taken."""
    bench = MimoBench(dut, SEED + 30)
    await bench.start()
    for length in (3, 1, 5, 2):
        await bench.traffic(int(bench.rng.integers(8, 30)), density=0.7, tap_kinds=("small", "full"))
        for _ in range(length):
            await bench.cycle(rst=1)
        # the word of tick 0 has unknown taps, so an invalid one there lets the next word show the zero history
        await bench.traffic(1, density=1.0, invalid=0.0 if length % 2 else 1.0)
        await bench.traffic(30, density=0.7, tap_kinds=("small", "full"))
    await bench.flush()
    assert bench.compared >= 60
