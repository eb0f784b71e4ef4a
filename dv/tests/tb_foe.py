import os

import cocotb
import numpy as np

from dsc_model import fixed, foe
from dsc_tb.env import value_of
from dsc_tb.word import WordBench

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
EQ_W = foe.EQ_W


def ctrl_word(track, preload, avg, smooth=0):
    return track | (preload << 1) | (avg << 8) | (smooth << 12)


class FoeBench(WordBench):
    BUS = "s_eq"
    CONFIG = ("cfg_foe_ctrl", "cfg_foe_nco")

    def __init__(self, dut, seed, ctrl, nco):
        super().__init__(dut, seed, (ctrl, nco), SYMS, EQ_W)
        self.model = foe.FoeModel(P)
        self.latency = foe.LATENCY
        self.expected = []
        self.status = []
        self.symbol = 0
        self.offset = 0

    def sample(self):
        dut = self.dut
        return (
            value_of(dut.m_foe_valid),
            value_of(dut.m_foe_first),
            value_of(dut.m_foe_epoch),
            value_of(dut.m_foe_x),
            value_of(dut.m_foe_y),
            value_of(dut.m_foe_nco),
            value_of(dut.m_foe_freq),
            value_of(dut.stat_foe),
        )

    def check(self, now, tick):
        if self.previous is not None:
            if self.previous_rst:
                assert now[0] == 0, "m_foe_valid set in the cycle after a reset cycle"
            elif not self.previous_tick:
                assert now == self.previous, "m_foe_* or stat_foe changed in a cycle without a tick"
        if not tick:
            return
        estimate, freq = self.status[-1]
        got_estimate = now[7] & 0xFFFF_FFFF
        got_freq = now[7] >> 32
        assert got_estimate == estimate, (
            f"tick {self.ticks}: FOE_ESTIMATE {got_estimate:#x}, expected {estimate:#x}"
        )
        assert got_freq == freq, f"tick {self.ticks}: FOE_FREQ {got_freq:#x}, expected {freq:#x}"
        index = self.ticks - foe.LATENCY
        if index < 0:
            assert now[0] == 0, f"m_foe_valid set on tick {self.ticks} after reset"
            return
        valid, first, epoch, result = self.expected[index]
        assert now[0] == valid, f"tick {self.ticks}: m_foe_valid {now[0]}, expected {valid}"
        if not valid:
            return
        x_out, y_out, phase, frequency = result
        where = f"tick {self.ticks} (word of tick {index})"
        assert now[1:3] == (first, epoch), f"tick {self.ticks}: first, epoch {now[1:3]}, expected {(first, epoch)}"
        assert now[5] == phase, f"{where}: m_foe_nco {now[5]}, expected {phase}"
        assert now[6] == fixed.wrap_u(frequency, 20), f"{where}: m_foe_freq {now[6]}, expected {frequency}"
        self.assert_symbols(where, "m_foe_x", now[3], x_out)
        self.assert_symbols(where, "m_foe_y", now[4], y_out)
        self.compared += 1

    def reset_model(self):
        self.model.reset(*self.cfg)
        self.expected = []
        self.status = [self.model.status()]

    def expect(self, valid, first, x, y):
        result = self.model.step(valid, first, self.epoch, x, y, *self.cfg)
        self.expected.append((valid, first, self.epoch, result))
        self.status.append(self.model.status())

    def symbols(self, kind):
        if kind == "offset":
            n = self.symbol + np.arange(SYMS)
            phase = 2 * np.pi * self.offset * n / 2 ** 20 + np.pi / 2 * self.rng.integers(0, 4, SYMS) + np.pi / 4
            z = 220 * np.exp(1j * phase) + self.rng.normal(0, 4, SYMS) + 1j * self.rng.normal(0, 4, SYMS)
            return np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64)
        return self.rng.integers(-512, 512, SYMS), self.rng.integers(-512, 512, SYMS)

    async def traffic(self, words, density=0.6, kind="random", invalid=0.08, loads=0.0, load_cfg=None):
        sent = 0
        while sent < words:
            if self.gaps.random() >= density:
                await self.cycle()
                continue
            valid = int(self.rng.random() >= invalid)
            first = int(valid and self.ticks % 10 == 0)
            cfg = None
            if first and self.rng.random() < loads:
                self.epoch = (self.epoch + 1) % 4
                cfg = load_cfg()
            x = self.symbols(kind)
            y = self.symbols(kind) if kind != "offset" else x
            if valid:
                self.symbol += SYMS
            await self.cycle(tick=1, valid=valid, first=first, x=x, y=y, cfg=cfg)
            sent += 1


@cocotb.test()
async def nco_rotation(dut):
    """Counter-rotation at preloaded frequencies, loads at new epochs, estimates to FOE_ESTIMATE only."""
    bench = FoeBench(dut, SEED, ctrl_word(0, 1, 2), 23456)

    def load_cfg():
        # bits outside the fields must be ignored
        ctrl = ctrl_word(0, int(bench.rng.integers(0, 2)), int(bench.rng.integers(0, 4)))
        nco = int(bench.rng.integers(0, 1 << 20))
        if bench.rng.random() < 0.3:
            ctrl |= int(bench.rng.integers(0, 1 << 20)) << 12 | int(bench.rng.integers(0, 64)) << 2
            nco |= int(bench.rng.integers(0, 1 << 12)) << 20
        return ctrl, nco

    await bench.start()
    await bench.traffic(250, loads=0.6, load_cfg=load_cfg)
    await bench.flush()
    assert bench.compared >= 200
    assert bench.model.estimates >= 10, f"only {bench.model.estimates} estimates"


@cocotb.test()
async def tracking(dut):
    """With TRACK set the estimate drives F, and F settles on the applied offset."""
    bench = FoeBench(dut, SEED + 10, ctrl_word(1, 0, 3), 0)
    bench.offset = 41000
    await bench.start()
    await bench.traffic(200, density=0.7, kind="offset", invalid=0.0)
    await bench.flush()
    assert bench.model.estimates >= 20
    error = abs(bench.model.freq - bench.offset)
    # the last estimate alone drives F, so allow about four standard deviations of one window
    assert error < 4000, f"F = {bench.model.freq}, applied offset {bench.offset}"


@cocotb.test()
async def smoothed_tracking(dut):
    """With SMOOTH set, F moves by the rounded fraction of its distance to each estimate, in both directions."""
    bench = FoeBench(dut, SEED + 70, ctrl_word(1, 1, 1, 2), 30000)
    bench.offset = -20000
    await bench.start()
    await bench.traffic(200, density=0.8, kind="offset", invalid=0.0)
    assert bench.model.estimates >= 80
    error = abs(bench.model.freq - bench.offset)
    assert error < 4000, f"F = {bench.model.freq}, applied offset {bench.offset}"

    # every shift loaded in traffic, the window short so estimates meet the loads
    order = [int(k) for k in bench.rng.permutation(16)] * 4
    shifts = []

    def load_cfg():
        shifts.append(order[len(shifts)])
        return ctrl_word(1, int(bench.rng.random() < 0.2), int(bench.rng.integers(0, 2)), shifts[-1]), 40000

    bench.offset = 35000
    await bench.traffic(400, density=0.8, kind="offset", invalid=0.05, loads=0.8, load_cfg=load_cfg)
    await bench.flush()
    assert bench.compared >= 500
    assert len(set(shifts)) == 16, f"shifts loaded: {sorted(set(shifts))}"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in traffic clears the NCO, the window and the previous symbols."""
    bench = FoeBench(dut, SEED + 20, ctrl_word(1, 1, 1), -7777)
    await bench.start()
    for length in (2, 4):
        await bench.traffic(40, density=0.7)
        for _ in range(length):
            await bench.cycle(rst=1, cfg=(ctrl_word(1, 1, int(bench.rng.integers(0, 3))), int(bench.rng.integers(-9999, 9999))))
        await bench.traffic(1, density=1.0, invalid=0.0)
        await bench.traffic(40, density=0.7)
    await bench.flush()
    assert bench.compared >= 100


@cocotb.test()
async def track_with_loads(dut):
    """Short windows keep estimates in flight while loads with PRELOAD change TRACK and F."""
    bench = FoeBench(dut, SEED + 30, ctrl_word(1, 1, 0), 3000)
    bench.offset = 9000

    def load_cfg():
        return ctrl_word(int(bench.rng.random() < 0.75), 1, int(bench.rng.integers(0, 3))), int(
            bench.rng.integers(-30000, 30000)
        )

    await bench.start()
    await bench.traffic(300, density=0.8, kind="offset", invalid=0.05, loads=0.7, load_cfg=load_cfg)
    await bench.flush()
    assert bench.compared >= 250
    assert bench.model.estimates >= 60
    assert bench.model.met >= 3, f"only {bench.model.met} loads met an estimate"


@cocotb.test()
async def load_meets_estimate(dut):
    """Loads with PRELOAD clear meet estimates on their way to F, which must still be written."""
    bench = FoeBench(dut, SEED + 40, ctrl_word(1, 0, 0), 0)
    bench.offset = 9000

    def load_cfg():
        return ctrl_word(1, 0, int(bench.rng.integers(0, 2))), 0

    await bench.start()
    await bench.traffic(300, density=0.8, kind="offset", invalid=0.05, loads=0.7, load_cfg=load_cfg)
    await bench.flush()
    assert bench.model.met >= 3, f"only {bench.model.met} loads met an estimate"


@cocotb.test()
async def track_set_on_untracked_window(dut):
    """Loads set TRACK while estimates of windows taken with TRACK clear are on their way to F, and clear it again."""
    bench = FoeBench(dut, SEED + 70, ctrl_word(0, 0, 0), 0)
    bench.offset = 9000
    caught = []

    def load_cfg():
        track = 1 - bench.model.fields.track
        if track:
            caught.append(sum(1 for *_, window_track in bench.model.pending if not window_track))
        return ctrl_word(track, 0, int(bench.rng.integers(0, 2)), int(bench.rng.integers(0, 3))), 0

    await bench.start()
    await bench.traffic(400, density=0.8, kind="offset", invalid=0.05, loads=0.5, load_cfg=load_cfg)
    await bench.flush()
    assert bench.compared >= 300
    assert sum(1 for pending in caught if pending) >= 5, f"untracked estimates in flight at the loads that set TRACK: {caught}"
    assert bench.model.freq != 0, "no tracked window moved F"


@cocotb.test()
async def capture_edge(dut):
    """Offsets of -3 GHz and +3 GHz at 32 Gbaud are estimated and tracked."""
    bench = FoeBench(dut, SEED + 50, ctrl_word(1, 0, 3), 0)
    await bench.start()
    for offset in (-98304, 98304):
        for _ in range(3):
            await bench.cycle(rst=1)
        bench.offset = offset
        await bench.traffic(120, density=0.7, kind="offset", invalid=0.0)
        await bench.flush()
        assert bench.model.estimates >= 10
        error = abs(bench.model.freq - offset)
        assert error < 4000, f"F = {bench.model.freq}, applied offset {offset}"


@cocotb.test()
async def longest_window(dut):
    """AVG above 12 counts as 12, so the first estimate follows 4096 valid words."""
    bench = FoeBench(dut, SEED + 60, ctrl_word(0, 0, 15), 1234)
    bench.offset = 5000
    await bench.start()
    await bench.traffic(4095, density=0.9, kind="offset", invalid=0.0)
    assert bench.model.estimates == 0
    await bench.traffic(30, density=0.9, kind="offset", invalid=0.0)
    await bench.flush()
    assert bench.model.estimates == 1
    assert bench.model.estimated == 1
