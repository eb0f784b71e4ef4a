import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_model import cd, fixed
from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
W = 10
ROW = N // 8
OVL = N - 10 * P
LEAD = -(-OVL // P)
C, E = cd.row_completion(P, N)
WORD_DELAY = 4


class PairBench:
    def __init__(self, dut, seed, density=0.6):
        self.dut = dut
        self.rng = random.Random(seed)
        self.density = density
        self.words = []
        self.epochs = []
        self.sent = 0
        self.ticks = 0
        self.rows = []
        self.out = []

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.tick.value = 0
        dut.s_valid.value = 0
        dut.s_epoch.value = 0
        dut.s_data.value = 0
        start_clock(dut.clk)
        cocotb.start_soon(self._monitor())
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst.value = 0

    def stream(self, rng, count):
        """Random full-range samples, and an epoch per word that changes now and then."""
        epoch = 0
        for _ in range(count):
            re = rng.integers(-512, 512, P)
            im = rng.integers(-512, 512, P)
            self.words.append(re + 1j * im)
            if rng.random() < 0.08:
                epoch = (epoch + int(rng.integers(1, 4))) % 4
            self.epochs.append(epoch)

    async def drive(self, count=None):
        dut = self.dut
        end = len(self.words) if count is None else self.sent + count
        while self.sent < end:
            await RisingEdge(dut.clk)
            if self.rng.random() < self.density:
                word = self.words[self.sent]
                dut.tick.value = 1
                dut.s_valid.value = 1
                dut.s_epoch.value = self.epochs[self.sent]
                dut.s_data.value = fixed.pack_complex(word.real.astype(np.int64), word.imag.astype(np.int64), W)
                self.sent += 1
            else:
                dut.tick.value = 0
        await RisingEdge(dut.clk)
        dut.tick.value = 0

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if value_of(dut.rst) or not value_of(dut.tick):
                continue
            k = self.ticks
            self.ticks += 1
            if value_of(dut.row_valid):
                re, im = fixed.unpack_complex(value_of(dut.row_data), ROW, W)
                self.rows.append((k, value_of(dut.row_index), value_of(dut.row_epoch), re + 1j * im))
            if value_of(dut.m_valid):
                re, im = fixed.unpack_complex(value_of(dut.m_data), P, W)
                self.out.append((k, value_of(dut.m_first), value_of(dut.m_epoch), re + 1j * im))

    def reset_record(self):
        self.words = []
        self.epochs = []
        self.sent = 0
        self.ticks = 0
        self.rows = []
        self.out = []


def block_epoch(epochs, b):
    return 0 if b == 0 else epochs[10 * b - LEAD]


def check(bench, log):
    """Rows and output words against the stream: positions, markers, epochs, contents."""
    samples = np.concatenate(bench.words)
    count = len(bench.words)
    padded = np.concatenate([np.zeros(OVL, complex), samples])

    # framer rows, in order, on words 10b + E_j
    expected_rows = []
    for b in range(count // 10 + 1):
        for j in range(8):
            k = 10 * b + E[j] + 1
            if k < count:
                expected_rows.append((k, b, j))
    assert len(bench.rows) == len(expected_rows), (
        f"{len(bench.rows)} framer rows seen, {len(expected_rows)} expected"
    )
    for (k, row, epoch, data), (want_k, b, j) in zip(bench.rows, expected_rows):
        assert (k, row) == (want_k, j), f"row {row} on word {k}, expected row {j} of block {b} on word {want_k}"
        assert epoch == block_epoch(bench.epochs, b), f"block {b} row {j}: epoch {epoch}"
        start = 10 * P * b + j * ROW
        want = padded[start : start + ROW]
        bad = np.flatnonzero(data != want)
        assert not bad.size, f"block {b} row {j}: {bad.size} samples differ, first lane {bad[0]}"

    # deframer words: the input stream delayed by OVL/2 samples
    delayed = np.concatenate([np.zeros(OVL // 2, complex), samples])
    expect_words = count - WORD_DELAY - 1
    assert len(bench.out) == expect_words, f"{len(bench.out)} output words, {expect_words} expected"
    for w, (k, first, epoch, data) in enumerate(bench.out):
        assert k == w + WORD_DELAY + 1, f"output word {w} seen on word {k}, expected {w + WORD_DELAY + 1}"
        assert first == int(w % 10 == 0), f"output word {w}: first {first}"
        assert epoch == block_epoch(bench.epochs, w // 10), f"output word {w}: epoch {epoch}"
        want = delayed[w * P : (w + 1) * P]
        bad = np.flatnonzero(data != want)
        if bad.size:
            i = bad[0]
            raise AssertionError(
                f"output word {w}: {bad.size} samples differ, first element {i}: seen {data[i]}, expected {want[i]}"
            )
    log.info(
        "%d words in, %d framer rows and %d output words exact; no sample lost or duplicated",
        count, len(bench.rows), len(bench.out),
    )


@cocotb.test()
async def stream_with_gaps(dut):
    """A long stream with random tick gaps passes through framer and deframer unchanged."""
    rng = np.random.default_rng(SEED)
    bench = PairBench(dut, SEED)
    await bench.start()
    bench.stream(rng, 10 * (12 if N == 2048 else 30) + 7)
    await bench.drive()
    check(bench, dut._log)


@cocotb.test()
async def reset_mid_stream(dut):
    """After a reset in mid-block the overlap of block 0 is zero and the stream restarts cleanly."""
    rng = np.random.default_rng(SEED + 5)
    bench = PairBench(dut, SEED + 5, density=0.8)
    await bench.start()
    bench.stream(rng, 10 * 4 + 3)
    await bench.drive()
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    dut.tick.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.tick.value = 0
    dut.rst.value = 0
    bench.reset_record()
    bench.stream(rng, 10 * 6 + 5)
    await bench.drive()
    check(bench, dut._log)
