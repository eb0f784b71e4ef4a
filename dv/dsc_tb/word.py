"""Cycle loop shared by the benches of units on the symbol bus (one word per polarization and tick)."""

import random

import numpy as np
from cocotb.triggers import FallingEdge

from dsc_model import fixed
from dsc_tb.env import start_clock


class WordBench:
    """Drives a unit's s_<bus>_* word inputs and committed words, and checks its outputs every cycle.

    A subclass names the input bus and the committed words, reads its outputs
    in sample(), checks them in check(now, tick), where tick says the cycle
    before was a tick out of reset, resets its model in reset_model(), records
    the model's answer to each word in expect() and sets its latency in ticks.
    """

    BUS = "s_eq"
    CONFIG = ()
    EXTRA = ()

    def __init__(self, dut, seed, cfg, syms, eq_w):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.gaps = random.Random(seed)
        self.cfg = cfg
        self.syms = syms
        self.eq_w = eq_w
        self.ticks = 0
        self.epoch = 0
        self.previous = None
        self.previous_tick = False
        self.previous_rst = True
        self.compared = 0
        self.latency = 0

    def port(self, name):
        return getattr(self.dut, f"{self.BUS}_{name}")

    def drive_cfg(self):
        for name, value in zip(self.CONFIG, self.cfg):
            getattr(self.dut, name).value = int(value) & 0xFFFF_FFFF

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.tick.value = 0
        for name in ("valid", "first", "epoch", "x", "y") + self.EXTRA:
            self.port(name).value = 0
        self.drive_cfg()
        start_clock(dut.clk)
        for _ in range(4):
            await self.cycle(rst=1)

    async def cycle(self, rst=0, tick=0, valid=0, first=0, x=None, y=None, cfg=None, **extra):
        """Sample and check this cycle's outputs, then drive the inputs taken at the next edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        now = self.sample()
        self.check(now, bool(tick and not rst))
        self.previous = now
        self.previous_tick = bool(tick and not rst)
        self.previous_rst = bool(rst)

        if cfg is not None:
            self.cfg = cfg
        self.drive_cfg()
        dut.rst.value = rst
        dut.tick.value = tick
        if rst:
            self.reset_model()
            self.ticks = 0
            self.epoch = 0
            return
        if not tick:
            return
        zero = np.zeros(self.syms, dtype=np.int64)
        x = x if x is not None else (zero, zero)
        y = y if y is not None else (zero, zero)
        self.port("valid").value = valid
        self.port("first").value = first
        self.port("epoch").value = self.epoch
        self.port("x").value = fixed.pack_complex(x[0], x[1], self.eq_w)
        self.port("y").value = fixed.pack_complex(y[0], y[1], self.eq_w)
        for name, value in extra.items():
            self.port(name).value = value
        self.expect(valid, first, x, y, **extra)
        self.ticks += 1

    async def flush(self):
        """Ticks without words until the last word is out, then three idle cycles."""
        for _ in range(self.latency + 1):
            await self.cycle(tick=1)
        for _ in range(3):
            await self.cycle()

    def assert_symbols(self, where, port, word, expected):
        """Every symbol of a packed output word against the model's (re, im)."""
        got_re, got_im = fixed.unpack_complex(word, self.syms, self.eq_w)
        exp_re, exp_im = expected
        bad = np.flatnonzero((got_re != exp_re) | (got_im != exp_im))
        assert bad.size == 0, (
            f"{where}: {port} position {bad[0]} is {got_re[bad[0]]}{got_im[bad[0]]:+d}j, "
            f"expected {exp_re[bad[0]]}{exp_im[bad[0]]:+d}j"
        )
