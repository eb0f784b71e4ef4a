import os

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from dsc_model.chain import DscModel
from dsc_model.cd import word_latency
from dsc_model.regs import register_table
from dsc_tb.apb import ApbMaster
from dsc_tb.env import GapPattern
from dsc_tb.top import TopBench

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
OVL = N - 10 * P
LEAD = -(-OVL // P)
ADDR = {reg.name: reg.addr for reg in register_table(P, N)}

# word latencies from the unit specifications; a word is seen on the tick
# after the one that loads it
FE_LATENCY = 9
CD_LATENCY = word_latency(P, N)
FE_W = 10

STATUS_PENDING = 1
STATUS_BUSY = 2
STATUS_NAMES = [
    "FE_STAT_XII",
    "FE_STAT_XQQ",
    "FE_STAT_XIQ",
    "FE_STAT_YII",
    "FE_STAT_YQQ",
    "FE_STAT_YIQ",
    "FE_STAT_COUNT",
    "FE_POWER",
    "FE_GAIN",
]
GAIN_DELAY = 8


def adc_stimulus(rng, words):
    """Band-limited noise with a DC offset per lane, and a few full-scale words."""
    n = words * P
    out = np.zeros((4, n))
    for lane in range(4):
        white = rng.normal(size=n) + 1j * rng.normal(size=n)
        spectrum = np.fft.fft(white)
        f = np.fft.fftfreq(n)
        spectrum[np.abs(f) > 0.45] = 0
        out[lane] = np.real(np.fft.ifft(spectrum)) * rng.uniform(25, 45) + rng.uniform(-6, 6)
    x = np.clip(np.round(out), -128, 127).astype(np.int64)
    for _ in range(max(1, words // 60)):
        w = rng.integers(0, words)
        x[:, w * P : (w + 1) * P] = rng.choice([-128, 127], size=(4, P))
    return x.reshape(4, words, P).transpose(1, 0, 2)


def fe_config(rng):
    """A random front-end set: random enables, moderate coefficients, short statistics windows."""
    skew = 0
    for lane in range(4):
        skew |= (int(rng.integers(-32, 32)) & 0x3F) << (8 * lane)
    regs = {
        "FE_CTRL": 0x000F_0000 & (int(rng.integers(5, 10)) << 16)
        | (int(rng.integers(0, 8)) << 8)
        | int(rng.integers(0, 16)),
        "FE_SKEW": skew,
        "FE_GAIN_X": int(rng.integers(0x0C00, 0x1400)),
        "FE_GAIN_Y": int(rng.integers(0x0C00, 0x1400)),
        "FE_AGC_TARGET": int(rng.integers(0x0800, 0x1400)) | (int(rng.integers(0x0800, 0x1400)) << 16),
        "FE_STAT_CTRL": int(rng.integers(2, 6)),
    }
    for pol in "XY":
        regs[f"FE_IQ_{pol}A"] = int(rng.integers(0x3800, 0x4800))
        regs[f"FE_IQ_{pol}B"] = int(rng.integers(0x3800, 0x4800))
        regs[f"FE_IQ_{pol}C"] = int(rng.integers(-0x800, 0x800)) & 0xFFFF
    return regs


def cd_config(rng, max_cd):
    value = int(rng.integers(-max_cd, max_cd + 1))
    delta = int(rng.integers(-N // 16, N // 16 + 1))
    return {"CD_VALUE": value & 0x3FFFF, "CD_DELTA": delta & 0xFFF}


class Segment:
    """ADC words accepted between resets, the commits latched in them, and the output seen.

    A segment starts at the first cycle in which words count again after a
    reset (in ns, on the driver's time base) and ends where the next reset
    starts dropping words.
    """

    def __init__(self, start_time, regs0):
        self.start_time = start_time
        self.end_time = None
        self.configs = {0: dict(regs0)}
        self.status_reads = []


class TopCd(TopBench):
    SEGMENT = Segment
    SETTLE = 6

    def __init__(self, dut, gaps):
        super().__init__(dut, P, N, gaps, watchdog_cycles=40 * (FE_LATENCY + CD_LATENCY))

    async def start(self):
        await self.env.start()
        self.apb = ApbMaster(self.dut)
        self.segments.append(Segment(self.env.reset_times[-1][1], self.committed))

    async def commit_at(self, block, changes):
        """Commit `changes` so that they take effect at `block` of the current segment."""
        for name, value in changes.items():
            await self.write(name, value)
            self.shadow[name] = value
        latch = 10 * block - LEAD
        base = self.first_index()
        self.env.adc.release(base + latch)
        status = await self.read("STATUS")
        while status & (STATUS_PENDING | STATUS_BUSY):
            assert self.segment_word() < latch, f"commit for block {block}: previous commit still busy"
            status = await self.read("STATUS")
        await self.hold_at(latch)
        await self.write("COMMIT", 1)
        self.env.adc.release()
        self.segments[-1].configs[block] = dict(self.shadow)
        self.committed = dict(self.shadow)
        await self.env.adc.wait_sent(base + latch + 1)
        for _ in range(6):
            await RisingEdge(self.dut.clk)
        got = await self.read("COMMIT_BLOCK")
        assert got == block, f"COMMIT_BLOCK reads {got}, expected {block}"

    async def read_status(self):
        """Hold the stream and read the front-end status registers."""
        word = self.segment_word()
        await self.hold_at(word)
        values = {name: await self.read(name) for name in STATUS_NAMES}
        self.segments[-1].status_reads.append((word, values))
        self.env.adc.release()

    async def hard_reset_under_traffic(self, cycles):
        """rst for `cycles` cycles while the driver keeps sending."""
        self.env.adc.release()
        await self.env.hard_reset(cycles)
        # let a few words through after the release, then hold for the next commit
        self.env.adc.release(self.env.adc.sent + 2)
        start, end = self.env.reset_times[-1]
        self.restart_segments(start, end)

    async def finish(self):
        self.env.adc.release()
        await self.env.adc.wait_idle()
        for _ in range(20):
            await RisingEdge(self.dut.clk)
        self.env.check()

    def compare(self, log):
        model = DscModel(P, N)
        words = np.array(self.all_words)
        sent = np.array(self.env.adc.sent_times)
        fe_times = np.array(self.env.fe.times)
        cd_times = np.array(self.env.cd.times)
        checked = 0
        for k, seg in enumerate(self.segments):
            end = seg.end_time if seg.end_time is not None else np.inf
            lo = int(np.searchsorted(sent, seg.start_time, side="left"))
            hi = int(np.searchsorted(sent, end, side="left"))
            adc = words[lo:hi]
            out = model.run(adc, seg.configs)
            count = len(adc)
            # outputs of a segment are seen after it starts and before the next starts
            next_start = self.segments[k + 1].start_time if k + 1 < len(self.segments) else np.inf
            f0, f1 = np.searchsorted(fe_times, [seg.start_time, next_start])
            c0, c1 = np.searchsorted(cd_times, [seg.start_time, next_start])
            fe = self.env.fe.words[f0:f1]
            cd = self.env.cd.words[c0:c1]
            ended_by_reset = seg.end_time is not None
            if not ended_by_reset:
                expect_fe = max(0, count - FE_LATENCY - 1)
                assert len(fe) == expect_fe, f"segment {k}: {len(fe)} FE words seen, {expect_fe} expected"
            assert len(fe) <= count, f"segment {k}: more FE words than ADC words"
            compare_bus(f"segment {k} FE", fe, out.fe_x, out.fe_y, out.fe_first, out.fe_epoch)
            if not ended_by_reset:
                expect_cd = max(0, min(len(out.cd_x), count - FE_LATENCY - CD_LATENCY - 2))
                assert len(cd) == expect_cd, f"segment {k}: {len(cd)} CD words seen, {expect_cd} expected"
            assert len(cd) <= len(out.cd_x), f"segment {k}: more CD words than complete blocks"
            compare_bus(f"segment {k} CD", cd, out.cd_x, out.cd_y, out.cd_first, out.cd_epoch)
            for word, values in seg.status_reads:
                want = expected_status(out, word)
                for name in STATUS_NAMES:
                    assert values[name] == want[name], (
                        f"segment {k} after {word} words: {name} reads 0x{values[name]:08x}, "
                        f"expected 0x{want[name]:08x}"
                    )
            log.info(
                "segment %d: %d ADC words, %d FE and %d CD words exact, commits at blocks %s",
                k, count, len(fe), len(cd), sorted(seg.configs),
            )
            checked += len(cd)
        assert checked > 0, "no CD word was compared"


def expected_status(out, words):
    """Front-end status registers after `words` ADC words have entered."""
    want = {name: 0 for name in STATUS_NAMES}
    done = [w for w in out.extra["fe_stats"] if w["write_word"] <= words - 1]
    if done:
        last = done[-1]
        for name in STATUS_NAMES[:6] + ["FE_POWER"]:
            want[name] = last[name] & 0xFFFF_FFFF
        want["FE_STAT_COUNT"] = last["count"]
    gain_word = words - 1 - GAIN_DELAY
    if gain_word >= 0:
        gx, gy = out.extra["fe_gain"][gain_word]
        want["FE_GAIN"] = (int(gy) << 16) | int(gx)
    else:
        want["FE_GAIN"] = 0x1000_1000
    return want


def compare_bus(label, seen, x, y, first, epoch):
    for j, (f, e, (sx, sy)) in enumerate(seen):
        assert f == first[j], f"{label} word {j}: first {f}, expected {first[j]}"
        assert e == epoch[j], f"{label} word {j}: epoch {e}, expected {epoch[j]}"
        for pol, got, want in (("x", sx, x[j]), ("y", sy, y[j])):
            bad = np.flatnonzero(got != want)
            if bad.size:
                i = bad[0]
                raise AssertionError(
                    f"{label} word {j} {pol}: {bad.size} samples differ, first at {i}: "
                    f"seen {got[i]}, expected {want[i]}"
                )


# a commit is held until its block has passed the whole chain (COMMIT_HOLD,
# 137 words at 16/256 and 129 at 160/2048), so commits are 15 blocks apart
COMMIT_SPACING = 15


def gaps_for(kind):
    return GapPattern(kind, seed=SEED, density=0.55, burst=14, gap=5)


def max_cd():
    return 25_000


async def commits(dut, gaps, seed):
    rng = np.random.default_rng(seed)
    top = TopCd(dut, gaps)
    await top.start()
    top.add_words(adc_stimulus(rng, 10 * 57))
    await top.commit_at(2, {**cd_config(rng, max_cd()), **fe_config(rng)})
    await top.env.adc.wait_sent(10 * 6 + 3)
    await top.read_status()
    await top.commit_at(2 + COMMIT_SPACING, cd_config(rng, max_cd()))
    await top.env.adc.wait_sent(10 * 20 + 7)
    await top.read_status()
    await top.commit_at(2 + 2 * COMMIT_SPACING, fe_config(rng))
    await top.commit_at(2 + 3 * COMMIT_SPACING, {**cd_config(rng, max_cd()), "FE_CTRL": 0x0008_0600})
    await top.env.adc.wait_sent(10 * 51)
    await top.read_status()
    await top.finish()
    top.compare(dut._log)


@cocotb.test()
async def commits_under_traffic(dut):
    """FE and CD words exact across commits of CD and front-end fields, with random gaps."""
    await commits(dut, gaps_for("random"), SEED)


@cocotb.test()
async def commits_back_to_back(dut):
    """The same with a word in every cycle."""
    await commits(dut, GapPattern("none"), SEED + 3)


@cocotb.test()
async def hard_reset_under_traffic(dut):
    """Hardware reset in mid-traffic: both sides exact, the second from reset values."""
    rng = np.random.default_rng(SEED + 1)
    top = TopCd(dut, gaps_for("burst"))
    await top.start()
    top.add_words(adc_stimulus(rng, 10 * 32))
    await top.commit_at(2, {**cd_config(rng, max_cd()), **fe_config(rng)})
    await top.env.adc.wait_sent(10 * 12 + int(rng.integers(0, 10)))
    await top.hard_reset_under_traffic(cycles=int(rng.integers(4, 12)))
    await top.commit_at(1, cd_config(rng, max_cd()))
    await top.finish()
    top.compare(dut._log)


@cocotb.test()
async def soft_reset_under_traffic(dut):
    """Soft reset in mid-traffic, with a commit in the first cycle after its release."""
    rng = np.random.default_rng(SEED + 2)
    top = TopCd(dut, gaps_for("random"))
    await top.start()
    top.add_words(adc_stimulus(rng, 10 * 32))
    await top.commit_at(2, {**cd_config(rng, max_cd()), **fe_config(rng)})
    await top.env.adc.wait_sent(10 * 12 + int(rng.integers(0, 10)))
    await top.soft_reset(int(rng.integers(4, 12)), commit_after=cd_config(rng, max_cd()))
    await top.finish()
    top.compare(dut._log)


def fe_config_saturating(rng):
    """Front-end set whose IQ coefficients and gains drive the FE bus into saturation."""
    regs = fe_config(rng)
    regs["FE_CTRL"] = (regs["FE_CTRL"] & ~0xF) | 0x7
    for pol in "XY":
        regs[f"FE_IQ_{pol}A"] = int(rng.choice([0x7FFF, 0x8000, 0x6000]))
        regs[f"FE_IQ_{pol}B"] = int(rng.choice([0x7FFF, 0x8000, 0x6000]))
        regs[f"FE_IQ_{pol}C"] = int(rng.choice([0x7FFF, 0x8000, 0x3000]))
        regs[f"FE_GAIN_{pol}"] = int(rng.integers(0x3000, 0x8000))
    return regs


def saturated_share(top):
    """Share of FE components at either end of the FE range, from the model."""
    seg = top.segments[0]
    lo = int(np.searchsorted(np.array(top.env.adc.sent_times), seg.start_time, side="left"))
    out = DscModel(P, N).run(np.array(top.all_words)[lo:], seg.configs)
    parts = []
    for bus in (out.fe_x, out.fe_y):
        bus = np.asarray(bus)
        parts += [bus.real.ravel(), bus.imag.ravel()] if np.iscomplexobj(bus) else [bus.ravel()]
    values = np.concatenate(parts)
    limit = 1 << (FE_W - 1)
    return float(np.mean((values >= limit - 1) | (values <= -limit)))


@cocotb.test()
async def front_end_saturation(dut):
    """FE and CD words exact while the IQ correction and gain saturate the FE bus."""
    rng = np.random.default_rng(SEED + 4)
    top = TopCd(dut, gaps_for("random"))
    await top.start()
    top.add_words(adc_stimulus(rng, 10 * 30))
    await top.commit_at(2, fe_config_saturating(rng))
    await top.commit_at(2 + COMMIT_SPACING, fe_config_saturating(rng))
    await top.env.adc.wait_sent(10 * 28)
    await top.finish()
    top.compare(dut._log)
    share = saturated_share(top)
    dut._log.info("saturated FE components: %.3f", share)
    assert share > 0.01, f"only {share:.4f} of FE components saturated, the test does not reach saturation"
