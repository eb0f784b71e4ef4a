import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_model import cd, fft, fixed
from dsc_model.chain import reset_values
from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
ROW = N // 8
LV = int(round(np.log2(ROW // 8)))
READY = 9 + LV
ANSWER = 5
COEF_W = 10
ONE = 1 << (COEF_W - 2)
PHASE_W = 14
PSI_W = 10


def config(value, delta, scale=None):
    regs = reset_values(N)
    regs["CD_VALUE"] = value & 0x3FFFF
    regs["CD_DELTA"] = delta & 0xFFF
    if scale is not None:
        regs["CD_SCALE"] = scale
    return regs


def config_list(rng):
    if N == 2048:
        fixed_cases = [(25_000, 0, None), (-25_000, 0, None), (25_000, 37, None), (-25_000, -300, None)]
    else:
        # field extremes: the largest CD, δ and scale the registers hold
        fixed_cases = [
            (131_071, 2047, None),
            (-131_072, -2048, None),
            (131_071, 5, 0xFFFF_FFFF),
            (-131_072, -1, 0xFFFF_FFFF),
            (3_125, 0, None),
        ]
    cases = [config(*c) for c in fixed_cases]
    for _ in range(3):
        cases.append(
            config(int(rng.integers(-131_072, 131_072)), int(rng.integers(-2048, 2048)), int(rng.integers(0, 1 << 32)))
        )
    return cases


def formula_bound(delta, magnitude):
    """Allowed error per component of h at every bin, in LSB of h.

    The phase term keeps the bound of its phase error and table. T adds half
    an LSB and the product one rounding, except where A is 1 (h is the phase
    term) or 0 (h is 0).
    """
    k = np.arange(N)
    fk = np.where(k < N // 2, k, k - N)
    turns = 2.0**-32 * (fk - delta) ** 2.0 + 9 * 2.0**-PHASE_W + 2.0 ** -(PSI_W + 1)
    phase = fft.bins_to_rows(0.5 + 2 * np.pi * ONE * turns)
    return np.where(magnitude == 0.0, 0.0, np.where(magnitude == 1.0, phase, phase + 1.0))


class CoefBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ticks = 0
        self.seen = []
        self.requests = []

    async def start(self, regs0):
        dut = self.dut
        for name in ("tick", "s_load", "s_load_epoch", "s_start", "s_req_valid", "s_req_row", "s_req_epoch"):
            getattr(dut, name).value = 0
        self.drive_cfg(regs0)
        dut.rst.value = 1
        start_clock(dut.clk)
        cocotb.start_soon(self._monitor())
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst.value = 0

    def drive_cfg(self, regs):
        self.dut.cfg_cd_value.value = regs["CD_VALUE"]
        self.dut.cfg_cd_scale.value = regs["CD_SCALE"]
        self.dut.cfg_cd_delta.value = regs["CD_DELTA"]

    async def run(self, schedule):
        """schedule: one dict of actions per tick. Ticks are spread with random idle cycles."""
        dut = self.dut
        for action in schedule:
            while True:
                await RisingEdge(dut.clk)
                if self.rng.random() < 0.7:
                    break
                dut.tick.value = 0
                dut.s_load.value = 0
                dut.s_start.value = 0
                dut.s_req_valid.value = 0
            dut.tick.value = 1
            load = action.get("load")
            dut.s_load.value = int(load is not None)
            if load is not None:
                self.drive_cfg(load[0])
                dut.s_load_epoch.value = load[1]
            dut.s_start.value = int(bool(action.get("start")))
            req = action.get("req")
            dut.s_req_valid.value = int(req is not None)
            if req is not None:
                dut.s_req_row.value = req[0]
                dut.s_req_epoch.value = req[1]
        await RisingEdge(dut.clk)
        dut.tick.value = 0

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if value_of(dut.rst) or not value_of(dut.tick):
                continue
            self.ticks += 1
            if value_of(dut.s_req_valid):
                self.requests.append((self.ticks, value_of(dut.s_req_row), value_of(dut.s_req_epoch)))
            if value_of(dut.m_valid):
                re, im = fixed.unpack_complex(value_of(dut.m_coef), ROW, COEF_W)
                self.seen.append((self.ticks, value_of(dut.m_row), value_of(dut.m_epoch), re, im))


def build_schedule(configs, rng):
    """Reset with set 0, then every further set loaded, prepared and used while the previous serves."""
    schedule = [{"start": True}]
    for _ in range(READY - 1):
        schedule.append({})
    by_epoch = {0: configs[0]}
    for i in range(1, len(configs) + 1):
        live = (i - 1) % 4
        for k in range(12):
            schedule.append({"req": (k if k < 8 else int(rng.integers(8)), live)})
        if i == len(configs):
            for k in range(8):
                schedule.append({"req": (k, live)})
            break
        epoch = i % 4
        schedule.append({"load": (configs[i], epoch), "req": (int(rng.integers(8)), live)})
        schedule.append({"req": (int(rng.integers(8)), live)})
        schedule.append({"start": True, "req": (int(rng.integers(8)), live)})
        for _ in range(READY - 1):
            schedule.append({"req": (int(rng.integers(8)), live)})
        by_epoch[epoch] = configs[i]
        # the new set, from its first tick of readiness, interleaved with the old one
        for k in range(16):
            use = epoch if k % 3 != 2 else live
            schedule.append({"req": (int(rng.integers(8)), use)})
        # the other set is about to be rewritten; only the new epoch from here
        for k in range(8):
            schedule.append({"req": (k, epoch)})
    schedule.extend({} for _ in range(ANSWER + 1))
    return schedule


@cocotb.test()
async def coefficient_sets(dut):
    """Every bin of every set against the model exactly and against the formula within its bound."""
    rng = np.random.default_rng(SEED)
    configs = config_list(rng)
    bench = CoefBench(dut, SEED)
    await bench.start(configs[0])
    schedule = build_schedule(configs, rng)
    await bench.run(schedule)

    # replay the schedule to know which set each request addresses
    epoch_regs = {0: configs[0]}
    loaded = None
    expected = []
    for action in schedule:
        if "load" in action:
            loaded = action["load"]
        if action.get("start") and loaded is not None:
            epoch_regs[loaded[1]] = loaded[0]
            loaded = None
        if "req" in action:
            row, epoch = action["req"]
            expected.append((row, epoch, epoch_regs[epoch]))

    assert len(bench.requests) == len(expected), "requests were not all driven"
    answers = {t: (row, epoch, re, im) for t, row, epoch, re, im in bench.seen}
    answer_ticks = sorted(answers)
    want_ticks = sorted(t + ANSWER for t, _, _ in bench.requests)
    assert answer_ticks == want_ticks, (
        f"{len(answer_ticks)} answers, {len(want_ticks)} expected; "
        f"first answers on ticks {answer_ticks[:6]}, expected {want_ticks[:6]}"
    )
    cache = {}
    checked = 0
    worst = 0.0
    for (t, _, _), (row, epoch, regs) in zip(bench.requests, expected):
        got_row, got_epoch, re, im = answers[t + ANSWER]
        assert got_row == row and got_epoch == epoch, (
            f"tick {t + ANSWER}: answer for row {got_row} epoch {got_epoch}, expected row {row} epoch {epoch}"
        )
        key = id(regs)
        if key not in cache:
            hr, hi = cd.coef_rows(N, regs)
            magnitude = cd.magnitude_exact(N, regs)
            exact = ONE * magnitude * cd.coef_exact(N, regs)
            delta = fixed.field(regs["CD_DELTA"], 0, 12, signed=True)
            cache[key] = (hr, hi, exact, formula_bound(delta, magnitude))
        hr, hi, exact, bound = cache[key]
        bad = np.flatnonzero((re != hr[row]) | (im != hi[row]))
        if bad.size:
            k2 = bad[0]
            raise AssertionError(
                f"row {row} epoch {epoch} CD_VALUE 0x{regs['CD_VALUE']:05x} CD_DELTA 0x{regs['CD_DELTA']:03x}: "
                f"{bad.size} lanes differ, first lane {k2} (bin {row + 8 * k2}): seen ({re[k2]}, {im[k2]}), "
                f"expected ({hr[row][k2]}, {hi[row][k2]})"
            )
        err = np.maximum(np.abs(re - exact[row].real), np.abs(im - exact[row].imag))
        ratio = float((err / np.maximum(bound[row], 1e-9)).max())
        worst = max(worst, ratio)
        assert ratio <= 1.0, f"row {row} epoch {epoch}: error against the formula beyond the stated bound"
        checked += 1
    rows_per_set = {}
    for (t, _, _), (row, epoch, regs) in zip(bench.requests, expected):
        rows_per_set.setdefault(id(regs), set()).add(row)
    assert all(len(rows) == 8 for rows in rows_per_set.values()), "a set was not read on every row"
    dut._log.info(
        "%d coefficient rows exact over %d sets; largest error %.2f of the formula bound", checked, len(configs), worst
    )
