import os

import cocotb
import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dsc_model import adapt as adapt_unit
from dsc_model import channel as ch
from dsc_model import demap as demap_unit
from dsc_model import eqchain, fixed
from dsc_model.regs import register_table
from dsc_tb.apb import ApbMaster
from dsc_tb.env import GapPattern, value_of
from dsc_tb.top import TopBench

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
OVL = N - 10 * P
LEAD = -(-OVL // P)
ADDR = {reg.name: reg.addr for reg in register_table(P, N)}
TIMING = eqchain.Timing(P, N)
FULL_SIZE = N == 2048
TEST_CD = 25_000.0 if FULL_SIZE else float(int(ch.max_cd_for_overlap(OVL) // 100) * 100)

# an LLR word leaves one cycle after the unit tick, which is two cycles
# after the ADC port
PORT_TO_LLR_CYCLES = 3
# register levels of the tick tree between the reset ports and the units
TICK_TREE_DEPTH = 2

STATUS_PENDING = 1
STATUS_BUSY = 2
EVT_EQ_REINIT = 1 << 2
EVT_CPR_SLIP = 1 << 3
LOOP_EVENTS = EVT_EQ_REINIT | EVT_CPR_SLIP
LOOP_STATUS = (
    "EQ_STATUS",
    "EQ_REINIT_COUNT",
    "EQ_SING_METRIC",
    "FOE_ESTIMATE",
    "FOE_FREQ",
    "CPR_SLIP_COUNT",
    "CPR_PHASE",
)
TAP_COMMANDS = {"WRITE": 1, "SNAP": 2, "INIT": 4}

# a hang shows as no LLR word for this many cycles while words are offered
WATCHDOG_CYCLES = 8 * TIMING.llr_offset + 400

# no test offers more than 2000 words, at a density of at least 0.4, plus
# its register accesses, so a test still running after 40,000 cycles hangs
TEST_TIMEOUT_US = 40_000 * 2.5 / 1000 * (10 if FULL_SIZE else 1)


def field(value):
    return int(value) & 0xFFFF_FFFF


def nco_word(offset_hz):
    return int(round(offset_hz * 2**20 / 32e9)) & 0xF_FFFF


def delta_word(offset_hz):
    bins = int(round(offset_hz * N / 64e9))
    return bins & 0xFFF


class Segment:
    """ADC words accepted between two resets and what was done to the block meanwhile."""

    def __init__(self, start_time, regs0):
        self.start_time = start_time
        self.end_time = None
        self.configs = {0: dict(regs0)}
        self.commands = []
        self.reads = []


class LlrMonitor:
    """Takes every LLR word at the port and checks the port rules cycle by cycle.

    m_llr_valid and m_clk_step_valid must be high only PORT_TO_LLR_CYCLES
    cycles after a cycle with an ADC word, m_llr_data and m_llr_mode may change
    only with m_llr_valid, and neither valid may be high while a reset has been
    held for more than the tick depth.
    """

    def __init__(self, dut):
        self.dut = dut
        self.words = []
        self.times = []
        self.adc_history = [0] * PORT_TO_LLR_CYCLES
        self.previous = None
        self.reset_cycles = 0
        self.srst_cycles = 0
        self.since_reset = 0
        self.error = None
        self.cycles = 0
        self.idle = 0
        self.back_to_back = 0
        self.last_valid = False
        self.steps = 0

    def fail(self, text):
        if self.error is None:
            self.error = f"cycle {self.cycles}: {text}"

    async def run(self, env):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycles += 1
            adc = int(dut.s_adc_valid.value) if dut.s_adc_valid.value.is_resolvable else 0
            rst = value_of(dut.rst)
            srst = value_of(dut.u_ctrl.srst)
            self.reset_cycles = self.reset_cycles + 1 if rst else 0
            self.srst_cycles = self.srst_cycles + 1 if srst else 0
            self.since_reset = 0 if rst or srst else self.since_reset + 1
            if rst or srst:
                self.idle = 0
            if rst:
                if self.reset_cycles > PORT_TO_LLR_CYCLES and value_of(dut.m_llr_valid):
                    self.fail("LLR word during the hardware reset")
                if self.reset_cycles > PORT_TO_LLR_CYCLES and value_of(dut.m_clk_step_valid):
                    self.fail("clock step during the hardware reset")
                self.adc_history.append(0)
                self.adc_history.pop(0)
                self.previous = None
                self.last_valid = False
                continue
            if value_of(dut.m_clk_step_valid):
                self.steps += 1
                if not self.adc_history[0]:
                    self.fail(f"m_clk_step_valid without an ADC word {PORT_TO_LLR_CYCLES} cycles before")
                if self.srst_cycles > PORT_TO_LLR_CYCLES:
                    self.fail("clock step during the soft reset")
            valid = value_of(dut.m_llr_valid)
            mode = value_of(dut.m_llr_mode)
            data = value_of(dut.m_llr_data)
            if valid:
                if not self.adc_history[0]:
                    self.fail(f"m_llr_valid without an ADC word {PORT_TO_LLR_CYCLES} cycles before")
                if self.srst_cycles > PORT_TO_LLR_CYCLES:
                    self.fail("LLR word during the soft reset")
                self.words.append((mode, data))
                self.times.append(get_sim_time("ns"))
                self.back_to_back += int(self.last_valid)
                self.idle = 0
            else:
                # a reset loads the tag, and reaches the demapper through the tick tree
                in_reset = self.since_reset <= TICK_TREE_DEPTH + 2
                if self.previous is not None and data != self.previous[1]:
                    self.fail("m_llr_data changed without m_llr_valid")
                if self.previous is not None and mode != self.previous[0] and not in_reset:
                    self.fail("m_llr_mode changed without m_llr_valid outside a reset")
                if env.adc.busy:
                    self.idle += 1
                if self.idle > WATCHDOG_CYCLES and self.srst_cycles == 0:
                    self.fail(f"watchdog: no LLR word for {self.idle} cycles while ADC words are offered")
            self.previous = (mode, data)
            self.last_valid = bool(valid)
            self.adc_history.append(adc)
            self.adc_history.pop(0)


class TopLlr(TopBench):
    SEGMENT = Segment

    def __init__(self, dut, gaps):
        super().__init__(dut, P, N, gaps, watchdog_cycles=WATCHDOG_CYCLES)
        self.llr = LlrMonitor(dut)
        self.compared = 0

    async def start(self):
        self.dut.rst.value = 1
        await Timer(1, unit="ns")
        await self.env.start()
        self.apb = ApbMaster(self.dut)
        cocotb.start_soon(self.llr.run(self.env))
        self.segments.append(Segment(self.env.reset_times[-1][1], self.committed))

    async def send_until(self, word):
        """Release the stream and wait until segment word `word` - 1 has been sent."""
        self.env.adc.release()
        await self.env.adc.wait_sent(self.first_index() + word)

    async def provision(self, changes):
        """Set the configuration with the stream held, as firmware does before traffic.

        The shadow writes are committed while no words arrive, so the commit
        stays pending, and a soft reset copies it into the committed set and
        starts a new segment.
        """
        await self.hold_at(self.segment_word())
        for name, value in changes.items():
            await self.write(name, value)
            self.shadow[name] = field(value)
        await self.write("COMMIT", 1)
        await self.write("CTRL", 1)
        status = await self.read("STATUS")
        assert status & 0x8, f"STATUS 0x{status:x}: the pending commit was not applied by the soft reset"
        await self.write("CTRL", 0)
        self.committed = dict(self.shadow)
        self.segments[-1].end_time = get_sim_time("ns")
        self.segments.append(Segment(get_sim_time("ns"), self.committed))

    async def commit_at(self, block, changes):
        """Commit `changes` so that they take effect at `block` of the current segment."""
        for name, value in changes.items():
            await self.write(name, value)
            self.shadow[name] = field(value)
        latch = 10 * block - LEAD
        status = await self.read("STATUS")
        while status & (STATUS_PENDING | STATUS_BUSY):
            assert self.segment_word() < latch, f"commit for block {block}: previous commit still busy"
            self.env.adc.release(self.first_index() + latch)
            status = await self.read("STATUS")
        await self.hold_at(latch)
        await self.write("COMMIT", 1)
        self.segments[-1].configs[block] = dict(self.shadow)
        self.committed = dict(self.shadow)
        self.env.adc.release(self.first_index() + latch + 1)
        await self.env.adc.wait_sent(self.first_index() + latch + 1)
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        got = await self.read("COMMIT_BLOCK")
        assert got == block, f"COMMIT_BLOCK reads {got}, expected {block}"

    async def tap_command(self, command, addr=0, value=0):
        """Issue a tap command with the stream held; it executes at the next tick."""
        word = self.segment_word()
        await self.hold_at(word)
        await self.write("EQ_TAP_ADDR", addr)
        re = fixed.wrap_u(np.real(value), 24)
        im = fixed.wrap_u(np.imag(value), 24)
        await self.write("EQ_TAP_WRE", int(re))
        await self.write("EQ_TAP_WIM", int(im))
        await self.write("EQ_TAP_CMD", TAP_COMMANDS[command])
        self.segments[-1].commands.append((word, TAP_COMMANDS[command], addr, (int(re), int(im))))

    async def read_loop_status(self):
        """Hold the stream, read the loop status and the loop events, and clear them."""
        word = self.segment_word()
        await self.hold_at(word)
        values = {name: await self.read(name) for name in LOOP_STATUS}
        values["IRQ_STATUS"] = await self.read("IRQ_STATUS") & LOOP_EVENTS
        await self.write("IRQ_STATUS", LOOP_EVENTS)
        self.segments[-1].reads.append((word, values))
        return values

    async def hard_reset(self, cycles, access):
        """rst in mid-traffic, with `access` run in the first cycle after the release."""
        self.env.adc.release()
        self.env.in_reset = True
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 1
        start = get_sim_time("ns")
        for _ in range(cycles - 1):
            await RisingEdge(self.dut.clk)
        # the access waits for the same edge that releases rst, so its setup
        # phase is the first cycle after the reset
        task = cocotb.start_soon(access(self))
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        end = get_sim_time("ns")
        self.env.reset_times.append((start, end))
        self.env.in_reset = False
        await task
        self.restart_segments(start, end)

    async def finish(self):
        self.env.adc.release()
        await self.env.adc.wait_idle()
        for _ in range(40):
            await RisingEdge(self.dut.clk)
        self.env.check()
        assert self.llr.error is None, self.llr.error

    def compare(self, log):
        """Every LLR word and mode tag of every segment against the closed-loop model."""
        words = np.array(self.all_words)
        sent = np.array(self.env.adc.sent_times)
        times = np.array(self.llr.times)
        for k, seg in enumerate(self.segments):
            end = seg.end_time if seg.end_time is not None else np.inf
            lo = int(np.searchsorted(sent, seg.start_time, side="left"))
            hi = int(np.searchsorted(sent, end, side="left"))
            adc = words[lo:hi]
            if len(adc) == 0:
                continue
            out = eqchain.ChainModel(P, N).run(adc, seg.configs, seg.commands)
            next_start = self.segments[k + 1].start_time if k + 1 < len(self.segments) else np.inf
            w0, w1 = np.searchsorted(times, [seg.start_time, next_start])
            seen = self.llr.words[w0:w1]
            if seg.end_time is None:
                assert len(seen) == len(out.llr), (
                    f"segment {k}: {len(seen)} LLR words seen, {len(out.llr)} expected from {len(adc)} ADC words"
                )
            assert len(seen) <= len(out.llr), f"segment {k}: more LLR words than the model gives"
            wrong = []
            for j, (mode, data) in enumerate(seen):
                got = demap_unit.unpack_llrs(data, P)
                assert mode == out.mode[j], f"segment {k} LLR word {j}: mode {mode}, expected {out.mode[j]}"
                bad = np.argwhere(got != out.llr[j])
                if bad.size:
                    s, b = bad[0]
                    near = [shift for shift in (-2, -1, 1, 2) if 0 <= j + shift < len(out.llr)
                            and np.array_equal(got, out.llr[j + shift])]
                    wrong.append(
                        f"LLR word {j} (block {j // 10}): {len(bad)} LLRs differ, first symbol {s} "
                        f"LLR {b}: seen {got[s, b]}, expected {out.llr[j][s, b]}"
                        + (f" (the model gives this word as LLR word {j + near[0]})" if near else "")
                    )
            assert not wrong, f"segment {k}: {len(wrong)} of {len(seen)} LLR words differ: " + "; ".join(wrong[:4])
            log.info("segment %d: %d ADC words, %d LLR words exact", k, len(adc), len(seen))
            since = 0
            problems = []
            for word, values in seg.reads:
                want = out.status_after(word, since)
                for name, value in values.items():
                    if value == want[name]:
                        continue
                    near = [
                        shift for shift in (-2, -1, 1, 2)
                        if 0 <= word + shift < len(out.status) and out.status_after(word + shift, since)[name] == value
                    ]
                    problems.append(
                        f"after {word} words {name} reads 0x{value:08x}, expected 0x{want[name]:08x}"
                        + (f" (the model gives it after {word + near[0]} words)" if near else "")
                    )
                since = word
            assert not problems, f"segment {k}: {len(problems)} status reads differ: " + "; ".join(problems[:6])
            self.compared += len(seen)
            log.info("segment %d: commits at blocks %s, %d status reads exact", k, sorted(seg.configs), len(seg.reads))
        assert self.compared > 0, "no LLR word was compared"


def gaps_for(kind, seed):
    return GapPattern(kind, seed=seed, density=0.6, burst=14, gap=5)


def provision_config(offset_hz=150e6, cd=TEST_CD):
    """What firmware sets before traffic: the CD, CD_DELTA and the NCO preload for the offset, CMA."""
    return {
        "CD_VALUE": int(cd) & 0x3FFFF,
        "CD_DELTA": delta_word(offset_hz),
        "FOE_NCO": nco_word(offset_hz),
        "FOE_CTRL": 0x0602,
        "EQ_CTRL": 1,
    }


def channel_words(config, words, seed):
    return ch.generate(config, words, P, seed=seed)


async def qpsk_run(dut, seed, gaps, words, dd_block, format_block=None):
    rng = np.random.default_rng(seed)
    config = ch.reference_channel("qpsk", esn0_db=14.0, cd_ps_nm=TEST_CD)
    out = channel_words(config, words, int(rng.integers(1 << 30)))
    top = TopLlr(dut, gaps)
    await top.start()
    top.add_words(out.adc)
    await top.provision(provision_config())
    await top.hold_at(10 * 4)
    await top.read_loop_status()
    await top.commit_at(dd_block, {"EQ_CTRL": 2, "FOE_CTRL": 0x0801})
    for word in range(10 * dd_block + 7, 10 * dd_block + TIMING.llr_offset, 23):
        await top.hold_at(word)
        await top.read_loop_status()
    await top.hold_at(10 * dd_block + TIMING.llr_offset + 20)
    status = await top.read_loop_status()
    assert status["EQ_STATUS"] & 0x3 == 2, f"EQ_STATUS 0x{status['EQ_STATUS']:x} after the DD commit"
    if format_block is not None:
        await top.commit_at(format_block, {"DEMAP_CTRL": 1})
    await top.finish()
    top.compare(dut._log)
    if format_block is not None:
        modes = np.array([mode for mode, _ in top.llr.words])
        switch = int(np.flatnonzero(modes)[0]) if np.any(modes) else None
        assert switch == 10 * format_block and np.all(modes[switch:] == 1), (
            f"mode tag changes at LLR word {switch}, expected at {10 * format_block}"
        )
    return top, out


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def qpsk_reference_channel(dut):
    """QPSK under the reference channel, CD provisioned, CMA then DD by commit, random gaps."""
    top, _ = await qpsk_run(dut, SEED, gaps_for("random", SEED), words=10 * 60, dd_block=30)
    assert top.compared >= 400, top.compared


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def cma_to_dd_burst_gaps(dut):
    """The CMA to DD commit under burst gaps, then a format commit that changes the mode tag at its block."""
    top, _ = await qpsk_run(dut, SEED + 10, gaps_for("burst", SEED + 10), words=10 * 52, dd_block=20, format_block=37)
    assert top.compared >= 300, top.compared


async def read_status_first(top):
    _, error = await top.apb.read(ADDR["STATUS"])
    assert not error, "read in the first cycle after the hardware reset refused"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def hard_reset_in_traffic(dut):
    """rst in mid-traffic with a read in its first cycle after; both segments exact."""
    rng = np.random.default_rng(SEED + 20)
    config = ch.reference_channel("qpsk", esn0_db=14.0, cd_ps_nm=TEST_CD)
    out = channel_words(config, 10 * 55, int(rng.integers(1 << 30)))
    top = TopLlr(dut, gaps_for("random", SEED + 20))
    await top.start()
    top.add_words(out.adc)
    await top.provision(provision_config())
    await top.send_until(10 * 18 + int(rng.integers(0, 10)))
    await top.hard_reset(int(rng.integers(4, 10)), read_status_first)
    await top.commit_at(2, provision_config())
    await top.finish()
    top.compare(dut._log)
    assert top.compared >= 150, top.compared


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def soft_reset_in_traffic(dut):
    """SRST in mid-traffic with a commit in its first cycle after; both segments exact."""
    rng = np.random.default_rng(SEED + 30)
    config = ch.reference_channel("qpsk", esn0_db=14.0, cd_ps_nm=TEST_CD)
    out = channel_words(config, 10 * 55, int(rng.integers(1 << 30)))
    top = TopLlr(dut, gaps_for("burst", SEED + 30))
    await top.start()
    top.add_words(out.adc)
    await top.provision(provision_config())
    await top.send_until(10 * 18 + int(rng.integers(0, 10)))
    await top.soft_reset(int(rng.integers(3, 10)), commit_after={"EQ_STEP": 0x0010_0404, "DEMAP_SCALE": 0x0050_0030})
    await top.finish()
    top.compare(dut._log)
    assert top.compared >= 150, top.compared


# corner cases on a channel whose polarizations arrive unmixed and whose
# symbols fall on the centre tap, so the loop locks within a short run


def aligned_config(esn0_db=16.0, **changes):
    config = ch.reference_channel(
        "qpsk", esn0_db=esn0_db, cd_ps_nm=TEST_CD, random_polarization=False, dgd_ps=0.0, sampling_phase=1.0
    )
    for name, value in changes.items():
        setattr(config, name, value)
    return config


# llr symbol m of a polarization carries transmitted symbol m - SYMBOL_LAG:
# half the CD overlap, seven samples to the centre tap and the sampling phase
# of one sample, in symbols
SYMBOL_LAG = (OVL // 2 + 7 + 1) // 2


def aligned_provision(offset_hz=150e6, **changes):
    regs = {**provision_config(offset_hz), "FE_GAIN_X": 0x2000, "FE_GAIN_Y": 0x2000}
    regs.update(changes)
    return regs


def decoded_bits(llr_words, pol):
    words = np.asarray(llr_words)
    return (words[:, pol * SYMS : (pol + 1) * SYMS, :2] < 0).astype(np.int64).reshape(-1, 2)


def symbol_bits(symbols):
    return np.stack([symbols.real < 0, symbols.imag < 0], axis=1).astype(np.int64)


def symbol_errors(llr_words, symbols, pol, first_symbol, differential=False):
    """Symbol errors of polarization `pol` from `first_symbol` on.

    Without differential decoding the quarter-turn ambiguity of the carrier
    recovery is taken out by the rotation that fits best.
    """
    hard = decoded_bits(llr_words, pol)
    m = np.arange(first_symbol, hard.shape[0])
    k = m - SYMBOL_LAG
    if differential:
        reference = [symbols[k] * np.conj(symbols[k - 1]) * (1 + 1j)]
    else:
        reference = [symbols[k] * 1j**r for r in range(4)]
    flags = [np.any(hard[m] != symbol_bits(r), axis=1) for r in reference]
    return min(flags, key=np.sum)


def seen_llrs(top, segment):
    times = np.array(top.llr.times)
    seg = top.segments[segment]
    next_start = top.segments[segment + 1].start_time if segment + 1 < len(top.segments) else np.inf
    w0, w1 = np.searchsorted(times, [seg.start_time, next_start])
    return [demap_unit.unpack_llrs(data, P) for _, data in top.llr.words[w0:w1]]


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def frequency_offset_edge(dut):
    """+3 GHz, then -3 GHz after a soft reset, with CD_DELTA and a coarse NCO preload set by firmware.

    The preload is 20 MHz off the offset and TRACK is clear, so the carrier
    recovery takes the residual while the estimator, which works on the
    equalizer output ahead of the NCO, measures the whole offset.
    """
    rng = np.random.default_rng(SEED + 40)
    words = 10 * 90
    top = TopLlr(dut, gaps_for("random", SEED + 40))
    await top.start()
    records = []
    for sign in (1, -1):
        offset = sign * 3e9
        out = channel_words(aligned_config(freq_offset_hz=offset), words, int(rng.integers(1 << 30)))
        records.append(out)
        top.add_words(out.adc)
        preload = nco_word(offset + 20e6)
        await top.provision({**aligned_provision(offset), "FOE_NCO": preload})
        await top.commit_at(40, {"EQ_CTRL": 2, "FOE_CTRL": 0x0700})
        await top.hold_at(words)
        status = await top.read_loop_status()
        estimate = fixed.to_signed(status["FOE_ESTIMATE"] & 0xF_FFFF, 20)
        target = fixed.to_signed(nco_word(offset), 20)
        dut._log.info("offset %+.0f GHz: FOE_ESTIMATE %d, expected near %d", offset / 1e9, estimate, target)
        assert status["FOE_ESTIMATE"] >> 31, "no frequency estimate"
        assert abs(estimate - target) < 4000, estimate
        assert status["FOE_FREQ"] == preload, f"FOE_FREQ 0x{status['FOE_FREQ']:05x}, preloaded 0x{preload:05x}"
    await top.finish()
    top.compare(dut._log)
    for segment, out in zip((1, 2), records):
        llrs = seen_llrs(top, segment)
        for pol in range(2):
            errors = symbol_errors(llrs, out.symbols[pol], pol, 500 * SYMS)
            assert np.mean(errors) < 1e-2, (segment, pol, np.mean(errors))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def cma_singular_reseed(dut):
    """Both outputs locked on X by tap preload; the singularity check re-seeds Y within its period."""
    rng = np.random.default_rng(SEED + 50)
    words = 10 * 70
    out = channel_words(aligned_config(), words, int(rng.integers(1 << 30)))
    top = TopLlr(dut, gaps_for("burst", SEED + 50))
    await top.start()
    top.add_words(out.adc)
    await top.provision(aligned_provision())
    # YX takes the start taps of XX and YY is cleared, so both outputs follow X
    start = adapt_unit.start_taps()[0][0]
    word = 0
    for tap in range(15):
        await top.tap_command("WRITE", 2 * 15 + tap, int(start[tap]))
        word += 1
        await top.hold_at(word)
        await top.tap_command("WRITE", 3 * 15 + tap, 0)
        word += 1
        await top.hold_at(word)
    await top.tap_command("SNAP")
    await top.hold_at(word + 1)
    centre = int(start[7])
    for addr, want in ((0 * 15 + 7, centre), (2 * 15 + 7, centre), (3 * 15 + 7, 0)):
        await top.write("EQ_TAP_ADDR", addr)
        got = await top.read("EQ_TAP_RRE")
        assert got == want, f"snapshot of tap {addr} reads 0x{got:06x}, expected 0x{want:06x}"

    # the first check comes 10 PERIOD - 1 updates after the first valid update
    sing_period = 4
    first_check = TIMING.eq_take + TIMING.ph_delay + 9 + 10 * sing_period - 1
    await top.hold_at(first_check + 2)
    status = await top.read_loop_status()
    assert status["EQ_REINIT_COUNT"] == 1, status
    assert status["IRQ_STATUS"] & EVT_EQ_REINIT, status
    assert status["EQ_STATUS"] & 0x4, f"EQ_STATUS 0x{status['EQ_STATUS']:x}: CMA_FORCED not set"
    await top.commit_at(40, {"EQ_CTRL": 2, "FOE_CTRL": 0x0A01})
    await top.hold_at(words)
    status = await top.read_loop_status()
    assert status["EQ_STATUS"] & 0x7 == 2, f"EQ_STATUS 0x{status['EQ_STATUS']:x} after the DD commit"
    await top.finish()
    top.compare(dut._log)

    # before the re-seed both outputs carry X; 100 words after the words
    # filtered with the re-seeded taps both polarizations decode
    llrs = np.asarray(seen_llrs(top, 1))
    reseeded_word = first_check + 3 - TIMING.cd_take
    early = slice(20, reseeded_word - 4)
    assert np.array_equal(decoded_bits(llrs[early], 0), decoded_bits(llrs[early], 1)), "outputs differ before the re-seed"
    for pol in range(2):
        errors = symbol_errors(llrs, out.symbols[pol], pol, (reseeded_word + 100) * SYMS)
        assert np.mean(errors) < 1e-2, (pol, np.mean(errors))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def slip_differential(dut):
    """Quarter-turn carrier steps on a group and a word boundary cost nearby symbols only with DIFF set.

    The words arrive back to back, so LLR words leave in consecutive cycles.
    """
    rng = np.random.default_rng(SEED + 60)
    words = 10 * 80
    steps = (500 * SYMS + 4, 650 * SYMS) if not FULL_SIZE else (500 * SYMS + 4 * int(rng.integers(1, SYMS // 4)), 650 * SYMS)
    samples = tuple((2 * (m - SYMBOL_LAG), np.pi / 2) for m in steps)
    out = channel_words(aligned_config(esn0_db=20.0, phase_steps=samples), words, int(rng.integers(1 << 30)))
    top = TopLlr(dut, GapPattern("none"))
    await top.start()
    top.add_words(out.adc)
    await top.provision(aligned_provision(DEMAP_CTRL=2))
    await top.commit_at(40, {"EQ_CTRL": 2, "FOE_CTRL": 0x0A01, "DEMAP_CTRL": 2})
    await top.finish()
    top.compare(dut._log)
    assert top.llr.back_to_back > 500, f"only {top.llr.back_to_back} LLR words in consecutive cycles"

    llrs = seen_llrs(top, 1)
    near = np.zeros(words * SYMS, dtype=bool)
    for m in steps:
        near[m - 32 : m + 32] = True
    disturbed = 0
    start = 300 * SYMS
    for pol in range(2):
        errors = symbol_errors(llrs, out.symbols[pol], pol, start, differential=True)
        where = np.arange(start, start + errors.size)
        assert not np.any(errors & ~near[where]), where[errors & ~near[where]][:10]
        disturbed += int(np.sum(errors & near[where]))
    dut._log.info("symbol errors next to the steps: %d", disturbed)
