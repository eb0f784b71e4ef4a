import math
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dsc_model import cd_est as model
from dsc_model import fixed
from dsc_tb.env import value_of
from dsc_tb.unit import hold_reset, saturated_parts, start_unit

SEED = int(os.environ.get("DSC_SEED", "1"))
TONE_W = 32
CDV_W = 18
BLOCK_MASK = 0xFFFF_FFFF
IDLE = {
    "tick": 0,
    "s_tone_valid": 0,
    "s_tone_block": 0,
    "s_tone_narrow": 0,
    "s_tone_wide": 0,
    "s_start": 0,
    "s_abort": 0,
    "s_ack_valid": 0,
    "s_ack_block": 0,
}


def sinc(x):
    return 1.0 if x == 0 else math.sin(math.pi * x) / (math.pi * x)


def fields(flush, coarse_acc, fine_acc, coarse_shift, fine_shift):
    return flush | (coarse_acc << 8) | (fine_acc << 12) | (coarse_shift << 16) | (fine_shift << 24)


class Link:
    """Tone matrices whose energy peaks where the committed candidate meets the link's dispersion.

    The narrow and wide ranges have their first nulls at null_narrow and
    null_wide ps/nm, and a random unitary turns each matrix, which leaves its
    energy unchanged up to rounding.
    """

    def __init__(self, rng, dispersion, amplitude, null_narrow=7_350, null_wide=1_210, flat=False):
        self.rng = rng
        self.dispersion = dispersion
        self.amplitude = amplitude
        self.null_narrow = null_narrow
        self.null_wide = null_wide
        self.flat = flat

    def parts(self, candidate, null):
        gain = 1.0 if self.flat else abs(sinc((candidate - self.dispersion) / null))
        z = self.rng.standard_normal((2, 2)) + 1j * self.rng.standard_normal((2, 2))
        unitary, _ = np.linalg.qr(z)
        noise = 0.0 if self.flat else 0.03
        core = np.diag([gain, 0.7 * gain]) + noise * (self.rng.standard_normal((2, 2)) + 1j * self.rng.standard_normal((2, 2)))
        return saturated_parts(self.amplitude * (unitary @ core @ unitary.conj().T))

    def matrices(self, candidate):
        if self.flat:
            parts = [int(self.amplitude)] * 8
            return parts, parts
        return self.parts(candidate, self.null_narrow), self.parts(candidate, self.null_wide)


class CdEstBench:
    """Plays the sequencer: commits each candidate at a later block and acknowledges it."""

    def __init__(self, dut, seed, link, density=0.8, first_block=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.link = link
        self.density = density
        self.model = model.CdEstModel()
        self.ticks = 0
        self.first_block = first_block
        self.cfg = [0, 0, 0, 0]
        self.committed = [(None, 0)]
        self.request = None
        self.ack_due = None
        self.start_next = False
        self.abort_next = False
        self.late_ack = False
        self.requests = []
        self.results = []
        self.events = 0
        self.expected_event = 0
        self.previous_tick = 0
        self.previous_status = None
        self.expected = None

    async def start(self, ctrl, coarse, fine, center):
        self.configure(ctrl, coarse, fine, center)
        await start_unit(self.dut, IDLE, 6)

    def configure(self, ctrl, coarse, fine, center):
        self.cfg = [ctrl, coarse, fine, center & 0x3_FFFF]
        for name, value in zip(("ctrl", "coarse", "fine", "center"), self.cfg):
            getattr(self.dut, "cfg_cdest_" + name).value = value

    def block_of_tick(self, tick):
        return tick // 10

    def candidate_of_block(self, block):
        value = 0
        for effect, candidate in self.committed:
            if effect is None or effect <= block:
                value = candidate
        return value

    def check_cycle(self):
        dut = self.dut
        event = value_of(dut.evt_cdest_done)
        assert event == self.expected_event, f"done event {event}, expected {self.expected_event} after tick {self.ticks}"
        self.events += event
        self.expected_event = 0
        status = value_of(dut.stat_cdest)
        if not self.previous_tick:
            if self.previous_status is not None:
                assert status == self.previous_status, f"status changed without a tick after tick {self.ticks}"
            return
        self.previous_status = status
        expected = self.expected
        where = f"after tick {self.ticks}"
        seen = {
            "req_valid": value_of(dut.m_req_valid),
            "busy": value_of(dut.m_busy),
            "done_valid": value_of(dut.m_done),
        }
        for name, value in seen.items():
            assert value == expected[name], f"{name} {value}, expected {expected[name]} {where}"
        if seen["req_valid"]:
            value = fixed.to_signed(value_of(dut.m_req_value), CDV_W)
            assert value == expected["req_value"], f"request {value}, expected {expected['req_value']} {where}"
            self.requests.append(value)
            self.request = value
        if seen["done_valid"]:
            value = fixed.to_signed(value_of(dut.m_result), CDV_W)
            assert value == expected["result"], f"result {value}, expected {expected['result']} {where}"
            self.results.append(value)
        words = [int(v) for v in fixed.unpack(status, 3, 32, signed=False)]
        wanted = list(expected["status"])
        assert words == wanted, f"status {[hex(w) for w in words]}, expected {[hex(w) for w in wanted]} {where}"


    async def tick(self):
        dut = self.dut
        while self.rng.random() >= self.density:
            await FallingEdge(dut.clk)
            self.check_cycle()
            self.previous_tick = 0
            dut.tick.value = 0
        await FallingEdge(dut.clk)
        self.check_cycle()

        start, abort = int(self.start_next), int(self.abort_next)
        self.start_next = self.abort_next = False
        ack, ack_block = 0, 0
        if self.request is not None and self.ack_due is None:
            # commit at a latch point one or two blocks ahead, acknowledged a few ticks later
            self.ack_due = (self.ticks + self.rng.randrange(1, 6), self.request)
            self.request = None
        if self.ack_due is not None and self.ticks >= self.ack_due[0]:
            ack_block = self.block_of_tick(self.ticks) + 1 + self.rng.randrange(2)
            self.committed.append((ack_block, self.ack_due[1]))
            ack = 1
            self.ack_due = None
        matrix = None
        if self.ticks % 10 == 9:
            block = self.block_of_tick(self.ticks)
            narrow, wide = self.link.matrices(self.candidate_of_block(block))
            matrix = ((self.first_block + block) & BLOCK_MASK, narrow, wide)
            dut.s_tone_block.value = matrix[0]
            dut.s_tone_narrow.value = fixed.pack(narrow, TONE_W)
            dut.s_tone_wide.value = fixed.pack(wide, TONE_W)
        ack_value = (self.first_block + ack_block) & BLOCK_MASK
        dut.tick.value = 1
        dut.s_start.value = start
        dut.s_abort.value = abort
        dut.s_ack_valid.value = ack
        dut.s_ack_block.value = ack_value
        dut.s_tone_valid.value = int(matrix is not None)
        self.expected = self.model.tick(start, abort, matrix, ack, ack_value, *self.cfg)
        self.expected_event = self.expected["done_valid"]
        self.ticks += 1
        self.previous_tick = 1

    async def run(self, ticks):
        for _ in range(ticks):
            await self.tick()

    async def run_until_done(self, limit):
        count = len(self.results)
        for _ in range(limit):
            await self.tick()
            if len(self.model.requests) and self.expected["done_valid"]:
                break
        await self.run(3)
        assert len(self.results) == count + 1, "the sweep did not end within the tick limit"

    async def reset(self, cycles):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_cycle()

        def quiet():
            assert value_of(dut.m_req_valid) == 0 and value_of(dut.evt_cdest_done) == 0

        await hold_reset(dut, {"tick": 0}, cycles, quiet)
        self.model.reset()
        self.previous_tick = 0
        self.previous_status = None
        self.request = None
        self.ack_due = None
        await FallingEdge(dut.clk)
        assert value_of(dut.stat_cdest) == 0, "status not cleared by the reset"
        assert value_of(dut.m_busy) == 0
        self.previous_status = value_of(dut.stat_cdest)


SMALL = fields(flush=1, coarse_acc=1, fine_acc=2, coarse_shift=3, fine_shift=4)


@cocotb.test()
async def sweep_matches_model(dut):
    """Every request, status word and the result equal the model, and the result is near the link."""
    rng = np.random.default_rng(SEED)
    dispersion = int(rng.integers(-14_000, 14_000))
    bench = CdEstBench(dut, SEED, Link(rng, dispersion, 1 << 16))
    await bench.start(SMALL, 5_000 | (3 << 16), 250 | (12 << 16), 0)
    bench.start_next = True
    await bench.run_until_done(20_000)
    assert abs(bench.results[-1] - dispersion) <= 125, (bench.results, dispersion)
    assert len(bench.requests) == 7 + 25


@cocotb.test()
async def reset_fields_and_block_wrap(dut):
    """The reset fields of the reduced size sweep to the model's result across a block count wrap."""
    rng = np.random.default_rng(SEED + 1)
    dispersion = int(rng.integers(-4_000, 4_000))
    link = Link(rng, dispersion, 1 << 13, null_narrow=5_200, null_wide=1_210)
    bench = CdEstBench(dut, SEED + 1, link, density=0.9, first_block=(1 << 32) - 700)
    await bench.start(model.CTRL_RESET[256], model.COARSE_RESET[256], model.FINE_RESET, 0)
    bench.start_next = True
    await bench.run_until_done(80_000)
    assert abs(bench.results[-1] - dispersion) <= 250, (bench.results, dispersion)


@cocotb.test()
async def ties_and_saturated_candidates(dut):
    """Equal energies keep the first candidate, and candidates past the range are saturated."""
    rng = np.random.default_rng(SEED + 2)
    bench = CdEstBench(dut, SEED + 2, Link(rng, 0, 1 << 12, flat=True))
    await bench.start(SMALL, 5_000 | (2 << 16), 250 | (3 << 16), -5_000)
    bench.start_next = True
    await bench.run_until_done(20_000)
    assert bench.results[-1] == -5_000 - 2 * 5_000 - 3 * 250, bench.results

    bench.link = Link(rng, 118_000, 1 << 16)
    bench.configure(SMALL, 5_000 | (3 << 16), 250 | (2 << 16), 120_000)
    bench.start_next = True
    await bench.run_until_done(20_000)
    assert (1 << 17) - 1 in bench.requests, bench.requests


@cocotb.test()
async def abort_restart_and_reset(dut):
    """An abort, a restart while busy and a reset each end the sweep as the model does."""
    rng = np.random.default_rng(SEED + 3)
    bench = CdEstBench(dut, SEED + 3, Link(rng, 3_000, 1 << 16))
    await bench.start(SMALL, 5_000 | (3 << 16), 250 | (12 << 16), 0)
    bench.start_next = True
    await bench.run(bench.rng.randrange(200, 400))
    bench.abort_next = True
    await bench.run(300)
    assert value_of(dut.stat_cdest) & 0x7 == 0b100

    bench.start_next = True
    await bench.run(bench.rng.randrange(300, 500))
    bench.configure(SMALL, 4_000 | (2 << 16), 250 | (4 << 16), 1_000)
    bench.start_next = True
    await bench.run_until_done(20_000)

    bench.start_next = True
    await bench.run(bench.rng.randrange(200, 600))
    await bench.reset(bench.rng.randint(1, 6))
    await bench.run(300)
    assert not bench.model.requests and value_of(dut.m_busy) == 0
    bench.configure(SMALL, 5_000 | (3 << 16), 250 | (12 << 16), 0)
    bench.start_next = True
    await bench.run_until_done(20_000)
    assert abs(bench.results[-1] - 3_000) <= 125, bench.results


@cocotb.test()
async def index_names_last_request(dut):
    """INDEX names the candidate requested last on every tick and is 0 until the first request."""
    rng = np.random.default_rng(SEED + 4)
    bench = CdEstBench(dut, SEED + 4, Link(rng, -2_000, 1 << 16))
    await bench.start(SMALL, 5_000 | (2 << 16), 250 | (2 << 16), 0)
    bench.start_next = True
    await bench.run_until_done(20_000)


class ProfileLink(Link):
    """Noiseless matrices whose wide energy follows a given profile of the fine step index.

    The narrow cost peaks at the link as a sinc, so the coarse pass picks the
    candidate at the link, and the wide energy of a candidate k fine steps
    from it is profile(k) times the peak.
    """

    def __init__(self, rng, dispersion, amplitude, step, profile):
        super().__init__(rng, dispersion, amplitude)
        self.step = step
        self.profile = profile

    def parts(self, candidate, null):
        if null == self.null_wide:
            gain = math.sqrt(self.profile(round((candidate - self.dispersion) / self.step)))
        else:
            gain = abs(sinc((candidate - self.dispersion) / null))
        value = self.amplitude * gain
        return [int(round(value)), 0, 0, 0, 0, 0, int(round(value)), 0]


@cocotb.test()
async def vertex_between_candidates(dut):
    """A link between two fine candidates is placed between them, nearer than either candidate."""
    rng = np.random.default_rng(SEED + 5)
    dispersion = 5_000 + int(rng.choice([-1, 1])) * int(rng.integers(90, 120))
    bench = CdEstBench(dut, SEED + 5, Link(rng, dispersion, 1 << 16))
    await bench.start(SMALL, 5_000 | (3 << 16), 250 | (12 << 16), 0)
    bench.start_next = True
    await bench.run_until_done(20_000)
    result = bench.results[-1]
    assert abs(result - dispersion) <= 50, (result, dispersion)
    assert result % 250 != 0, result


@cocotb.test()
async def vertex_clamp_and_window_edge(dut):
    """The vertex moves the result by at most one step, and a best candidate at the edge of the pass is kept."""
    rng = np.random.default_rng(SEED + 6)

    def skewed(k):
        return {0: 1.0, 1: 0.998, 2: 0.996, 3: 0.994, -1: 0.5, -2: 0.2, -3: 0.1}.get(k, 0.05)

    bench = CdEstBench(dut, SEED + 6, ProfileLink(rng, 5_000, 1 << 16, 250, skewed))
    await bench.start(SMALL, 5_000 | (3 << 16), 250 | (12 << 16), 0)
    bench.start_next = True
    await bench.run_until_done(20_000)
    assert bench.results[-1] == 5_000 + 250, bench.results

    def rising(k):
        return min(max(0.5 + 0.02 * k, 0.01), 0.9)

    bench.link = ProfileLink(rng, 5_000, 1 << 16, 250, rising)
    bench.start_next = True
    await bench.run_until_done(20_000)
    assert bench.results[-1] == 5_000 + 12 * 250, bench.results
