import math
import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from dsc_model import fixed
from dsc_tb.env import value_of
from dsc_tb.unit import hold_reset, start_unit

SEED = int(os.environ.get("DSC_SEED", "1"))
TONE_W = 32
CTRL = 0x0005_A601
LOCK = (4 << 16) | 4096


def matrix_word(turns, radius=1 << 20):
    """Tone matrix with C_xx = C_yy = r e^{j 2 pi turns}, so det has twice the angle."""
    re = int(round(radius * math.cos(2 * math.pi * turns)))
    im = int(round(radius * math.sin(2 * math.pi * turns)))
    return fixed.pack([re, im, 0, 0, 0, 0, re, im], TONE_W)


class TimingBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.turns = 0.0
        self.hold = 0
        self.ticks = 0
        self.steps = []
        self.events = 0
        self.previous_tick = 0
        self.previous_hold = 0
        self.previous_rst = 1

    async def start(self):
        idle = {"tick": 0, "s_tone_valid": 0, "s_tone_epoch": 0, "s_tone_wide": 0, "s_hold": 0}
        await start_unit(self.dut, {**idle, "cfg_timing_ctrl": CTRL, "cfg_timing_lock": LOCK}, 4)

    def check_cycle(self):
        dut = self.dut
        valid = value_of(dut.m_clk_step_valid)
        if valid:
            assert self.previous_tick, "step without a tick in the cycle before"
            assert not self.previous_hold, "step while the loop is held"
            assert not self.previous_rst, "step in reset"
            self.steps.append(value_of(dut.m_clk_step_dir))
        self.events += value_of(dut.evt_timing_lock)

    async def run(self, blocks, density=0.7):
        dut = self.dut
        sent = 0
        while sent < blocks:
            await FallingEdge(dut.clk)
            self.check_cycle()
            tick = self.rng.random() < density
            dut.tick.value = int(tick)
            dut.s_hold.value = self.hold
            valid = tick and self.ticks % 10 == 9
            dut.s_tone_valid.value = int(valid)
            if valid:
                dut.s_tone_wide.value = matrix_word(self.turns)
                sent += 1
            self.ticks += int(tick)
            self.previous_tick = int(tick)
            self.previous_hold = self.hold
            self.previous_rst = 0
        for _ in range(30):
            await FallingEdge(dut.clk)
            self.check_cycle()
            dut.tick.value = 1
            dut.s_tone_valid.value = 0
            dut.s_hold.value = self.hold
            self.ticks += 1
            self.previous_tick = 1
            self.previous_hold = self.hold


@cocotb.test()
async def steps_follow_phase(dut):
    """A positive phase advances, a negative one delays, a hold stops every step."""
    bench = TimingBench(dut, SEED)
    await bench.start()

    bench.turns = 0.05
    await bench.run(40)
    assert bench.steps, "no step for a phase error of a tenth of a turn"
    assert all(bench.steps), "a delay for a positive phase error"
    advances = len(bench.steps)
    status = value_of(dut.stat_timing)
    assert (status >> 64) & 0xFFFF == advances % 65536, "advance count differs from the steps seen"

    bench.hold = 1
    bench.steps = []
    await bench.run(20)
    assert not bench.steps
    assert value_of(dut.stat_timing) & 0x3 == 0x2, "hold bit clear or lock set while held"

    bench.hold = 0
    bench.turns = -0.2
    await bench.run(120)
    assert 0 in bench.steps, "no delay for a negative phase error"


@cocotb.test()
async def lock_declared(dut):
    """A small phase error for COUNT blocks declares lock with one event."""
    bench = TimingBench(dut, SEED + 1)
    await bench.start()
    bench.turns = 0.001
    await bench.run(8)
    assert value_of(dut.m_lock) == 1
    assert bench.events == 1
    assert value_of(dut.stat_timing) & 1 == 1

    bench.turns = 0.2
    await bench.run(8)
    assert value_of(dut.m_lock) == 0
    assert bench.events == 1


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic issues no step and clears the counts."""
    bench = TimingBench(dut, SEED + 2)
    await bench.start()
    bench.turns = 0.1
    await bench.run(30)
    assert bench.steps
    await FallingEdge(dut.clk)
    bench.check_cycle()
    bench.previous_tick = 1
    bench.previous_rst = 1

    def in_reset():
        bench.check_cycle()
        bench.previous_rst = 1

    await hold_reset(dut, {"tick": 1}, 3, in_reset)
    await FallingEdge(dut.clk)
    bench.check_cycle()
    assert value_of(dut.stat_timing) == 0
    assert value_of(dut.m_clk_step_valid) == 0
