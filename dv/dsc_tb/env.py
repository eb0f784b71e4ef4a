"""Top-level cocotb harness: clock, resets, ADC driver, bus monitors, watchdog."""

import random

import numpy as np
from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_model import fixed

CLOCK_NS = 2.5
ADC_W = 8


def start_clock(clk):
    return start_soon(Clock(clk, CLOCK_NS, unit="ns").start())


# weak levels read as the bits they resolve to
WEAK_LEVELS = str.maketrans("LH", "01")


def value_of(handle):
    # The bits are checked on the value's text, because is_resolvable of a wide
    # value builds one object per bit and took most of a bench's run time.
    value = handle.value
    bits = str(value).translate(WEAK_LEVELS)
    if not bits or bits.strip("01"):
        raise AssertionError(f"{handle._path} is unresolved: {value}")
    return int(bits, 2)


class GapPattern:
    """Decides, cycle by cycle, whether the ADC driver presents a word.

    kind is "none" (a word every cycle), "random" (a word with probability
    `density`) or "burst" (runs of 1 to `burst` words separated by 1 to
    `gap` idle cycles).
    """

    def __init__(self, kind="none", seed=0, density=0.6, burst=12, gap=6):
        if kind not in ("none", "random", "burst"):
            raise ValueError(f"unknown gap pattern {kind}")
        self.kind = kind
        self.rng = random.Random(seed)
        self.density = density
        self.burst = burst
        self.gap = gap
        self._run = 0
        self._idle = 0

    def send(self):
        if self.kind == "none":
            return True
        if self.kind == "random":
            return self.rng.random() < self.density
        if self._idle > 0:
            self._idle -= 1
            return False
        if self._run == 0:
            self._run = self.rng.randint(1, self.burst)
        self._run -= 1
        if self._run == 0:
            self._idle = self.rng.randint(1, self.gap)
        return True


def pack_adc(word, P):
    """ADC word (4, P) of signed samples to the s_adc_data integer."""
    return fixed.pack(np.asarray(word).reshape(4 * P), ADC_W)


class AdcDriver:
    """Presents ADC words on s_adc_valid and s_adc_data under a gap pattern.

    `limit` bounds the number of words presented, so a test can stop the
    stream before a chosen word, act on the registers, and raise it again.
    """

    def __init__(self, dut, P, gaps=None):
        self.dut = dut
        self.P = P
        self.gaps = gaps or GapPattern()
        self.words = []
        self.sent = 0
        self.limit = 0
        self.sent_cycles = []
        self.sent_times = []
        self.dut.s_adc_valid.value = 0
        self.dut.s_adc_data.value = 0
        self._task = None

    def start(self):
        self._task = start_soon(self._run())

    def extend(self, words):
        for w in words:
            self.words.append(pack_adc(w, self.P))

    def release(self, limit=None):
        self.limit = len(self.words) if limit is None else limit

    async def wait_sent(self, count):
        while self.sent < count:
            await RisingEdge(self.dut.clk)

    async def wait_idle(self):
        await self.wait_sent(min(self.limit, len(self.words)))

    async def _run(self):
        cycle = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycle += 1
            if self.sent < min(self.limit, len(self.words)) and self.gaps.send():
                self.dut.s_adc_valid.value = 1
                self.dut.s_adc_data.value = self.words[self.sent]
                self.sent += 1
                self.sent_cycles.append(cycle)
                self.sent_times.append(get_sim_time("ns"))
            else:
                self.dut.s_adc_valid.value = 0

    @property
    def busy(self):
        return self.sent < min(self.limit, len(self.words))


class BusMonitor:
    """Collects the words of one inter-unit bus on the ticks of its unit.

    The bus is registered at the unit's output and written only on its tick,
    so each word is seen exactly once, in the next cycle in which that tick is
    high. Only words with valid set are kept.
    """

    def __init__(self, tick, valid, first, epoch, data, count, width):
        self.tick = tick
        self.valid = valid
        self.first = first
        self.epoch = epoch
        self.data = data
        self.count = count
        self.width = width
        self.words = []
        self.times = []
        self.ticks = 0
        self.idle_cycles = 0

    def sample(self):
        if not value_of(self.tick):
            return False
        self.ticks += 1
        if not value_of(self.valid):
            return False
        parts = []
        for handle in self.data:
            re, im = fixed.unpack_complex(value_of(handle), self.count, self.width)
            parts.append(re + 1j * im)
        self.words.append((value_of(self.first), value_of(self.epoch), parts))
        self.times.append(get_sim_time("ns"))
        return True

    def clear(self):
        self.words = []
        self.times = []

    def first_flags(self):
        return np.array([w[0] for w in self.words], dtype=np.int64)

    def epochs(self):
        return np.array([w[1] for w in self.words], dtype=np.int64)

    def stream(self, index):
        if not self.words:
            return np.zeros((0, self.count), dtype=complex)
        return np.array([w[2][index] for w in self.words])


class DscEnv:
    """Harness around dsc_top: clock, both resets, ADC driver, FE and CD monitors."""

    def __init__(self, dut, P, N, gaps=None, watchdog_cycles=None):
        self.dut = dut
        self.P = P
        self.N = N
        self.adc = AdcDriver(dut, P, gaps)
        fe = dut.u_fe
        cd = dut.u_cd
        self.fe = BusMonitor(
            fe.tick, fe.m_fe_valid, fe.m_fe_first, fe.m_fe_epoch, [fe.m_fe_x, fe.m_fe_y], P, 10
        )
        self.cd = BusMonitor(
            cd.tick, cd.m_cd_valid, cd.m_cd_first, cd.m_cd_epoch, [cd.m_cd_x, cd.m_cd_y], P, 10
        )
        self.monitors = [self.fe, self.cd]
        self.watchdog_cycles = watchdog_cycles
        self.in_reset = False
        self.error = None
        self.cycle = 0
        self.reset_times = []

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst.value = 1
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
            getattr(dut, "s_apb_" + name).value = 0
        start_clock(dut.clk)
        self.adc.start()
        start_soon(self._monitor())
        await self.hard_reset(reset_cycles)

    async def hard_reset(self, cycles=8):
        """Hold rst for `cycles` cycles; ADC words presented meanwhile are dropped.

        Appends (first cycle with rst high, first cycle with rst low) in ns to
        reset_times, the times at which the driver presents words being
        comparable with them.
        """
        self.in_reset = True
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 1
        start = get_sim_time("ns")
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.reset_times.append((start, get_sim_time("ns")))
        self.in_reset = False

    def check(self):
        if self.error:
            raise AssertionError(self.error)

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset or value_of(dut.rst):
                for m in self.monitors:
                    m.idle_cycles = 0
                continue
            for m in self.monitors:
                if m.sample():
                    m.idle_cycles = 0
                elif self.adc.busy:
                    m.idle_cycles += 1
            if self.watchdog_cycles is not None and self.error is None:
                for m in self.monitors:
                    if m.idle_cycles > self.watchdog_cycles:
                        self.error = (
                            f"watchdog: no valid word on {m.valid._path} for "
                            f"{m.idle_cycles} cycles at cycle {self.cycle}"
                        )
                        raise AssertionError(self.error)
