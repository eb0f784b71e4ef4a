import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from dsc_tb.apb import ApbMaster
from tb_top_llr import PORT_TO_LLR_CYCLES

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))

# chain latency in words and commit lead, from the tables of architecture.rst and interface.rst
CHAIN_LATENCY = {(16, 256): 127, (160, 2048): 122}[(P, N)]
LEAD = {(16, 256): 6, (160, 2048): 3}[(P, N)]

ADDR_CTRL = 0x008
ADDR_COMMIT = 0x00C
ADDR_STATUS = 0x010
ADDR_COMMIT_BLOCK = 0x014
ADDR_DEMAP_CTRL = 0x1E0
STATUS_BUSY = 0x2

LLR_W = 5
SYMS = P
WATCHDOG_CYCLES = 200_000


def bits(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is not resolvable: {value}"
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def llrs(data):
    out = []
    for index in range(4 * SYMS):
        raw = (data >> (LLR_W * index)) & 0x1F
        out.append(raw - 32 if raw & 0x10 else raw)
    return out


class Smoke:
    """ADC traffic with gaps and a cycle monitor of the rules of the LLR port."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.apb = ApbMaster(dut)
        self.density = 0.6
        self.sending = False
        self.srst = 0
        self.words = 0
        self.expected = {}
        self.ticked = set()
        self.llr_words = []
        self.errors = []
        self.cycle = 0
        self.last_llr = None
        self.reset_cycles = 0
        self.armed = False

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.s_adc_valid.value = 0
        dut.s_adc_data.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        cocotb.start_soon(self._driver())
        cocotb.start_soon(self._monitor())
        for _ in range(8):
            await RisingEdge(dut.clk)
        dut.rst.value = 0

    async def _driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if self.sending and self.rng.random() < self.density:
                dut.s_adc_valid.value = 1
                dut.s_adc_data.value = self.rng.getrandbits(4 * P * 8)
            else:
                dut.s_adc_valid.value = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog"
            rst = bits(dut.rst)

            # the word presented now counts unless either reset is in force in this cycle
            if rst or self.srst:
                self.words = 0
            elif bits(dut.s_adc_valid):
                self.expected[self.cycle + PORT_TO_LLR_CYCLES] = self.words >= CHAIN_LATENCY
                self.ticked.add(self.cycle + PORT_TO_LLR_CYCLES)
                self.words += 1

            # a write of CTRL takes effect at the end of its access cycle
            if bits(dut.s_apb_psel) and bits(dut.s_apb_penable) and bits(dut.s_apb_pready):
                if bits(dut.s_apb_pwrite) and bits(dut.s_apb_paddr) == ADDR_CTRL:
                    self.srst = bits(dut.s_apb_pwdata) & 1

            # state before the first reset is random, so checks start once it has cleared the pipelines
            self.reset_cycles = self.reset_cycles + 1 if rst else 0
            if self.reset_cycles >= 4:
                self.armed = True
            if not self.armed:
                continue
            if rst:
                self.last_llr = None
            else:
                for name in ("m_llr_valid", "m_clk_step_valid", "irq", "s_apb_pready"):
                    bits(getattr(dut, name))

            valid = bits(dut.m_llr_valid)
            want = self.expected.pop(self.cycle, False)
            if valid != want:
                self.error(f"m_llr_valid {valid}, expected {int(want)}")
            if bits(dut.m_clk_step_valid) and self.cycle not in self.ticked:
                self.error("m_clk_step_valid in a cycle that follows no tick")
            self.ticked.discard(self.cycle)

            if self.last_llr is not None:
                now = (bits(dut.m_llr_mode), bits(dut.m_llr_data))
                if not valid and now != self.last_llr:
                    self.error("LLR word changed without m_llr_valid")
            if valid:
                mode = bits(dut.m_llr_mode)
                data = bits(dut.m_llr_data)
                self.last_llr = (mode, data)
                self.llr_words.append((self.cycle, mode, data))
                values = llrs(data)
                if min(values) < -15:
                    self.error("LLR of -16")
                if mode not in (0, 1):
                    self.error(f"mode tag {mode}")
                if mode == 0 and any(values[4 * s + j] for s in range(SYMS) for j in (2, 3)):
                    self.error("QPSK word with a nonzero LLR 2 or 3")

    async def send(self, count):
        target = self.words + count
        self.sending = True
        while self.words < target:
            await RisingEdge(self.dut.clk)
        self.sending = False

    async def drain(self, cycles=8):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def check(self):
        assert not self.errors, "\n".join(self.errors)


@cocotb.test()
async def llr_port_rules(dut):
    """LLR valid per word across gaps, held data, QPSK zeros, format switch at a block."""
    smoke = Smoke(dut)
    await smoke.start()

    await smoke.send(30)
    await smoke.apb.write(ADDR_DEMAP_CTRL, 1)
    data, err = await smoke.apb.write(ADDR_COMMIT, 1)
    assert not err
    while True:
        status, _ = await smoke.apb.read(ADDR_STATUS)
        if status & STATUS_BUSY:
            break
        await smoke.send(1)
    block, _ = await smoke.apb.read(ADDR_COMMIT_BLOCK)
    dut._log.info("format switch at block %d", block)
    assert block >= 1

    await smoke.send(10 * block + CHAIN_LATENCY + 40 - smoke.words)
    await smoke.drain()
    smoke.check()

    # word numbers of the LLR words follow from their order
    count = len(smoke.llr_words)
    assert count == smoke.words - CHAIN_LATENCY, (count, smoke.words)
    modes = [mode for _, mode, _ in smoke.llr_words]
    assert modes == [0] * (10 * block) + [1] * (count - 10 * block), "mode tag not switched at the block"


@cocotb.test()
async def soft_reset_mid_traffic(dut):
    """No LLR word in the soft reset, and the count restarts from the first word after it."""
    smoke = Smoke(dut)
    await smoke.start()

    await smoke.send(CHAIN_LATENCY + 25)
    before = len(smoke.llr_words)
    await smoke.apb.write(ADDR_CTRL, 1)
    smoke.sending = True
    await smoke.drain(40)
    await smoke.apb.write(ADDR_CTRL, 0)
    smoke.sending = False
    after_reset = len(smoke.llr_words)
    dut._log.info("%d LLR words before the soft reset, %d after its start", before, after_reset - before)

    await smoke.send(CHAIN_LATENCY + 20)
    await smoke.drain()
    smoke.check()
    assert len(smoke.llr_words) - after_reset == smoke.words - CHAIN_LATENCY


@cocotb.test()
async def hard_reset_mid_traffic(dut):
    """Words taken before rst still leave in its first cycles, and none after, until the chain refills."""
    smoke = Smoke(dut)
    await smoke.start()

    await smoke.send(CHAIN_LATENCY + 25)
    smoke.sending = True
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    await smoke.drain(6)
    dut.rst.value = 0
    smoke.sending = False
    after_reset = len(smoke.llr_words)

    await smoke.send(CHAIN_LATENCY + 20)
    await smoke.drain()
    smoke.check()
    assert len(smoke.llr_words) - after_reset == smoke.words - CHAIN_LATENCY
