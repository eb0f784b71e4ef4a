import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from dsc_model import fixed
from dsc_tb.env import value_of
from dsc_tb.unit import start_unit

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
ROW = N // 8
SPEC_W = 14
TONE_W = 32
ORDER = [0, 4, 2, 6, 1, 5, 3, 7]
FORWARD_AHEAD = 2

# one lower bin in the wide range but outside the narrow one, and its partner
NARROW, WIDE, AVG = 1, 6, 4
LOW_BIN = N // 4 + 2
X_LOW = (400, -300)
X_HIGH = (200, 100)

# a strong Y bin at f = 4 - N/4 pulls the centroid inside the limit
Y_BIN = N - N // 4 + 4
Y_VALUE = (600, 0)


def row_word(values):
    word = 0
    for lane, (re, im) in values.items():
        word |= (re & 0x3FFF) << (2 * lane * SPEC_W)
        word |= (im & 0x3FFF) << ((2 * lane + 1) * SPEC_W)
    return word


def parts(word):
    return [int(part) for part in fixed.unpack(word, 8, TONE_W)]


@cocotb.test()
async def single_pair(dut):
    """One bin pair gives C_xx = a conj(b) in the wide matrix only, and the centroid limit."""
    rng = random.Random(SEED)
    idle = {"tick": 0}
    for port in ("spec", "fwd"):
        idle.update({f"s_{port}_valid": 0, f"s_{port}_row": 0, f"s_{port}_epoch": 0, f"s_{port}_x": 0, f"s_{port}_y": 0})
    await start_unit(dut, {**idle, "cfg_tone_ctrl": NARROW | (WIDE << 8) | (AVG << 16), "cfg_cd_delta": 0}, 6)

    k1 = LOW_BIN % 8
    lane = LOW_BIN // 8
    matrices = []
    deltas = []
    previous_tick = False
    ticks = 0
    matrix_ticks = []
    delta_ticks = []

    def sample():
        # the outputs hold between ticks, so each is read once, after its tick
        if not previous_tick:
            return
        if value_of(dut.m_tone_valid):
            matrix_ticks.append(ticks)
            matrices.append((parts(value_of(dut.m_tone_narrow)), parts(value_of(dut.m_tone_wide))))
        if value_of(dut.m_delta_valid):
            delta_ticks.append(ticks)
            deltas.append((fixed.to_signed(value_of(dut.m_delta), 12), value_of(dut.stat_tone) >> 32))

    # the forward rows carry the same bins two ticks ahead of the multiplied rows
    rows = [row for _ in range(20) for row in ORDER]
    for position in range(len(rows) + FORWARD_AHEAD):
        while True:
            await FallingEdge(dut.clk)
            sample()
            tick = rng.random() < 0.7
            previous_tick = tick
            ticks += int(tick)
            dut.tick.value = int(tick)
            dut.s_spec_valid.value = 0
            dut.s_fwd_valid.value = 0
            if tick:
                break
        for port, index in (("spec", position - FORWARD_AHEAD), ("fwd", position)):
            if not 0 <= index < len(rows):
                continue
            row = rows[index]
            data = {lane: X_LOW, lane + ROW // 2: X_HIGH} if row == k1 else {}
            getattr(dut, f"s_{port}_valid").value = 1
            getattr(dut, f"s_{port}_row").value = row
            getattr(dut, f"s_{port}_x").value = row_word(data)
            getattr(dut, f"s_{port}_y").value = row_word({Y_BIN // 8: Y_VALUE} if row == Y_BIN % 8 else {})
    for _ in range(60):
        await FallingEdge(dut.clk)
        sample()
        previous_tick = True
        ticks += 1
        dut.tick.value = 1
        dut.s_spec_valid.value = 0
        dut.s_fwd_valid.value = 0

    # a = (100, -75) and b = (50, 25) after rounding to 12 bits, a conj(b) = 3125 - 6250j
    assert len(matrices) == 20, len(matrices)
    for narrow, wide in matrices:
        assert narrow == [0] * 8, narrow
        assert wide == [3125, -6250, 0, 0, 0, 0, 0, 0], wide

    # P' is 15, 3 and 22 at the three bins, each seen in four blocks of the window
    f_low, f_high, f_y = LOW_BIN, LOW_BIN - N // 2, Y_BIN - N
    moment = 4 * (15 * f_low + 3 * f_high + 22 * f_y)
    power = 4 * (15 + 3 + 22)
    magnitude = min((2 * abs(moment) + power) // (2 * power), N // 8 - 1)
    expected = magnitude if moment >= 0 else -magnitude
    assert deltas == [(expected, power)], (deltas, expected)

    # the estimate follows the matrix of the window's last block by 5 + log2 N ticks
    assert delta_ticks[0] - matrix_ticks[15] == 5 + N.bit_length() - 1, (delta_ticks, matrix_ticks[15])
