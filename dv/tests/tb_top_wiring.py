import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from dsc_model.regs import ID_VALUE
from dsc_tb.apb import ApbMaster

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))

ADDR_ID = 0x000
ADDR_COMMIT = 0x00C
ADDR_STATUS = 0x010
ADDR_COMMIT_BLOCK = 0x014
ADDR_SEQ_CTRL = 0x160
ADDR_SEQ_CD = 0x164
ADDR_TIMING_STATUS = 0x288
ADDR_CDEST_STATUS = 0x294
ADDR_SEQ_STATE = 0x2C0
ADDR_SEQ_OWN_CD = 0x2D0
ADDR_MON_WINDOWS = 0x2E8

STATUS_PENDING = 0x1
SEQ_ENABLE = 0x1
SEQ_CD_PROV = 0x2
STATE_SWEEP = 3
STATE_CLOCK = 4
STATE_TRACK = 8
STATE_HOLD = 0x40
CDEST_BUSY = 0x1
TIMING_HOLD = 0x2

# monitor window of the reset MON_CTRL, and a bound on the words to leave COARSE
# (tone window of 64 blocks at the reduced size, its latency and two hops)
MON_WINDOW_WORDS = 1024
COARSE_WORDS = 800
WATCHDOG_CYCLES = 400_000


def bits(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is not resolvable: {value}"
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Bench:
    """Random ADC traffic with gaps, a record of LLR words and of step commands."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.apb = ApbMaster(dut)
        self.sending = False
        self.words = 0
        self.cycle = 0
        self.steps = 0
        self.llr_words = []

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.s_adc_valid.value = 0
        dut.s_adc_data.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        cocotb.start_soon(self._driver())
        for _ in range(8):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self._monitor())

    async def _driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if self.sending and self.rng.random() < 0.7:
                dut.s_adc_valid.value = 1
                dut.s_adc_data.value = self.rng.getrandbits(4 * P * 8)
            else:
                dut.s_adc_valid.value = 0

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog"
            if bits(dut.s_adc_valid):
                self.words += 1
            if bits(dut.m_clk_step_valid):
                self.steps += 1
            if bits(dut.m_llr_valid):
                self.llr_words.append((self.words, bits(dut.m_llr_mode), bits(dut.m_llr_data)))

    async def send(self, count):
        target = self.words + count
        self.sending = True
        while self.words < target:
            await RisingEdge(self.dut.clk)
        self.sending = False

    async def read(self, addr):
        data, error = await self.apb.read(addr)
        assert not error, f"read of {addr:#05x} refused"
        return data

    async def commit(self, writes):
        for addr, value in writes:
            _, error = await self.apb.write(addr, value)
            assert not error
        _, error = await self.apb.write(ADDR_COMMIT, 1)
        assert not error
        while (await self.read(ADDR_STATUS)) & STATUS_PENDING:
            await self.send(1)

    async def until_state(self, states, limit):
        """Send words in small steps until SEQ_STATE[3:0] is in states."""
        start = self.words
        while self.words - start < limit:
            state = await self.read(ADDR_SEQ_STATE)
            if state & 0xF in states:
                return state
            await self.send(5)
        raise AssertionError(f"SEQ_STATE not in {states} within {limit} words, last {state:#x}")


@cocotb.test()
async def id_register(dut):
    """ID reads the register model's value, and a write to it is refused and changes nothing."""
    bench = Bench(dut)
    await bench.start()
    await bench.send(20)
    assert await bench.read(ADDR_ID) == ID_VALUE
    for value in (0, 0xFFFF_FFFF, ID_VALUE ^ 0xFF):
        _, error = await bench.apb.write(ADDR_ID, value)
        assert error, f"write of {value:#x} to ID completed without PSLVERR"
        assert await bench.read(ADDR_ID) == ID_VALUE


@cocotb.test()
async def idle_after_reset(dut):
    """The sequencer is idle, the clock loop held and the monitor counts windows."""
    bench = Bench(dut)
    await bench.start()
    await bench.send(MON_WINDOW_WORDS + 400)

    state = await bench.read(ADDR_SEQ_STATE)
    assert state & 0xF == 0 and not state & STATE_HOLD, f"SEQ_STATE {state:#x} without ENABLE"
    assert bench.steps == 0, "step command with TIMING_CTRL.ENABLE clear and the sequencer idle"
    assert (await bench.read(ADDR_TIMING_STATUS)) & TIMING_HOLD, "loop not held after reset"
    assert await bench.read(ADDR_MON_WINDOWS) >= 1, "no monitor window reached the status word"
    assert any(data for _, _, data in bench.llr_words), "firmware scale gave only zero LLRs"


@cocotb.test()
async def provisioned_acquisition(dut):
    """CD_SET takes SEQ_CD, the loop runs from CLOCK, LLRs are zero until TRACK."""
    bench = Bench(dut)
    await bench.start()
    await bench.send(50)

    await bench.commit([(ADDR_SEQ_CD, 1000), (ADDR_SEQ_CTRL, SEQ_ENABLE | SEQ_CD_PROV)])
    block = await bench.read(ADDR_COMMIT_BLOCK)
    state = await bench.until_state({STATE_CLOCK}, 3 * COARSE_WORDS)
    assert not state & STATE_HOLD, "clock loop held in CLOCK"
    assert await bench.read(ADDR_SEQ_OWN_CD) == 1000, "CD_SET did not take SEQ_CD"

    # LLR word w belongs to block w // 10, and the LLRs are zero from the block
    # of the commit that sets ENABLE until TRACK
    await bench.send(300)
    assert (await bench.read(ADDR_SEQ_STATE)) & 0xF != STATE_TRACK
    before = bench.llr_words[: 10 * block]
    late = bench.llr_words[10 * block :]
    assert any(data for _, _, data in before), "firmware scale gave only zero LLRs"
    assert len(late) > 300, "too few LLR words after the enabling commit"
    first = next((index for index, entry in enumerate(late) if entry[2]), None)
    assert first is None, f"nonzero LLR word {10 * block + first} after the commit at block {block}"
    assert all(mode == 0 for _, mode, _ in late), "mode tag changed"
    assert not (await bench.read(ADDR_TIMING_STATUS)) & TIMING_HOLD, "loop held in CLOCK"


@cocotb.test()
async def sweep_started(dut):
    """Without CD_PROV the sequencer starts the CD estimator and holds the loop."""
    bench = Bench(dut)
    await bench.start()
    await bench.send(50)

    await bench.commit([(ADDR_SEQ_CTRL, SEQ_ENABLE)])
    state = await bench.until_state({STATE_SWEEP}, 3 * COARSE_WORDS)
    assert state & STATE_HOLD, "clock loop not held in SWEEP"
    busy = False
    for _ in range(10):
        await bench.send(10)
        busy = bool((await bench.read(ADDR_CDEST_STATUS)) & CDEST_BUSY)
        if busy:
            break
    assert busy, "CD estimator not started in SWEEP"
    steps = bench.steps
    await bench.send(200)
    assert bench.steps == steps, "step command while the sweep holds the loop"
    assert (await bench.read(ADDR_SEQ_STATE)) & 0xF == STATE_SWEEP
