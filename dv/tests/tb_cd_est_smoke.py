import math
import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from dsc_model import fixed
from dsc_tb.env import value_of
from dsc_tb.unit import start_unit

SEED = int(os.environ.get("DSC_SEED", "1"))
TONE_W = 32
CD_W = 18
TRUE_CD = 7_300
AMPLITUDE = 30_000

FLUSH, COARSE_ACC, FINE_ACC = 1, 1, 2
COARSE_STEP, COARSE_HALF = 5_000, 3
FINE_STEP, FINE_HALF = 250, 12
CTRL = FLUSH | (COARSE_ACC << 8) | (FINE_ACC << 12)
COARSE = COARSE_STEP | (COARSE_HALF << 16)
FINE = FINE_STEP | (FINE_HALF << 16)
IDLE = {
    "tick": 0,
    "s_tone_valid": 0,
    "s_tone_block": 0,
    "s_tone_narrow": 0,
    "s_tone_wide": 0,
    "cfg_cdest_ctrl": CTRL,
    "cfg_cdest_coarse": COARSE,
    "cfg_cdest_fine": FINE,
    "cfg_cdest_center": 0,
    "s_start": 0,
    "s_abort": 0,
    "s_ack_valid": 0,
    "s_ack_block": 0,
}


def sinc(x):
    return 1.0 if x == 0 else math.sin(math.pi * x) / (math.pi * x)


def matrix_word(value):
    return fixed.pack([value, 0, 0, 0, 0, 0, value // 2, 0], TONE_W)


class Sequencer:
    """Commits each candidate two blocks ahead and acknowledges it at once."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ticks = 0
        self.cd = 0
        self.pending = []
        self.requests = []
        self.request_ticks = []
        self.matrix_ticks = {}
        self.done = []
        self.events = 0
        self.ack_next = None
        self.ack_wait = 0
        self.start_next = False
        self.abort_next = False
        self.ignore_requests = False

    async def reset(self):
        await start_unit(self.dut, IDLE, 4)

    def cd_of_block(self, block):
        value = self.cd
        for effect, cd in self.pending:
            if effect <= block:
                value = cd
        return value

    async def run(self, ticks, density=0.8):
        dut = self.dut
        previous_tick = False
        for _ in range(ticks):
            await FallingEdge(dut.clk)
            self.events += value_of(dut.evt_cdest_done)
            if previous_tick:
                if value_of(dut.m_req_valid):
                    value = fixed.to_signed(value_of(dut.m_req_value), CD_W)
                    self.requests.append(value)
                    self.request_ticks.append(self.ticks - 1)
                    if not self.ignore_requests:
                        effect = self.ticks // 10 + 2
                        self.pending.append((effect, value))
                        self.ack_next = effect
                        self.ack_wait = 1
                if value_of(dut.m_done):
                    self.done.append(fixed.to_signed(value_of(dut.m_result), CD_W))
            tick = self.rng.random() < density
            dut.tick.value = int(tick)
            dut.s_tone_valid.value = 0
            dut.s_ack_valid.value = 0
            dut.s_start.value = 0
            dut.s_abort.value = 0
            if tick:
                if self.start_next:
                    dut.s_start.value = 1
                    self.start_next = False
                if self.abort_next:
                    dut.s_abort.value = 1
                    self.abort_next = False
                # the sequencer registers its acknowledgement on the tick that takes the request
                if self.ack_next is not None and self.ack_wait:
                    self.ack_wait -= 1
                elif self.ack_next is not None:
                    dut.s_ack_valid.value = 1
                    dut.s_ack_block.value = self.ack_next
                    self.ack_next = None
                if self.ticks % 10 == 9:
                    block = self.ticks // 10
                    cd = self.cd_of_block(block)
                    narrow = int(round(AMPLITUDE * sinc((cd - TRUE_CD) / 7_000)))
                    wide = int(round(AMPLITUDE * sinc((cd - TRUE_CD) / 1_200)))
                    dut.s_tone_valid.value = 1
                    dut.s_tone_block.value = block
                    dut.s_tone_narrow.value = matrix_word(narrow)
                    dut.s_tone_wide.value = matrix_word(wide)
                    self.matrix_ticks[block] = self.ticks
                self.ticks += 1
            previous_tick = tick


@cocotb.test()
async def sweep_finds_peak(dut):
    """The coarse candidates follow the fields, the fine pass centres on the coarse winner."""
    seq = Sequencer(dut, SEED)
    await seq.reset()
    seq.start_next = True
    await seq.run(12_000)

    coarse = [(i - COARSE_HALF) * COARSE_STEP for i in range(2 * COARSE_HALF + 1)]
    assert seq.requests[: len(coarse)] == coarse, seq.requests[: len(coarse)]
    fine = seq.requests[len(coarse):]
    assert len(fine) == 2 * FINE_HALF + 1, len(fine)
    centre = fine[FINE_HALF]
    assert centre in coarse
    assert fine == [centre + (j - FINE_HALF) * FINE_STEP for j in range(2 * FINE_HALF + 1)]
    # the vertex of the fine cost moves the result from the nearest fine
    # candidate, 7,250, towards the link
    assert len(seq.done) == 1 and abs(seq.done[0] - TRUE_CD) <= 25, seq.done
    assert seq.events == 1
    assert value_of(dut.m_busy) == 0
    status = value_of(dut.stat_cdest)
    assert status & 0xF == 0b1010, hex(status)
    assert fixed.to_signed((status >> 32) & 0x3_FFFF, CD_W) == seq.done[0]


@cocotb.test()
async def abort_and_restart(dut):
    """An abort ends the sweep with no further request; a start begins a new one."""
    seq = Sequencer(dut, SEED + 1)
    await seq.reset()
    seq.start_next = True
    await seq.run(400)
    assert len(seq.requests) >= 2
    seq.abort_next = True
    await seq.run(20)
    count = len(seq.requests)
    await seq.run(600)
    assert len(seq.requests) == count, "request after abort"
    assert value_of(dut.m_busy) == 0
    assert value_of(dut.stat_cdest) & 0x7 == 0b100
    assert not seq.done and seq.events == 0

    seq.start_next = True
    await seq.run(300)
    assert value_of(dut.m_busy) == 1
    assert seq.requests[count] == -COARSE_HALF * COARSE_STEP
    assert value_of(dut.stat_cdest) & 0x7 == 0b001
