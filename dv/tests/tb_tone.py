import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dsc_model import fixed
from dsc_model import tone as model
from dsc_tb.env import value_of
from dsc_tb.unit import hold_reset, start_unit

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
ROW = N // 8
CTRL_RESET = 0x0008_3308 if N == 2048 else 0x0006_0601
LOG2_N = N.bit_length() - 1

# rows 0 to 7 of a block take ticks 2 to 9 of its ten, as at the top level, and
# the forward rows of the same bins come two ticks earlier
ROW_TICKS = range(2, 10)
FORWARD_AHEAD = 2
IDLE = {
    "tick": 0,
    "s_spec_valid": 0,
    "s_spec_row": 0,
    "s_spec_epoch": 0,
    "s_spec_x": 0,
    "s_spec_y": 0,
    "s_fwd_valid": 0,
    "s_fwd_row": 0,
    "s_fwd_epoch": 0,
    "s_fwd_x": 0,
    "s_fwd_y": 0,
}


def spectrum(rng, amplitude, centre, width):
    """Complex integer spectrum in the row layout with a band of extra power."""
    k = np.arange(N)
    f = np.where(k < N // 2, k, k - N)
    shape = 1.0 + 4.0 * (np.abs(f - centre) < width)
    values = amplitude * shape * (rng.standard_normal(N) + 1j * rng.standard_normal(N))
    values = np.clip(np.round(values.real), -8192, 8191) + 1j * np.clip(np.round(values.imag), -8192, 8191)
    return values.reshape(N // 8, 8).T


class ToneBench:
    def __init__(self, dut, seed, density=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.density = density
        self.model = model.ToneModel(P, N)
        self.ticks = 0
        self.previous_tick = 0
        self.previous_outputs = None
        self.seen_matrices = []
        self.seen_deltas = []
        self.expected_matrices = []
        self.expected_deltas = []
        self.cfg_tone_ctrl = CTRL_RESET
        self.cfg_cd_delta = 0

    async def start(self):
        self.model.reset(self.cfg_tone_ctrl, 0)
        await start_unit(self.dut, {**IDLE, "cfg_tone_ctrl": self.cfg_tone_ctrl, "cfg_cd_delta": 0}, 4)
        await self.settle()

    async def settle(self):
        # the unit goes on loading the committed set for three cycles after a reset
        for _ in range(4):
            await self.cycle(False)

    def outputs(self):
        dut = self.dut
        return (
            value_of(dut.m_tone_valid),
            value_of(dut.m_tone_block),
            value_of(dut.m_tone_epoch),
            value_of(dut.m_tone_narrow),
            value_of(dut.m_tone_wide),
            value_of(dut.m_delta_valid),
            value_of(dut.m_delta),
            value_of(dut.m_delta_freq),
            value_of(dut.stat_tone),
        )

    def sample(self):
        now = self.outputs()
        if not self.previous_tick:
            if self.previous_outputs is not None:
                assert now == self.previous_outputs, f"outputs changed without a tick after tick {self.ticks}"
            return
        self.previous_outputs = now
        valid, block, epoch, narrow, wide, delta_valid, delta, freq, stat = now
        if valid:
            narrow_parts = [int(v) for v in fixed.unpack(narrow, 8, 32)]
            wide_parts = [int(v) for v in fixed.unpack(wide, 8, 32)]
            self.seen_matrices.append((self.ticks, block, epoch, narrow_parts, wide_parts))
        if delta_valid:
            self.seen_deltas.append((self.ticks, fixed.to_signed(delta, 12), freq, stat & 0xFFFF_FFFF, stat >> 32))

    def drive_row(self, port, row):
        dut = self.dut
        getattr(dut, f"s_{port}_valid").value = int(row is not None)
        if row is None:
            return
        index, epoch, x, y = row
        getattr(dut, f"s_{port}_row").value = index
        getattr(dut, f"s_{port}_epoch").value = epoch
        for name, rows in (("x", x), ("y", y)):
            values = fixed.pack_complex(np.real(rows[index]).astype(np.int64), np.imag(rows[index]).astype(np.int64), 14)
            getattr(dut, f"s_{port}_{name}").value = values

    async def cycle(self, tick, row=None, forward=None):
        await FallingEdge(self.dut.clk)
        self.sample()
        self.dut.tick.value = int(tick)
        self.drive_row("spec", row)
        self.drive_row("fwd", forward)
        self.ticks += int(tick)
        self.previous_tick = int(tick)

    async def next_tick(self, row=None, forward=None):
        while self.rng.random() >= self.density:
            await self.cycle(False)
        await self.cycle(True, row, forward)

    async def block(self, x, y, forward, epoch, rows=8):
        """Drive one block, or its first `rows` rows, and record the model's outputs.

        x and y are the multiplied rows and forward the pair of forward rows.
        """
        last = None
        for position in range(10):
            spec_row = fwd_row = None
            if position in ROW_TICKS and position - ROW_TICKS[0] < rows:
                index = model.ORDER[position - ROW_TICKS[0]]
                spec_row = (index, epoch, x, y)
                if position == ROW_TICKS[0]:
                    ctrl, delta = self.cfg_tone_ctrl, self.cfg_cd_delta
                if index == 7:
                    last = self.ticks + 1
            ahead = position + FORWARD_AHEAD
            if ahead in ROW_TICKS and ahead - ROW_TICKS[0] < rows:
                fwd_row = (model.ORDER[ahead - ROW_TICKS[0]], epoch, *forward)
            await self.next_tick(spec_row, fwd_row)
        if rows < 8:
            return
        record = self.model.block(x, y, epoch, ctrl, delta, forward=forward)
        self.expected_matrices.append(
            (last + model.MATRIX_TICKS, record["block"], record["epoch"], record["narrow"], record["wide"])
        )
        if record["delta"] is not None:
            stat = self.model.status_delta
            self.expected_deltas.append(
                (last + model.delta_ticks(N), record["delta"], record["delta_freq"], stat, record["power"])
            )

    async def set_config(self, tone_ctrl, cd_delta):
        self.cfg_tone_ctrl = tone_ctrl
        self.cfg_cd_delta = cd_delta & 0xFFF
        self.dut.cfg_tone_ctrl.value = tone_ctrl
        self.dut.cfg_cd_delta.value = cd_delta & 0xFFF
        # the committed words must be stable for three ticks before the row that loads them
        for _ in range(3):
            await self.next_tick()

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.sample()
        self.previous_tick = 1
        await hold_reset(dut, {"tick": 0, "s_spec_valid": 0, "s_fwd_valid": 0}, cycles)
        self.previous_outputs = None
        self.model.reset(self.cfg_tone_ctrl, self.cfg_cd_delta)
        # results still in the pipeline are dropped with it
        self.expected_matrices = [m for m in self.expected_matrices if m[0] <= self.ticks]
        self.expected_deltas = [d for d in self.expected_deltas if d[0] <= self.ticks]
        assert value_of(dut.m_tone_valid) == 0 and value_of(dut.m_delta_valid) == 0
        assert value_of(dut.stat_tone) == 0, "status not cleared by reset"
        await self.settle()

    async def drain(self, ticks=40):
        for _ in range(ticks):
            await self.next_tick()

    def random_block(self, strength=None):
        """Multiplied and forward rows with bands of their own, so either use of the wrong rows shows."""
        rows = []
        for _ in range(2):
            amplitude = strength or self.rng.choice([30, 200, 900])
            centre = self.rng.uniform(-N / 4, N / 4)
            width = self.rng.uniform(N / 16, N / 3)
            rows.append((spectrum(self.nrng, amplitude, centre, width), spectrum(self.nrng, amplitude, centre, width)))
        (x, y), forward = rows
        return x, y, forward

    def compare(self):
        assert len(self.seen_matrices) == len(self.expected_matrices), (
            f"{len(self.seen_matrices)} matrices where {len(self.expected_matrices)} were due: "
            f"seen {[m[:3] for m in self.seen_matrices]}, expected {[m[:3] for m in self.expected_matrices]}"
        )
        for seen, expected in zip(self.seen_matrices, self.expected_matrices):
            assert seen == tuple(expected), f"matrix differs: seen {seen}, expected {expected}"
        assert len(self.seen_deltas) == len(self.expected_deltas), (
            f"{len(self.seen_deltas)} estimates where {len(self.expected_deltas)} were due: "
            f"seen {self.seen_deltas}, expected {self.expected_deltas}"
        )
        for seen, expected in zip(self.seen_deltas, self.expected_deltas):
            assert seen == tuple(expected), f"estimate differs: seen {seen}, expected {expected}"


@cocotb.test()
async def random_spectra_and_loads(dut):
    """Matrices and estimates equal the model through loads, clamps and unloaded changes."""
    bench = ToneBench(dut, SEED)
    await bench.start()
    epoch = 0
    for _ in range(24):
        await bench.block(*bench.random_block(), epoch)

    # a changed committed word without a new epoch is not loaded
    await bench.set_config(0x0002_0403, 17)
    for _ in range(4):
        await bench.block(*bench.random_block(), epoch)

    limit = N // 8
    for _ in range(5):
        epoch = (epoch + 1) % 4
        narrow = bench.rng.randrange(64)
        wide = bench.rng.randrange(64)
        average = bench.rng.choice([0, 1, 2, 9])
        delta = bench.rng.randint(-limit, limit)
        await bench.set_config(narrow | (wide << 8) | (average << 16), delta)
        for _ in range(bench.rng.randrange(3, 9)):
            await bench.block(*bench.random_block(), epoch)
    await bench.drain()
    bench.compare()
    assert len(bench.expected_deltas) >= 4, bench.expected_deltas


@cocotb.test()
async def clamps_saturation_and_silence(dut):
    """Full-scale rows saturate both roundings, a far band hits the limit and silence gives zero."""
    bench = ToneBench(dut, SEED + 10)
    bench.cfg_tone_ctrl = 63 | (63 << 8) | (1 << 16)
    await bench.start()
    epoch = 0
    for _ in range(4):
        x = spectrum(bench.nrng, 1500, N / 2 - N / 16, N / 32)
        await bench.block(x, x.copy(), (x, x.copy()), epoch)
    # the floor of the loud blocks clips the first window of the quiet band to
    # nothing, and the second window reaches the negative limit
    epoch = 1
    await bench.set_config(2 | (5 << 8) | (1 << 16), -(N // 4) - 7)
    for _ in range(4):
        x = spectrum(bench.nrng, 50, -N / 2 + N / 16, N / 32)
        await bench.block(x, x, (x, x), epoch)
    epoch = 2
    await bench.set_config(7 | (40 << 8) | (1 << 16), N // 4 + 9)
    zero = np.zeros((8, ROW), dtype=complex)
    for _ in range(2):
        await bench.block(zero, zero, (zero, zero), epoch)
    for _ in range(2):
        await bench.block(*bench.random_block(2000), epoch)

    # the centroid follows the forward rows alone: loud multiplied rows over
    # silent forward rows, then the reverse with a band past the upper limit
    loud = spectrum(bench.nrng, 900, -N / 8, N / 8)
    for _ in range(2):
        await bench.block(loud, loud.copy(), (zero, zero), epoch)
    far = spectrum(bench.nrng, 1500, N / 2 - N / 16, N / 32)
    for _ in range(2):
        await bench.block(zero, zero, (far, far.copy()), epoch)
    await bench.drain()
    bench.compare()
    limits = [d[1] for d in bench.expected_deltas]
    assert N // 8 - 1 in limits and -(N // 8 - 1) in limits and 0 in limits, limits
    assert limits[-2:] == [0, N // 8 - 1], limits


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-block drops the rows in flight and loads the fields, and block 0 follows."""
    bench = ToneBench(dut, SEED + 20)
    await bench.start()
    for _ in range(5):
        await bench.block(*bench.random_block(), 0)
    # not loaded before the reset, because the epoch does not change
    await bench.set_config(3 | (7 << 8) | (1 << 16), 5)
    for _ in range(2):
        await bench.block(*bench.random_block(), 0)
    await bench.block(*bench.random_block(), 0, rows=5)
    await bench.reset(bench.rng.randint(4, 8))
    for _ in range(9):
        await bench.block(*bench.random_block(), 0)
    await bench.drain()
    bench.compare()
    assert bench.seen_matrices[7][1] == 0, "first matrix after the reset is not block 0"


@cocotb.test()
async def short_resets_and_later_sets(dut):
    """A reset of any length loads the committed set, and a later set needs a new epoch."""
    bench = ToneBench(dut, SEED + 30)
    await bench.start()
    for _ in range(3):
        await bench.block(*bench.random_block(), 0)
    for cycles, fields in ((1, (2 | (8 << 8) | (1 << 16), 3)), (2, (6 | (7 << 8) | (1 << 16), -9))):
        await bench.set_config(*fields)
        await bench.reset(cycles)
        for _ in range(3):
            await bench.block(*bench.random_block(), 0)
        await bench.block(*bench.random_block(), 0, rows=2)

    # a set committed after the reset is not used by blocks of epoch 0
    await bench.reset(6)
    await bench.set_config(0 | (4 << 8) | (1 << 16), -6)
    for _ in range(3):
        await bench.block(*bench.random_block(), 0)
    await bench.block(*bench.random_block(), 0, rows=3)

    # and it is used from the first block of a new epoch
    await bench.reset(6)
    await bench.block(*bench.random_block(), 0)
    await bench.set_config(5 | (9 << 8) | (1 << 16), 11)
    for _ in range(3):
        await bench.block(*bench.random_block(), 1)
    await bench.drain()
    bench.compare()


@cocotb.test()
async def new_epoch_at_block_zero(dut):
    """Block 0 after a reset that carries a new epoch loads the set committed since the reset."""
    bench = ToneBench(dut, SEED + 40)
    await bench.start()
    for _ in range(2):
        await bench.block(*bench.random_block(), 0)
    await bench.reset(6)
    await bench.set_config(5 | (9 << 8) | (1 << 16), 11)
    for _ in range(3):
        await bench.block(*bench.random_block(), 1)
    await bench.drain()
    bench.compare()
