import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dsc_model import cpr
from dsc_tb.env import start_clock, value_of

SYMS = int(os.environ.get("DSC_SYMS", "64"))
SEED = int(os.environ.get("DSC_SEED", "1"))
EQ_W = cpr.EQ_W
GROUPS = SYMS // cpr.GROUP
THETA_W = 10
# ticks from a word on s_z to its estimates on m_theta: six to the line of
# running sums, one for the next word, one for the window sum, nine in the arctangent
LATENCY = 17


def pack(re, im):
    mask = (1 << EQ_W) - 1
    word = 0
    for k in range(SYMS):
        word |= (int(re[k]) & mask) << (2 * k * EQ_W)
        word |= (int(im[k]) & mask) << ((2 * k + 1) * EQ_W)
    return word


def unpack_theta(word):
    thetas = np.array([(word >> (g * THETA_W)) & ((1 << THETA_W) - 1) for g in range(GROUPS)], dtype=np.int64)
    return np.where(thetas >= 1 << (THETA_W - 1), thetas - (1 << THETA_W), thetas)


class Stream:
    """Symbols of the words: full-range, small and QPSK on a wandering carrier."""

    def __init__(self, rng):
        self.rng = rng
        self.phase = float(rng.uniform(0, 2 * np.pi))

    def word(self, kind):
        rng = self.rng
        limit = 1 << (EQ_W - 1)
        if kind == "random":
            return rng.integers(-limit, limit, SYMS), rng.integers(-limit, limit, SYMS)
        if kind == "small":
            return rng.integers(-6, 7, SYMS), rng.integers(-6, 7, SYMS)
        if kind == "edge":
            choices = np.array([-limit, -limit + 1, limit - 1, 0])
            return rng.choice(choices, SYMS), rng.choice(choices, SYMS)
        self.phase += float(rng.normal(0, 0.05))
        bits = rng.integers(0, 4, SYMS)
        angle = self.phase + np.pi / 4 + bits * np.pi / 2 + rng.normal(0, 0.15, SYMS)
        radius = 300 + rng.normal(0, 20, SYMS)
        re = np.clip(np.round(radius * np.cos(angle)), -limit, limit - 1).astype(np.int64)
        im = np.clip(np.round(radius * np.sin(angle)), -limit, limit - 1).astype(np.int64)
        return re, im


class VvBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.stream = Stream(self.rng)
        self.words = []
        self.resets = 0
        self.compared = 0

    def expected(self, index):
        """Model estimates of the groups of word ``index``, from the words either side of it."""
        centre = self.words[index]
        parts = []
        for neighbour in (index - 1, index, index + 1):
            word = self.words[neighbour] if neighbour >= 0 else None
            if word is None or not word["valid"] or word["resets"] != centre["resets"]:
                zero = np.zeros(GROUPS, dtype=np.int64)
                parts.append((zero, zero))
            else:
                parts.append(cpr.group_sums(word["re"], word["im"]))
        half = cpr.VV_HALVES[centre["code"]]
        kernel = np.ones(2 * half + 1, dtype=np.int64)
        sums = [np.convolve(np.concatenate([p[part] for p in parts]), kernel, mode="same")[GROUPS : 2 * GROUPS] for part in (0, 1)]
        return cpr.estimate(-sums[0], -sums[1])

    async def cycle(self, tick, rst=0, valid=0, kind="random", code=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        code = int(self.rng.integers(0, 4)) if code is None else code
        re, im = self.stream.word(kind)
        dut.rst.value = rst
        dut.tick.value = tick
        dut.s_valid.value = valid
        dut.s_window.value = code
        dut.s_z.value = pack(re, im)
        if rst:
            self.resets += 1
        if tick:
            # a word on the edge of a reset is dropped
            self.words.append({"valid": valid and not rst, "code": code, "re": re, "im": im, "resets": self.resets})
        await RisingEdge(dut.clk)
        await ReadOnly()
        if tick:
            self.check()

    def check(self):
        index = len(self.words) - 1 - LATENCY
        if index < 0:
            return
        word = self.words[index]
        if not word["valid"] or word["resets"] != self.words[-1]["resets"] or word["resets"] != self.resets:
            return
        seen = unpack_theta(value_of(self.dut.m_theta))
        expected = self.expected(index)
        assert np.array_equal(seen, expected), (
            f"word {index}, window code {word['code']}: groups "
            f"{np.flatnonzero(seen != expected).tolist()} give {seen.tolist()}, the model {expected.tolist()}"
        )
        self.compared += 1

    async def traffic(self, words, density, invalid, kind):
        sent = 0
        while sent < words:
            if self.rng.random() >= density:
                await self.cycle(0)
                continue
            await self.cycle(1, valid=int(self.rng.random() >= invalid), kind=kind)
            sent += 1

    async def flush(self):
        for _ in range(LATENCY + 1):
            await self.cycle(1, valid=0)


@cocotb.test()
async def window_sums(dut):
    """Every window code word by word on full-range, edge, small and QPSK words, with gaps, invalid words and resets in traffic."""
    bench = VvBench(dut, SEED)
    dut.rst.value = 1
    dut.tick.value = 0
    start_clock(dut.clk)
    for _ in range(3):
        await bench.cycle(0, rst=1)
    for kind in ("qpsk", "random", "edge", "small", "qpsk"):
        await bench.traffic(40, density=0.8, invalid=0.1, kind=kind)
        # one to three cycles of reset with words in flight
        for _ in range(int(bench.rng.integers(1, 4))):
            await bench.cycle(int(bench.rng.integers(0, 2)), rst=1, valid=1)
    await bench.traffic(40, density=1.0, invalid=0.0, kind="qpsk")
    await bench.flush()
    assert bench.compared >= 120, f"{bench.compared} words compared"
