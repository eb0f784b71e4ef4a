import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_model import fft, fixed
from dsc_tb.env import start_clock, value_of

N = int(os.environ.get("DSC_N", "256"))
INVERSE = os.environ.get("DSC_FFT_DIR", "forward") == "inverse"
SEED = int(os.environ.get("DSC_SEED", "1"))
M = N // 8
IN_W = 14 if INVERSE else 10
OUT_W = 10 if INVERSE else 14
TAG_W = 4
SF, SI = fft.scale_exponents(N)
LATENCY = {256: 16, 512: 16, 1024: 19, 2048: 19}[N] + (1 if INVERSE else 0)

# error bounds against numpy.fft, output LSB per component
BOUND = {(False, 256): 5.25, (False, 2048): 6.75, (True, 256): 1.5, (True, 2048): 1.5}
WORST = {(False, 256): 13.5, (False, 2048): 44.6, (True, 256): 3.4, (True, 2048): 6.2}
# inputs within this amplitude never saturate the forward transform
NO_SAT = {256: 90, 2048: 22}


def transform(block):
    """Model output rows in emission order for one input block (8, M) complex."""
    re = block.real.astype(np.int64)
    im = block.imag.astype(np.int64)
    if INVERSE:
        out_r, out_i = fft.inverse(re, im, N, IN_W, OUT_W)
        order = list(range(8))
    else:
        out_r, out_i = fft.forward(re, im, N, IN_W, OUT_W)
        order = list(fft.BITREV3)
    return order, [out_r[k] + 1j * out_i[k] for k in order]


def reference(block):
    """numpy.fft of the integer input, scaled as the specification states, in row layout."""
    if INVERSE:
        X = fft.rows_to_bins(block)
        x = np.fft.ifft(X) * N / 2**SI
        return x.reshape(8, M)
    x = block.reshape(N)
    return fft.bins_to_rows(np.fft.fft(x) / 2**SF)


def random_block(rng, rms=64.0, band=1.0):
    """A block of the transform's input kind, with components of the given RMS."""
    if not INVERSE:
        spec = rng.normal(size=N) + 1j * rng.normal(size=N)
        f = np.fft.fftfreq(N)
        spec[np.abs(f) > band / 2] = 0
        x = np.fft.ifft(spec)
        x *= rms / np.sqrt(np.mean(x.real**2 + x.imag**2) / 2)
        lim = (1 << (IN_W - 1)) - 1
        x = np.clip(np.round(x.real), -lim, lim) + 1j * np.clip(np.round(x.imag), -lim, lim)
        return x.reshape(8, M)
    # a forward output times a response of unit magnitude
    t = rng.normal(size=N) * rms + 1j * rng.normal(size=N) * rms
    t = np.clip(np.round(t.real), -511, 511) + 1j * np.clip(np.round(t.imag), -511, 511)
    fr, fi = fft.forward(t.real.astype(np.int64).reshape(8, M), t.imag.astype(np.int64).reshape(8, M), N)
    X = (fr + 1j * fi) * np.exp(2j * np.pi * rng.random((8, M)))
    lim = (1 << (IN_W - 1)) - 1
    return np.clip(np.round(X.real), -lim, lim) + 1j * np.clip(np.round(X.imag), -lim, lim)


def edge_blocks(rng):
    """Named edge inputs and whether the specification's worst-case bound covers them."""
    lim = (1 << (IN_W - 1)) - 1
    n = np.arange(N)
    amp = NO_SAT[N]
    cases = [
        ("zeros", np.zeros(N, complex), True),
        ("impulse", np.eye(N)[int(rng.integers(N))] * lim, True),
        ("negative impulse", -np.eye(N)[0] * (lim + 1), True),
        ("full-scale positive", np.full(N, lim + 1j * lim), False),
        ("full-scale negative", np.full(N, -(lim + 1) - 1j * (lim + 1)), False),
        ("full-scale random", rng.choice([-(lim + 1), lim], N) + 1j * rng.choice([-(lim + 1), lim], N), False),
        ("alternating", amp * (-1.0) ** n + 1j * amp * (-1.0) ** (n // 2), True),
        ("tone on bin", np.round(amp * np.exp(2j * np.pi * 5 * n / N)), True),
        ("tone between bins", np.round(amp * np.exp(-2j * np.pi * 17.4 * n / N)), True),
        ("full-scale tone", np.round(lim * np.exp(2j * np.pi * 3 * n / N)), False),
    ]
    out = []
    for name, x, bounded in cases:
        if INVERSE:
            out.append((name, fft.bins_to_rows(x), bounded))
        else:
            out.append((name, x.reshape(8, M), bounded))
    return out


class FftBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rows = []
        self.sent = 0
        self.seen = []
        self.tick_count = 0
        self.taken_ticks = []
        self.tick_density = 0.7
        self.idle_density = 0.15

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.tick.value = 0
        dut.s_valid.value = 0
        dut.s_tag.value = 0
        dut.s_data.value = 0
        start_clock(dut.clk)
        cocotb.start_soon(self._monitor())
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.tick.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
        dut.rst.value = 0

    def queue(self, block, tag):
        # the inverse takes its rows in the forward transform's emission order
        for t in range(8):
            r = fft.BITREV3[t] if INVERSE else t
            data = fixed.pack_complex(block[r].real.astype(np.int64), block[r].imag.astype(np.int64), IN_W)
            self.rows.append((data, tag))

    async def drive(self):
        dut = self.dut
        while self.sent < len(self.rows):
            await RisingEdge(dut.clk)
            tick = self.rng.random() < self.tick_density
            dut.tick.value = int(tick)
            if tick and self.rng.random() >= self.idle_density:
                data, tag = self.rows[self.sent]
                dut.s_valid.value = 1
                dut.s_data.value = data
                dut.s_tag.value = tag
                self.sent += 1
            else:
                dut.s_valid.value = 0
                dut.s_data.value = 0
        await RisingEdge(dut.clk)
        dut.s_valid.value = 0
        for _ in range(3 * LATENCY):
            dut.tick.value = 1
            await RisingEdge(dut.clk)
        dut.tick.value = 0

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if value_of(dut.rst) or not value_of(dut.tick):
                continue
            self.tick_count += 1
            if value_of(dut.s_valid):
                self.taken_ticks.append(self.tick_count)
            if value_of(dut.m_valid):
                re, im = fixed.unpack_complex(value_of(dut.m_data), M, OUT_W)
                self.seen.append((self.tick_count, value_of(dut.m_row), value_of(dut.m_tag), re + 1j * im))


def check_outputs(bench, blocks, log):
    """Every output row against the model, its row, tag and release tick."""
    expected = []
    for b, (block, tag) in enumerate(blocks):
        order, rows = transform(block)
        for j in range(8):
            release = 8 * b + j + 7
            expected.append((b, order[j], tag, rows[j], release))
    count = 8 * (len(blocks) - 1)
    assert len(bench.seen) >= count, f"{len(bench.seen)} output rows, at least {count} expected"
    assert len(bench.seen) <= 8 * len(blocks) + 1, f"{len(bench.seen)} output rows, too many"
    for i in range(count):
        tick, row, tag, data = bench.seen[i]
        b, want_row, want_tag, want, release = expected[i]
        assert row == want_row, f"output {i} (block {b}): m_row {row}, expected {want_row}"
        assert tag == want_tag, f"output {i} (block {b}): m_tag {tag}, expected {want_tag}"
        want_tick = bench.taken_ticks[release] + LATENCY
        assert tick == want_tick, f"output {i} (block {b}): on tick {tick}, expected {want_tick}"
        bad = np.flatnonzero(data != want)
        if bad.size:
            k = bad[0]
            raise AssertionError(
                f"block {b} row {row}: {bad.size} lanes differ from the model, first lane {k}: "
                f"seen {data[k]}, expected {want[k]}"
            )
    log.info("%d output rows exact against the model, with rows, tags and latency", count)
    return count // 8


def numpy_error(block):
    order, rows = transform(block)
    ref = reference(block)
    worst = 0.0
    for j, k in enumerate(order):
        d = rows[j] - ref[k]
        worst = max(worst, np.abs(d.real).max(), np.abs(d.imag).max())
    return worst, ref


def twiddle_allowance(ref):
    layers = len(fft.radices(M))
    sigma = np.sqrt(np.mean(ref.real**2 + ref.imag**2) / 2)
    return 7 * np.sqrt(2 * layers * sigma**2 * 2.0**-22 / 3)


@cocotb.test()
async def random_blocks(dut):
    """Band-limited and white noise at RMS up to 64 LSB: exact and within the numpy bound."""
    rng = np.random.default_rng(SEED)
    bench = FftBench(dut, SEED)
    await bench.start()
    blocks = []
    count = 48 if N <= 256 else 8
    for b in range(count):
        rms = float(rng.uniform(8, 64))
        band = float(rng.choice([1.0, 0.55, 0.3]))
        blocks.append((random_block(rng, rms, band), b % (1 << TAG_W)))
    blocks.append((np.zeros((8, M), complex), 0))
    for block, tag in blocks:
        bench.queue(block, tag)
    await bench.drive()
    check_outputs(bench, blocks, dut._log)
    bound = BOUND[(INVERSE, N)]
    worst = max(numpy_error(block)[0] for block, _ in blocks[:-1])
    dut._log.info("largest error against numpy.fft: %.3f LSB (bound %.2f)", worst, bound)
    assert worst <= bound, f"error {worst:.3f} LSB against numpy.fft exceeds {bound}"


@cocotb.test()
async def edge_inputs(dut):
    """Zeros, impulses, full-scale, alternating and tones: exact; bounded where no saturation."""
    rng = np.random.default_rng(SEED + 7)
    bench = FftBench(dut, SEED + 7)
    await bench.start()
    cases = edge_blocks(rng)
    blocks = [(block, i % (1 << TAG_W)) for i, (_, block, _) in enumerate(cases)]
    blocks.append((np.zeros((8, M), complex), 0))
    for block, tag in blocks:
        bench.queue(block, tag)
    await bench.drive()
    check_outputs(bench, blocks, dut._log)
    for name, block, bounded in cases:
        if not bounded:
            continue
        worst, ref = numpy_error(block)
        limit = WORST[(INVERSE, N)] + twiddle_allowance(ref)
        dut._log.info("%s: error %.3f LSB against numpy.fft (limit %.2f)", name, worst, limit)
        assert worst <= limit, f"{name}: error {worst:.3f} LSB exceeds {limit:.2f}"


@cocotb.test()
async def reset_mid_block(dut):
    """A reset in mid-block drops the rows in flight; the next rows start a new block."""
    rng = np.random.default_rng(SEED + 11)
    bench = FftBench(dut, SEED + 11)
    await bench.start()
    first = [(random_block(rng), 1), (random_block(rng), 2), (random_block(rng), 3)]
    for block, tag in first:
        bench.queue(block, tag)
    bench.rows = bench.rows[: 8 * 2 + 5]
    await bench.drive()
    seen_before = len(bench.seen)
    assert seen_before >= 8, "no block left the transform before the reset"
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    dut.tick.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    bench.seen = []
    bench.taken_ticks = []
    bench.tick_count = 0
    bench.rows = []
    bench.sent = 0
    blocks = [(random_block(rng), 5 + b) for b in range(3)] + [(np.zeros((8, M), complex), 0)]
    for block, tag in blocks:
        bench.queue(block, tag)
    await bench.drive()
    check_outputs(bench, blocks, dut._log)
