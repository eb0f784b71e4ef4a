import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dsc_model import fixed
from dsc_model import timing as model
from dsc_tb.env import value_of
from dsc_tb.unit import hold_reset, saturated_parts, start_unit

SEED = int(os.environ.get("DSC_SEED", "1"))
TONE_W = 32

# a step decided for block b first applies to block b + 9
LOOP_BLOCKS = 9


def matrix_parts(rng, turns, radius, mixing=True, noise=0.0):
    """Wide matrix U·diag(r1 e^{jα}, r2 e^{jβ})·U^H with α + β = 2π·turns, as eight parts."""
    share = rng.uniform(0.0, 1.0)
    alpha = 2 * np.pi * turns * share
    beta = 2 * np.pi * turns * (1.0 - share)
    core = np.diag([radius * np.exp(1j * alpha), radius * rng.uniform(0.3, 1.0) * np.exp(1j * beta)])
    if mixing:
        z = rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2))
        unitary, _ = np.linalg.qr(z)
        core = unitary @ core @ unitary.conj().T
    core = core + noise * radius * (rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2)))
    return saturated_parts(core)


class TimingBench:
    """Drives a matrix every ten ticks and closes the loop through the steps the unit issues."""

    def __init__(self, dut, seed, density=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.density = density
        self.ctrl = model.CTRL_RESET | 1
        self.lock = model.LOCK_RESET
        self.model = model.TimingModel(self.ctrl, self.lock)
        self.ticks = 0
        self.blocks = 0
        self.epoch = 0
        self.hold = 0
        self.enable = 0
        self.phase = self.rng.uniform(-0.5, 0.5)
        self.drift = 0.0
        self.radius = 1 << 22
        self.noise = 0.0
        self.mixing = True
        self.steps = []
        self.previous_tick = 0
        self.previous_expected = None
        self.previous_status = None
        self.expected_step = 0
        self.expected_event = 0
        self.lock_blocks = []
        self.thetas = []

    async def start(self):
        idle = {"tick": 0, "s_tone_valid": 0, "s_tone_epoch": 0, "s_tone_wide": 0, "s_hold": 0, "s_enable": 0}
        await start_unit(self.dut, {**idle, "cfg_timing_ctrl": self.ctrl, "cfg_timing_lock": self.lock}, 6)

    def configure(self, ctrl, lock, new_epoch=True):
        self.ctrl = ctrl
        self.lock = lock
        self.dut.cfg_timing_ctrl.value = ctrl
        self.dut.cfg_timing_lock.value = lock
        if new_epoch:
            self.epoch = (self.epoch + 1) % 4

    def check_cycle(self):
        dut = self.dut
        step = value_of(dut.m_clk_step_valid)
        event = value_of(dut.evt_timing_lock)
        status = value_of(dut.stat_timing)
        where = f"after tick {self.ticks}"
        assert step == self.expected_step, f"step valid {step}, expected {self.expected_step} {where}"
        assert event == self.expected_event, f"lock event {event}, expected {self.expected_event} {where}"
        if self.previous_tick:
            expected = self.previous_expected
            assert value_of(dut.m_clk_step_dir) == expected["step_dir"], f"step direction {where}"
            assert value_of(dut.m_lock) == expected["lock"], f"lock {value_of(dut.m_lock)} {where}"
            words = [int(v) for v in fixed.unpack(status, 3, 32, signed=False)]
            assert words == expected["status"], f"status {[hex(w) for w in words]}, expected {[hex(w) for w in expected['status']]} {where}"
        elif self.previous_status is not None:
            assert status == self.previous_status, f"status changed without a tick {where}"
        self.previous_status = status
        self.expected_step = 0
        self.expected_event = 0

    def applied_steps(self, block):
        return sum(1 if direction else -1 for decided, direction in self.steps if decided + LOOP_BLOCKS <= block)

    async def tick(self, valid):
        dut = self.dut
        while self.rng.random() >= self.density:
            await FallingEdge(dut.clk)
            self.check_cycle()
            self.previous_tick = 0
            dut.tick.value = 0
            dut.s_tone_valid.value = 0
        await FallingEdge(dut.clk)
        self.check_cycle()
        parts = None
        if valid:
            # an advance delays the sampled signal, which lowers the determinant phase by 1/64 turn
            turns = self.phase + self.drift * self.blocks - self.applied_steps(self.blocks) / 64.0
            parts = matrix_parts(self.nrng, turns, self.radius, self.mixing, self.noise)
            dut.s_tone_wide.value = fixed.pack(parts, TONE_W)
            dut.s_tone_epoch.value = self.epoch
        dut.tick.value = 1
        dut.s_tone_valid.value = int(valid)
        dut.s_hold.value = self.hold
        dut.s_enable.value = self.enable
        expected = self.model.tick(valid, self.epoch, parts, self.hold, self.ctrl, self.lock, self.enable)
        self.ticks += 1
        self.previous_tick = 1
        self.previous_expected = expected
        self.expected_step = expected["step_valid"]
        self.expected_event = expected["event"]
        if expected["step_valid"]:
            self.steps.append((self.blocks, expected["step_dir"]))
        return expected

    async def run(self, blocks):
        for _ in range(blocks):
            for position in range(10):
                expected = await self.tick(position == 9)
            self.lock_blocks.append(expected["lock"])
            self.thetas.append(fixed.to_signed(expected["status"][0] >> 16, 16))
            self.blocks += 1

    async def reset(self, cycles):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_cycle()

        def quiet():
            assert value_of(dut.m_clk_step_valid) == 0, "step during reset"
            assert value_of(dut.evt_timing_lock) == 0, "lock event during reset"

        await hold_reset(dut, {"tick": 0, "s_tone_valid": 0}, cycles, quiet)
        self.model.reset(self.ctrl, self.lock)
        self.epoch = 0
        self.previous_tick = 0
        self.previous_status = None
        self.expected_step = 0
        self.expected_event = 0
        self.steps = []
        self.blocks = 0


@cocotb.test()
async def closed_loop_offsets(dut):
    """Every step, lock, event and status word equals the model at +20 ppm, then -20 ppm."""
    bench = TimingBench(dut, SEED)
    await bench.start()
    # 20 ppm moves the sampling instant by 20e-6 of the 800 symbols of a full-size block
    bench.drift = 2 * 20e-6 * 800
    bench.noise = 0.02
    await bench.run(250)
    assert any(bench.lock_blocks[-50:]), "no lock in the last 50 blocks at +20 ppm"
    assert sum(1 for b, d in bench.steps if d == 1) > 0
    await bench.reset(6)
    bench.drift = -2 * 20e-6 * 800
    bench.phase = bench.rng.uniform(-0.5, 0.5)
    await bench.run(250)
    assert any(bench.lock_blocks[-50:]), "no lock in the last 50 blocks at -20 ppm"
    assert sum(1 for b, d in bench.steps if d == 0) > 0


@cocotb.test()
async def hold_enable_and_fields(dut):
    """Holds, a cleared ENABLE and new gains and lock fields follow the model through their epochs."""
    bench = TimingBench(dut, SEED + 1)
    await bench.start()
    bench.drift = 0.03
    await bench.run(30)
    for _ in range(10):
        bench.hold = int(bench.rng.random() < 0.4)
        bench.enable = int(bench.rng.random() < 0.5)
        if bench.rng.random() < 0.6:
            ctrl = (
                int(bench.rng.random() < 0.8)
                | (bench.rng.randrange(16) << 8)
                | (bench.rng.randrange(16) << 12)
                | (bench.rng.randrange(16) << 16)
            )
            lock = bench.rng.randrange(1 << 16) | (bench.rng.choice([0, 1, 3, 20]) << 16)
            bench.configure(ctrl, lock, new_epoch=bench.rng.random() < 0.8)
        bench.drift = bench.rng.uniform(-0.2, 0.2)
        await bench.run(bench.rng.randrange(5, 25))
    bench.hold = 0
    bench.enable = 1
    bench.configure(model.CTRL_RESET, model.LOCK_RESET)
    await bench.run(20)
    bench.enable = 0
    await bench.run(10)


@cocotb.test()
async def extreme_matrices(dut):
    """Full-scale, tiny and zero matrices pass the scaling and the saturating sums as in the model."""
    bench = TimingBench(dut, SEED + 2)
    await bench.start()
    bench.configure(0x0000_0001 | (1 << 8) | (0 << 12) | (0 << 16), 0x00FF_0000 | 40000)
    for radius in [(1 << 31) - 1, 1 << 30, 3, 0, 1 << 14, (1 << 31) - 1]:
        bench.radius = radius
        bench.drift = bench.rng.uniform(-0.4, 0.4)
        await bench.run(12)
    bench.configure(0x0000_0001 | (15 << 8) | (15 << 12) | (15 << 16), 0x0001_0000)
    bench.radius = 1 << 20
    await bench.run(12)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic issues no step and clears the loop, and the loop restarts from zero."""
    bench = TimingBench(dut, SEED + 3)
    await bench.start()
    bench.drift = 0.05
    await bench.run(40)
    for _ in range(bench.rng.randrange(10)):
        await bench.tick(False)
    await bench.reset(bench.rng.randint(4, 8))
    await bench.run(40)
