import os

import cocotb
import numpy as np

from dsc_model import demap, fixed
from dsc_tb.env import value_of
from dsc_tb.word import WordBench

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
EQ_W = demap.EQ_W


def random_symbols(rng, kind, level):
    if kind == "qpsk":
        amplitude = int(rng.integers(60, 300))
        re = rng.choice([-1, 1], SYMS) * amplitude + rng.integers(-60, 61, SYMS)
        im = rng.choice([-1, 1], SYMS) * amplitude + rng.integers(-60, 61, SYMS)
    elif kind == "qam16":
        levels = np.array([-3, -1, 1, 3]) * max(level, 1)
        re = rng.choice(levels, SYMS) + rng.integers(-40, 41, SYMS)
        im = rng.choice(levels, SYMS) + rng.integers(-40, 41, SYMS)
    elif kind == "edge":
        pick = np.array([-512, 511, 2 * level, -2 * level, 2 * level + 1, -2 * level - 1, 0, -1])
        re = rng.choice(pick, SYMS)
        im = rng.choice(pick, SYMS)
    elif kind == "small":
        re = rng.integers(-48, 49, SYMS)
        im = rng.integers(-48, 49, SYMS)
    else:
        re = rng.integers(-512, 512, SYMS)
        im = rng.integers(-512, 512, SYMS)
    return np.clip(re, -512, 511).astype(np.int64), np.clip(im, -512, 511).astype(np.int64)


class DemapBench(WordBench):
    BUS = "s_cpr"
    CONFIG = ("cfg_demap_ctrl", "cfg_demap_scale", "cfg_demap_level")

    def __init__(self, dut, seed):
        super().__init__(dut, seed, (demap.CTRL_RESET, demap.SCALE_RESET, demap.LEVEL_RESET), SYMS, EQ_W)
        self.model = demap.DemapModel(P)
        self.latency = demap.LATENCY
        self.expected = []
        self.modes = set()
        self.limits = set()

    def sample(self):
        dut = self.dut
        return {
            "llr_valid": value_of(dut.m_llr_valid),
            "mode": value_of(dut.m_llr_mode),
            "data": value_of(dut.m_llr_data),
            "side": (value_of(dut.m_demap_valid), value_of(dut.m_demap_first), value_of(dut.m_demap_epoch)),
        }

    def word(self, index):
        return self.expected[index] if index >= 0 else (0, 0, 0, None)

    def check(self, now, tick):
        self.check_llrs(now)
        if tick:
            self.check_side(now)

    def check_llrs(self, now):
        previous = self.previous
        if previous is None:
            return
        if self.previous_rst:
            assert now["llr_valid"] == 0, "m_llr_valid set in the cycle after a reset cycle"
            assert now["side"][0] == 0, "m_demap_valid set in the cycle after a reset cycle"
            return
        if not self.previous_tick:
            assert now["llr_valid"] == 0, "m_llr_valid set in a cycle that does not follow a tick"
            assert now["side"] == previous["side"], "m_demap_* changed in a cycle without a tick"
        else:
            # the tick just taken was tick self.ticks - 1
            valid, first, epoch, result = self.word(self.ticks - 1 - (demap.LATENCY - 1))
            assert now["llr_valid"] == valid, (
                f"tick {self.ticks - 1}: m_llr_valid {now['llr_valid']} in the next cycle, expected {valid}"
            )
            if valid:
                mode, llrs = result
                assert now["mode"] == mode, f"tick {self.ticks - 1}: m_llr_mode {now['mode']}, expected {mode}"
                got = demap.unpack_llrs(now["data"], P)
                bad = np.argwhere(got != llrs)
                assert bad.size == 0, (
                    f"tick {self.ticks - 1}: symbol {bad[0][0]} LLR {bad[0][1]} is {got[tuple(bad[0])]}, "
                    f"expected {llrs[tuple(bad[0])]} (mode {mode}, row got {list(got[bad[0][0]])}, "
                    f"expected {list(llrs[bad[0][0]])})"
                )
                self.compared += 1
                self.modes.add(mode)
                self.limits.update(int(v) for v in np.unique(llrs) if abs(v) == demap.LLR_MAX)
        if not now["llr_valid"]:
            assert now["mode"] == previous["mode"], "m_llr_mode changed without m_llr_valid"
            assert now["data"] == previous["data"], "m_llr_data changed without m_llr_valid"

    def check_side(self, now):
        valid, first, epoch, _ = self.word(self.ticks - demap.LATENCY)
        assert now["side"][0] == valid, f"tick {self.ticks}: m_demap_valid {now['side'][0]}, expected {valid}"
        if valid:
            assert now["side"][1:] == (first, epoch), (
                f"tick {self.ticks}: m_demap_first, m_demap_epoch {now['side'][1:]}, expected {(first, epoch)}"
            )

    def reset_model(self):
        self.model.reset(*self.cfg)
        self.expected = []

    def expect(self, valid, first, x, y):
        result = self.model.step(valid, first, self.epoch, x, y, *self.cfg)
        self.expected.append((valid, first, self.epoch, result))

    def random_cfg(self, formats=(0, 1), diff=(0, 1), big_scale=False):
        fmt = int(self.rng.choice(formats))
        ctrl = fmt | (int(self.rng.choice(diff)) << 1) | (int(self.rng.integers(0, 4)) << 2 if self.rng.random() < 0.2 else 0)
        top = 4096 if big_scale else 1500
        scale = int(self.rng.integers(0, top)) | (int(self.rng.integers(0, top)) << 16)
        level = int(self.rng.integers(20, 200))
        # bits outside the fields must be ignored
        if self.rng.random() < 0.3:
            scale |= int(self.rng.integers(0, 16)) << 12 | int(self.rng.integers(0, 16)) << 28
            level |= int(self.rng.integers(0, 1 << 23)) << 9
        return ctrl, scale, level

    async def traffic(self, words, density=0.6, formats=(0, 1), diff=(0, 1), kinds=("qpsk", "qam16", "full", "edge", "small"),
                      new_epoch=0.4, noise_cfg=0.05, invalid=0.08, big_scale=False):
        """Blocks of ten words; a block's first word may bring a new epoch with new fields.

        With probability noise_cfg per cycle the committed words change without a new
        epoch, which the unit must ignore.
        """
        sent = 0
        while sent < words:
            if self.gaps.random() >= density:
                cfg = None
                if self.rng.random() < noise_cfg:
                    cfg = self.random_cfg(formats, diff, big_scale)
                await self.cycle(cfg=cfg)
                continue
            valid = int(self.rng.random() >= invalid)
            first = int(valid and self.ticks % 10 == 0)
            cfg = None
            if first and self.rng.random() < new_epoch:
                self.epoch = (self.epoch + int(self.rng.integers(1, 4))) % 4
                cfg = self.random_cfg(formats, diff, big_scale)
            elif self.rng.random() < noise_cfg:
                cfg = self.random_cfg(formats, diff, big_scale)
            if cfg is not None:
                self.cfg = cfg
            level = fixed.field(self.cfg[2], 0, 9)
            kind = kinds[int(self.rng.integers(len(kinds)))]
            x = random_symbols(self.rng, kind, level)
            y = random_symbols(self.rng, kind, level)
            await self.cycle(tick=1, valid=valid, first=first, x=x, y=y)
            sent += 1


@cocotb.test()
async def qpsk_llrs(dut):
    """QPSK without differential decoding, scales changed at new epochs, random gaps."""
    bench = DemapBench(dut, SEED)
    await bench.start()
    await bench.traffic(200, formats=(0,), diff=(0,))
    await bench.flush()
    assert bench.compared >= 150 and bench.modes == {0}


@cocotb.test()
async def qam16_llrs(dut):
    """16QAM sign and amplitude metrics around the 2d boundaries and at full scale."""
    bench = DemapBench(dut, SEED + 10)
    await bench.start()
    await bench.traffic(200, formats=(1,), kinds=("qam16", "edge", "full"), new_epoch=0.6)
    await bench.flush()
    assert bench.compared >= 150 and 1 in bench.modes


@cocotb.test()
async def differential_qpsk(dut):
    """Differential decoding across positions and words, history zero after a reset."""
    bench = DemapBench(dut, SEED + 20)
    await bench.start()
    await bench.traffic(120, formats=(0,), diff=(1,), kinds=("qpsk", "full", "small"), big_scale=True)
    for _ in range(2):
        await bench.cycle(rst=1, cfg=(2, 0x0200_0300, 0x40))
    await bench.cycle(tick=1, valid=1, x=random_symbols(bench.rng, "qpsk", 64), y=random_symbols(bench.rng, "qpsk", 64))
    await bench.traffic(120, formats=(0,), diff=(1,), kinds=("qpsk", "full", "small"), big_scale=True)
    await bench.flush()
    assert bench.compared >= 200


@cocotb.test()
async def mode_switch(dut):
    """Format and DIFF change at the first word of a block with a new epoch, never elsewhere."""
    bench = DemapBench(dut, SEED + 30)
    await bench.start()
    await bench.traffic(400, density=0.7, new_epoch=0.7, noise_cfg=0.15)
    await bench.flush()
    assert bench.modes == {0, 1}, f"modes seen {bench.modes}"


@cocotb.test()
async def port_rule_and_saturation(dut):
    """Back-to-back and gapped words, large scales reaching both LLR limits, a reset in traffic."""
    bench = DemapBench(dut, SEED + 40)
    await bench.start()
    await bench.traffic(80, density=1.0, big_scale=True)
    await bench.traffic(80, density=0.4, big_scale=True)
    for _ in range(3):
        await bench.cycle(rst=1)
    await bench.traffic(1, density=1.0, invalid=0.0)
    await bench.traffic(80, density=0.8, big_scale=True)
    await bench.flush()
    assert bench.limits == {-15, 15}, f"LLR limits reached {bench.limits}"
    assert bench.compared >= 180
