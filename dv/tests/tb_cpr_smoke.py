"""Spec-level smoke checks of the carrier recovery: slips and 16QAM lock."""

import math
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
EQ_W = 10
RS = 32e9
LEVEL = 64
QPSK_LEVEL = 128


def symbols(rng, count, fmt):
    if fmt == 0:
        levels = np.array([-1, 1]) * QPSK_LEVEL
    else:
        levels = np.array([-3, -1, 1, 3]) * LEVEL
    return levels[rng.integers(0, len(levels), count)] + 1j * levels[rng.integers(0, len(levels), count)]


def pack(values):
    word = 0
    for k, value in enumerate(values):
        re = int(np.clip(np.round(value.real), -511, 511)) & 0x3FF
        im = int(np.clip(np.round(value.imag), -511, 511)) & 0x3FF
        word |= re << (2 * k * EQ_W)
        word |= im << ((2 * k + 1) * EQ_W)
    return word


def unpack(word):
    values = []
    for k in range(SYMS):
        re = (word >> (2 * k * EQ_W)) & 0x3FF
        im = (word >> ((2 * k + 1) * EQ_W)) & 0x3FF
        values.append(complex(re - 1024 if re >= 512 else re, im - 1024 if im >= 512 else im))
    return np.array(values)


def channel(rng, words, fmt, offset_hz, excursion_at=None, excursion_groups=16, snr_db=22.0):
    """Both polarizations, a constant residual offset and an optional fast quarter-turn excursion."""
    count = words * SYMS
    index = np.arange(count)
    phase = 2 * math.pi * offset_hz / RS * index + 0.4
    if excursion_at is not None:
        ramp = np.clip((index - excursion_at) / (4 * excursion_groups), 0.0, 1.0)
        phase = phase + 0.5 * math.pi * ramp
    streams = []
    for _ in range(2):
        sent = symbols(rng, count, fmt)
        power = np.mean(np.abs(sent) ** 2)
        sigma = math.sqrt(power / 10 ** (snr_db / 10) / 2)
        noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        streams.append((sent, sent * np.exp(1j * phase) + noise))
    return streams


async def run_cpr(dut, fmt, streams, words, gaps):
    dut.rst.value = 1
    dut.tick.value = 0
    dut.s_foe_valid.value = 0
    dut.s_foe_first.value = 0
    dut.s_foe_epoch.value = 0
    dut.s_foe_x.value = 0
    dut.s_foe_y.value = 0
    dut.s_foe_nco.value = 0
    dut.s_foe_freq.value = 0
    dut.cfg_cpr_ctrl.value = 3
    dut.cfg_demap_ctrl.value = fmt
    dut.cfg_demap_level.value = LEVEL
    start_clock(dut.clk)
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst.value = 0
    outputs = []
    slip_events = 0
    taken = 0
    flush = 60
    cycles = 0
    while taken < words + flush:
        cycles += 1
        assert cycles < 4 * (words + flush), "watchdog: the bench stopped taking words"
        tick = gaps.random() < 0.75
        dut.tick.value = int(tick)
        if tick:
            valid = taken < words
            dut.s_foe_valid.value = int(valid)
            dut.s_foe_first.value = int(taken % 10 == 0)
            if valid:
                span = slice(taken * SYMS, (taken + 1) * SYMS)
                dut.s_foe_x.value = pack(streams[0][1][span])
                dut.s_foe_y.value = pack(streams[1][1][span])
        await RisingEdge(dut.clk)
        await ReadOnly()
        if tick:
            taken += 1
            if value_of(dut.m_cpr_valid):
                outputs.append((unpack(value_of(dut.m_cpr_x)), unpack(value_of(dut.m_cpr_y))))
        await FallingEdge(dut.clk)
        slip_events += value_of(dut.evt_cpr_slip)
    status = value_of(dut.stat_cpr)
    return outputs, status & 0xFFFF, (status >> 16) & 0xFFFF, slip_events


def decision_errors(outputs, streams, fmt, skip):
    """Symbol errors after lock, allowing the quadrant that the recovery settled on."""
    levels = np.array([-1, 1]) * QPSK_LEVEL if fmt == 0 else np.array([-3, -1, 1, 3]) * LEVEL
    worst = 0.0
    for pol in range(2):
        got = np.concatenate([word[pol] for word in outputs])[skip * SYMS :]
        sent = streams[pol][0][skip * SYMS : skip * SYMS + len(got)]

        def decide(values):
            re = levels[np.argmin(np.abs(values.real[:, None] - levels[None, :]), axis=1)]
            im = levels[np.argmin(np.abs(values.imag[:, None] - levels[None, :]), axis=1)]
            return re + 1j * im

        decided = decide(got)
        rate = min(np.mean(decided != decide(sent * (1j**q))) for q in range(4))
        worst = max(worst, rate)
    return worst


@cocotb.test()
async def offset_no_false_slip(dut):
    """A constant residual offset must not be declared a slip, in either format."""
    offset = float(os.environ.get("DSC_OFFSET", "16e6"))
    fmt = int(os.environ.get("DSC_FORMAT", "0"))
    rng = np.random.default_rng(SEED)
    words = 600
    streams = channel(rng, words, fmt, offset)
    outputs, slips_x, slips_y, events = await run_cpr(dut, fmt, streams, words, random.Random(SEED))
    errors = decision_errors(outputs, streams, fmt, 40)
    dut._log.info(f"format {fmt} offset {offset / 1e6} MHz: slips {slips_x} {slips_y}, symbol error rate {errors:.2e}")
    assert slips_x == 0 and slips_y == 0 and events == 0, "false slip at a constant residual offset"
    assert errors < 1e-3, "carrier recovery did not lock"


@cocotb.test()
async def quarter_turn_counted_once(dut):
    """A fast quarter-turn excursion of the carrier phase is one slip per polarization."""
    fmt = int(os.environ.get("DSC_FORMAT", "0"))
    start = int(os.environ.get("DSC_EXCURSION_AT", "2404"))
    rng = np.random.default_rng(SEED + 7)
    words = 600
    streams = channel(rng, words, fmt, 2e6, excursion_at=start)
    _, slips_x, slips_y, events = await run_cpr(dut, fmt, streams, words, random.Random(SEED + 7))
    dut._log.info(f"format {fmt}: slips {slips_x} {slips_y}, events {events}")
    assert slips_x == 1 and slips_y == 1, "a quarter-turn excursion must be counted exactly once"
    assert 1 <= events <= 2, "one event per word with a slip in either polarization"
