"""Acquisition from reset on dsc_top, every sequencer status word and LLR word against the closed-loop model."""

import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_model import channel as ch
from dsc_model import fixed
from dsc_model.acq import FIRMWARE_16QAM, AcqModel, acq_constant
from dsc_model.chain import reset_values
from dsc_model.regs import ID_VALUE, register_table
from dsc_model.seq import (CD_SET, CLOCK, CMA, COARSE, CTRL_CD_PROV, CTRL_ENABLE, CTRL_FALLBACK, CTRL_SCALE_AUTO, DD,
                           IDLE, STATE_NAMES, SWEEP, TRACK)
from dsc_tb.apb import ApbMaster
from dsc_tb.env import GapPattern, pack_adc, start_clock, value_of
from dsc_tb.scripts import load_script
from tb_top_llr import PORT_TO_LLR_CYCLES

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
CASE = os.environ.get("DSC_CASE", "qpsk:provisioned:150e6")
ADDR = {reg.name: reg.addr for reg in register_table(P, N)}
TEST_CD = 25_000.0 if N == 2048 else 5_300.0
SEQ_TIMEOUT = 1 << 6
MODE_CMA = 1
EQ_RDE = 3
EQ_QAM_DD = 1 << 2
LOSS_OF_LOCK = 1 << 7
# wait states of a dp access whose setup is back to back with the write that clears SRST
DP_WAITS_AFTER_SRST = 2
# reads of SEQ_STATE in the first cycle after each soft reset of soft_reset_in_states
FIRST_READS = []
# what a user provisions before traffic: enable, CD or sweep, and the format
USER_FIELDS = {"SEQ_CTRL", "SEQ_CD", "DEMAP_CTRL"}


def find(dut, *names):
    for name in names:
        handle = getattr(dut, name, None)
        if handle is not None:
            return handle
    raise AssertionError(f"none of {names} in dsc_top")


class TopSeq:
    """dsc_top from reset with the ADC words sampled by the synthesizer model, moved by the DUT's own steps."""

    def __init__(self, dut, clock, words, gaps):
        self.dut = dut
        self.clock = clock
        self.limit = words
        self.gaps = gaps
        self.sent = 0
        self.cycle = 0
        self.presented = {}
        self.words = []
        self.steps = []
        self.llr = []
        self.seq_status = []
        self.mon_status = []
        self.irq = []
        self.hold = None
        self.error = None
        self.segments = [dict(word=0, llr=0, seq=0, mon=0, steps=0)]
        self.first_reads = []
        self.seq = find(dut, "u_seq", "u_ctrl_seq", "u_sequencer")
        self.mon = find(dut, "u_mon", "u_monitor")

    async def start(self, changes):
        dut = self.dut
        dut.rst.value = 1
        dut.s_adc_valid.value = 0
        dut.s_adc_data.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
            getattr(dut, "s_apb_" + name).value = 0
        start_clock(dut.clk)
        for _ in range(8):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        self.apb = ApbMaster(dut)
        await RisingEdge(dut.clk)
        # provisioning before traffic: the pending commit is applied by the soft reset
        committed = reset_values(N)
        for name, value in changes.items():
            await self.write(name, value)
            committed[name] = value
        await self.write("COMMIT", 1)
        await self.write("CTRL", 1)
        status = await self.read("STATUS")
        assert status & 0x8, f"STATUS 0x{status:x}: the commit was not applied by the soft reset"
        await self.write("CTRL", 0)
        self.committed = committed
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._watch())

    async def write(self, name, value):
        _, error = await self.apb.write(ADDR[name], int(value) & 0xFFFF_FFFF)
        assert not error, f"write of {name} failed"

    async def read(self, name):
        data, error = await self.apb.read(ADDR[name])
        assert not error, f"read of {name} failed"
        return data

    async def _drive(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            held = self.hold is not None and self.sent >= self.hold
            if self.sent < self.limit and not held and self.gaps.send():
                word = np.asarray(self.clock.word(self.sent), dtype=np.int64)
                self.words.append(word)
                dut.s_adc_valid.value = 1
                dut.s_adc_data.value = pack_adc(word, P)
                self.presented[self.cycle] = self.sent
                self.sent += 1
            else:
                dut.s_adc_valid.value = 0

    async def _watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if value_of(dut.m_clk_step_valid):
                word = self.presented.get(self.cycle - PORT_TO_LLR_CYCLES)
                if word is None:
                    self.error = self.error or f"cycle {self.cycle}: a step with no ADC word {PORT_TO_LLR_CYCLES} cycles before"
                else:
                    advance = value_of(dut.m_clk_step_dir)
                    self.steps.append((word, advance))
                    self.clock.step(word, advance == 1)
            if value_of(dut.m_llr_valid):
                data = fixed.unpack(value_of(dut.m_llr_data), 4 * P, 5).reshape(P, 4)
                self.llr.append((value_of(dut.m_llr_mode), data))
            if value_of(self.seq.tick):
                self.seq_status.append(value_of(self.seq.stat_seq))
            if value_of(self.mon.tick):
                self.mon_status.append(value_of(self.mon.stat_mon))
            self.irq.append(value_of(dut.irq))

    async def run_until(self, words):
        while self.sent < words:
            await RisingEdge(self.dut.clk)
            if self.error:
                raise AssertionError(self.error)
        for _ in range(8):
            await RisingEdge(self.dut.clk)

    def state_after(self, ticks):
        return self.seq_status[ticks][0] & 0xF if ticks < len(self.seq_status) else None

    async def hold_at(self, word):
        """Present the words before `word` and hold the stream there."""
        self.hold = word
        while self.sent < word:
            await RisingEdge(self.dut.clk)
        for _ in range(8):
            await RisingEdge(self.dut.clk)

    async def soft_reset(self):
        """Hold the stream, set and clear CTRL.SRST, and read SEQ_STATE in the first cycle after the reset ends.

        Words are counted from 0 again after the reset, so the words, steps and
        status words that follow form a new segment for the model. The value
        read is kept in first_reads.
        """
        await self.hold_at(self.sent)
        self.segments.append(dict(word=self.sent, llr=len(self.llr), seq=len(self.seq_status),
                                  mon=len(self.mon_status), steps=len(self.steps)))
        await self.write("CTRL", 1)
        await self.write("CTRL", 0)
        waits = self.apb.wait_cycles
        value = await self.read("SEQ_STATE")
        self.first_reads.append((value, self.apb.wait_cycles - waits))
        self.hold = None

    async def read_after_soft_reset(self, name, delay):
        """Set and clear CTRL.SRST with the stream held, and read `name` with its setup `delay` cycles later
        than back to back. Returns the value and the wait states."""
        await self.hold_at(self.sent)
        self.segments.append(dict(word=self.sent, llr=len(self.llr), seq=len(self.seq_status),
                                  mon=len(self.mon_status), steps=len(self.steps)))
        await self.write("CTRL", 1)
        await self.write("CTRL", 0)
        for _ in range(delay):
            await RisingEdge(self.dut.clk)
        waits = self.apb.wait_cycles
        data, error = await self.apb.read(ADDR[name], aligned=delay > 0)
        assert not error, f"read of {name} failed"
        return data, self.apb.wait_cycles - waits

    async def run_to_state(self, state, limit, every=100):
        """Run in steps of `every` words, holding the stream to read SEQ_STATE, until it reads `state`."""
        while self.sent < limit:
            await self.hold_at(self.sent + every)
            seen = await self.read("SEQ_STATE")
            if seen & 0xF == state:
                return seen
            self.hold = None
        raise AssertionError(f"SEQ_STATE never read {STATE_NAMES[state]} up to word {limit}")

    def segment(self, index):
        """Words, steps, LLR words and status words of segment `index`, numbered from its reset."""
        start = self.segments[index]
        end = self.segments[index + 1] if index + 1 < len(self.segments) else dict(
            word=len(self.words), llr=len(self.llr), seq=len(self.seq_status), mon=len(self.mon_status),
            steps=len(self.steps))
        return dict(
            words=np.array(self.words[start["word"]:end["word"]]),
            steps=[(w - start["word"], d) for w, d in self.steps[start["steps"]:end["steps"]]],
            llr=self.llr[start["llr"]:end["llr"]],
            seq=self.seq_status[start["seq"]:end["seq"]],
            mon=self.mon_status[start["mon"]:end["mon"]],
        )

    def compare(self, log, firmware=(), index=0):
        """Every step, status word and LLR word of one segment against the model on the same ADC words."""
        seg = self.segment(index)
        words = seg["words"]
        result = AcqModel(P, N, self.committed).run(words, len(words), stop_at_track=False, keep=True,
                                                    firmware=firmware)
        assert seg["steps"] == [(w, d) for w, d in result.steps], (
            f"clock steps differ: first DUT {seg['steps'][:5]}, model {result.steps[:5]}")
        assert len(seg["seq"]) == len(words), f"{len(seg['seq'])} sequencer ticks for {len(words)} words"
        ticks = min(len(seg["seq"]) - 1, len(result.seq_status))
        for k in range(ticks):
            seen = [(seg["seq"][k + 1] >> (32 * i)) & 0xFFFF_FFFF for i in range(6)]
            if seen != result.seq_status[k]:
                raise AssertionError(f"sequencer status after tick {k}: {[hex(v) for v in seen]}, "
                                     f"model {[hex(v) for v in result.seq_status[k]]}")
        for k in range(min(len(seg["mon"]) - 1, len(result.mon_status))):
            seen = [(seg["mon"][k + 1] >> (32 * i)) & 0xFFFF_FFFF for i in range(11)]
            if seen != result.mon_status[k]:
                raise AssertionError(f"monitor status after tick {k}: {[hex(v) for v in seen]}, "
                                     f"model {[hex(v) for v in result.mon_status[k]]}")
        expected = {word: (mode, llr) for word, mode, llr in result.llr}
        assert len(seg["llr"]) == len(expected), (len(seg["llr"]), len(expected))
        for w, (mode, data) in enumerate(seg["llr"]):
            want_mode, want = expected[w]
            if mode != want_mode or not np.array_equal(data, want):
                raise AssertionError(f"LLR word {w}: mode {mode}, model {want_mode}; first difference at symbol "
                                     f"{int(np.argmax(np.any(data != want, axis=1)))}")
        log.info(f"segment {index}: states {[(w, STATE_NAMES[s]) for w, s in result.states]}, "
                 f"{len(seg['llr'])} LLR words, {len(seg['steps'])} steps, all equal to the model")
        return result


def firmware(modulation, path):
    changes = {
        "SEQ_CTRL": CTRL_ENABLE | CTRL_SCALE_AUTO | (CTRL_CD_PROV if path == "provisioned" else 0),
        "SEQ_CD": int(TEST_CD) & 0x3_FFFF,
        "FE_GAIN_X": 0x2000,
        "FE_GAIN_Y": 0x2000,
        # the doubled level quadruples the adaptation step, which the DD shift of 4 offsets
        "EQ_STEP": 0x0010_0403,
        # the short dwells end before the 512-word frequency window of the reset value
        # settles, so the case keeps the 64-word window
        "FOE_CTRL": 0x4603,
        # shorter dwells than the full-size budget keep the run within reach of simulation
        "SEQ_DWELL": 0x0040_0100,
        # the carrier recovery slips several times in every window at the reduced size, so the
        # lock criterion takes any slip count here; the reset criterion is measured by make targets-acq
        "SEQ_LOCK": 0xFF02_6000,
    }
    if N == 256:
        # the reduced size runs the clock loop with the settings of its own closed-loop tests
        changes.update({"TIMING_CTRL": 0x0008_C501, "TIMING_LOCK": (16 << 16) | 16384})
    if modulation == "16qam":
        changes.update(FIRMWARE_16QAM)
    return changes


def make_clock(modulation, offset, words, **changes):
    esn0 = 14.0 if modulation == "qpsk" else 20.0
    config = ch.reference_channel(modulation, esn0_db=esn0, cd_ps_nm=TEST_CD, freq_offset_hz=offset, **changes)
    return ch.AdcClock(config, words, P, seed=SEED, step_div=acq_constant("DSC_CLK_STEP_DIV"),
                 step_latency=acq_constant("DSC_CLK_STEP_LATENCY"))


@cocotb.test()
async def acquisition_from_reset(dut):
    """Reset to carrier lock with the case's modulation, CD path and offset; everything equal to the model."""
    modulation, path, offset = CASE.split(":")
    words = int(os.environ.get("DSC_WORDS", "8000"))
    targets_run = os.environ.get("DSC_FIRMWARE") == "targets"
    if targets_run:
        # the run of make targets-acq: its firmware set and record length, words back to back
        targets = load_script("targets_acq")
        reset = reset_values(N)
        regs = targets.firmware_set(N, modulation, path, TEST_CD)
        changes = {name: value for name, value in regs.items() if value != reset[name]}
        beyond = sorted(set(changes) - USER_FIELDS)
        assert not beyond, f"the targets set commits fields that a user does not provision: {beyond}"
        clock = make_clock(modulation, float(offset), targets.TARGET_CYCLES[path])
        top = TopSeq(dut, clock, words, GapPattern("none"))
    else:
        changes = firmware(modulation, path)
        clock = make_clock(modulation, float(offset), words + 64)
        top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    dut._log.info(f"firmware set {', '.join(f'{name} 0x{value:x}' for name, value in changes.items())}")
    await top.start(changes)
    await top.run_until(words)
    result = top.compare(dut._log)
    if targets_run and path == "sweep":
        # the sweep of the targets run outlasts the words compared, so the case must reach its candidates
        cd_in_sweep = [status[4] for status in result.seq_status if status[0] & 0xF == SWEEP]
        taken = sum(a != b for a, b in zip(cd_in_sweep, cd_in_sweep[1:]))
        assert taken >= 2, f"{taken} sweep candidates taken within {words} words: {result.states}"
        dut._log.info(f"{taken} sweep candidates taken within {words} words")
    else:
        assert result.lock_word is not None, f"no carrier lock within {words} words: {result.states}"
    # LLR words are zero from block 0, which the enabled sequencer owns, until the scale of TRACK takes effect
    zero_words = len(top.llr) if result.lock_word is None else 10 * ((result.lock_word + 6) // 10 + 1)
    for w, (_, data) in enumerate(top.llr[:zero_words]):
        assert not np.any(data), f"LLR word {w} is not zero before carrier lock"


async def check_loss_of_lock(dut, top, result, start, length):
    """Lock before `start`, a loss of lock within `length` words of it, the interrupt, the count and relock."""
    losses = [w for w, name, _ in result.events if name == "LOSS_OF_LOCK"]
    tracks = [w for w, state in result.states if state == TRACK]
    assert tracks and tracks[0] < start, f"no lock before word {start}: {result.states}"
    assert losses and start <= losses[0] < start + length, f"loss of lock at {losses}: {result.states}"
    assert any(w > losses[0] for w in tracks), f"no lock again after the loss: {result.states}"

    # interrupt raised and cleared
    assert any(top.irq), "irq never raised"
    status = await top.read("IRQ_STATUS")
    assert status & LOSS_OF_LOCK, f"IRQ_STATUS 0x{status:x}"
    assert value_of(dut.irq)
    await top.write("IRQ_STATUS", LOSS_OF_LOCK)
    await RisingEdge(dut.clk)
    assert not value_of(dut.irq), "irq still high after the status bit was cleared"
    status = await top.read("IRQ_STATUS")
    assert not status & LOSS_OF_LOCK, f"IRQ_STATUS 0x{status:x} after the clear"

    # counters and their clear on read
    count = await top.read("MON_LOL_COUNT")
    assert count == len(losses) == result.mon_status[-1][8], (count, losses)
    assert await top.read("MON_LOL_COUNT") == 0, "MON_LOL_COUNT not cleared by the read"
    slips = await top.read("MON_SLIP_COUNT")
    assert slips == result.mon_status[-1][7], (hex(slips), hex(result.mon_status[-1][7]))
    assert await top.read("MON_SLIP_COUNT") == 0, "MON_SLIP_COUNT not cleared by the read"

    # LLRs are zero from the block at which the zero scale of the loss is committed until the new lock
    commits = [block for w, name, block in result.events if name == "COMMIT" and w > losses[0]]
    relock = [w for w in tracks if w > losses[0]][0]
    for w, (_, data) in enumerate(top.llr):
        if 10 * commits[0] <= w < 10 * ((relock + 6) // 10 + 1):
            assert not np.any(data), f"LLR word {w} is not zero while the lock is lost"
    return losses


@cocotb.test()
async def loss_of_lock_and_reacquisition(dut):
    """A signal drop after lock: loss of lock counted, interrupt raised and cleared, LLRs zero, lock again."""
    words = int(os.environ.get("DSC_WORDS", "20000"))
    drop, length = 9000, 3000
    clock = make_clock("qpsk", 150e6, words + 64)
    real_word = clock.word

    def dropped(w):
        return np.zeros((4, P), dtype=np.int8) if drop <= w < drop + length else real_word(w)

    clock.word = dropped
    top = TopSeq(dut, clock, words, GapPattern("none"))
    await top.start(firmware("qpsk", "provisioned"))
    await top.write("IRQ_ENABLE", LOSS_OF_LOCK)
    await top.run_until(words)
    result = top.compare(dut._log)
    await check_loss_of_lock(dut, top, result, drop, length)


@cocotb.test()
async def loss_of_lock_by_jump(dut):
    """Jumps of the received field after lock: `count` phase or polarization jumps by `angle`, `every` words apart."""
    kind, angle, count, every = os.environ.get("DSC_JUMP", "polarization:1.5708:1:0").split(":")
    words = int(os.environ.get("DSC_WORDS", "18000"))
    start, length = 9000, 3000
    clock = make_clock("qpsk", 150e6, words + 64)
    theta = float(angle)
    jones = np.exp(1j * theta) * np.eye(2) if kind == "phase" else ch.rotation_matrix(theta)
    for k in range(int(count)):
        ch.field_jump(clock, start + k * int(every), jones)
    top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    changes = firmware("qpsk", "provisioned")
    # a jump shows up as slips, so slips count against the lock here
    changes["SEQ_LOCK"] = reset_values(N)["SEQ_LOCK"]
    await top.start(changes)
    await top.write("IRQ_ENABLE", LOSS_OF_LOCK)
    await top.run_until(words)
    result = top.compare(dut._log)
    await check_loss_of_lock(dut, top, result, start, length)


@cocotb.test()
async def firmware_commit_during_acquisition(dut):
    """A firmware commit of the owned CD_VALUE with another field in CMA: the other field applies, the CD stays."""
    words = int(os.environ.get("DSC_WORDS", "9000"))
    commit_word = 2000
    changes = {"CD_VALUE": 1234, "EQ_STEP": 0x0010_0302}
    clock = make_clock("qpsk", 150e6, words + 64)
    top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    await top.start(firmware("qpsk", "provisioned"))
    await top.hold_at(commit_word)
    for name, value in changes.items():
        await top.write(name, value)
    await top.write("COMMIT", 1)
    top.hold = None
    await top.run_until(words)
    result = top.compare(dut._log, firmware=[(commit_word, changes)])
    latched = [block for _, name, block in result.events if name == "FIRMWARE"]
    assert latched, "the firmware commit was not latched"
    assert result.configs[latched[0]]["CD_VALUE"] == int(TEST_CD), "the owned CD must stay in force"
    assert await top.read("CD_VALUE") == 1234, "the shadow register reads back as written"
    assert await top.read("COMMIT_BLOCK") >= latched[0]


@cocotb.test()
async def qam_dd_commit_in_cma(dut):
    """16QAM: firmware commits RDE with QAM_DD while the equalizer is still in CMA, with the sequencer disabled
    (applied at the block boundary) or enabled (deferred, the sequencer's mode stays in force)."""
    words = int(os.environ.get("DSC_WORDS", "9000"))
    enabled = os.environ.get("DSC_SEQUENCER", "on") == "on"
    early = {"EQ_CTRL": EQ_RDE | EQ_QAM_DD}
    clock = make_clock("16qam", 150e6, words + 64)
    top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    changes = firmware("16qam", "provisioned")
    if not enabled:
        # firmware runs the modes by hand, from CMA at the reset EQ_CTRL
        del changes["SEQ_CTRL"]
        changes["CD_VALUE"] = int(TEST_CD) & 0x3_FFFF
    await top.start(changes)
    if enabled:
        await top.run_to_state(CMA, 4000, every=50)
        commit_word = top.sent + 200
    else:
        commit_word = 1500
    await top.hold_at(commit_word)
    for name, value in early.items():
        await top.write(name, value)
    await top.write("COMMIT", 1)
    top.hold = None
    await top.run_until(words)
    result = top.compare(dut._log, firmware=[(commit_word, early)])

    latched = [block for _, name, block in result.events if name == "FIRMWARE"]
    assert latched, "the firmware commit was not latched"
    blocks = sorted(result.configs)
    in_force = [result.configs[b]["EQ_CTRL"] for b in blocks if b >= latched[0]]
    if enabled:
        entries = [(w, state) for w, state in result.states]
        dd_word = next(w for w, state in entries if state == DD)
        assert 10 * latched[0] < dd_word, f"commit at block {latched[0]} not before DD at word {dd_word}"
        assert in_force[0] == MODE_CMA, f"EQ_CTRL 0x{in_force[0]:x} in CMA after the firmware commit"
        assert EQ_RDE | EQ_QAM_DD in in_force, "the sequencer never set RDE with QAM_DD"
        assert result.lock_word is not None, f"no carrier lock within {words} words: {result.states}"
    else:
        assert in_force[0] == EQ_RDE | EQ_QAM_DD, f"EQ_CTRL 0x{in_force[0]:x} after the firmware commit"
        assert result.states == [(0, IDLE)]
    assert await top.read("EQ_CTRL") == EQ_RDE | EQ_QAM_DD, "the shadow register reads back as written"


@cocotb.test()
async def timeouts_with_fallback(dut):
    """CLOCK times out before the clock can lock, the fallback sends the retry to the sweep, and SWEEP times out."""
    words = int(os.environ.get("DSC_WORDS", "3000"))
    clock = make_clock("qpsk", 150e6, words + 64)
    top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    changes = firmware("qpsk", "provisioned")
    changes["SEQ_CTRL"] |= CTRL_FALLBACK
    # CLOCK and SWEEP time out long before the clock locks or the sweep ends
    changes["SEQ_TIMEOUT_B"] = 2 << 16 | 30
    await top.start(changes)
    await top.write("IRQ_ENABLE", SEQ_TIMEOUT)
    await top.run_until(words)
    result = top.compare(dut._log)

    timeouts = [(w, STATE_NAMES[state]) for w, name, state in result.events if name == "SEQ_TIMEOUT"]
    assert timeouts and timeouts[0][1] == "CLOCK", f"timeouts {timeouts}"
    assert [name for _, name in timeouts[1:]] == ["SWEEP"] * (len(timeouts) - 1), f"timeouts {timeouts}"
    assert len(timeouts) >= 3, f"timeouts {timeouts}"
    entries = [state for _, state in result.states]
    # retries sweep after the fallback, and the run may end before the last one
    assert entries.count(SWEEP) >= len(timeouts) - 1, f"retries {result.states}"
    assert CD_SET not in entries[entries.index(SWEEP):], f"a retry took the provisioned CD: {result.states}"
    assert TRACK not in entries
    assert all(not np.any(data) for _, data in top.llr), "LLRs must stay zero without carrier lock"

    # status, clear on read and interrupt
    state = await top.read("SEQ_STATE")
    assert state & 0x10 and state & 0xF in (COARSE, SWEEP), f"SEQ_STATE 0x{state:x}"
    count = await top.read("SEQ_TIMEOUT_COUNT")
    assert count == len(timeouts), (count, timeouts)
    assert await top.read("SEQ_TIMEOUT_COUNT") == 0, "SEQ_TIMEOUT_COUNT not cleared by the read"
    assert await top.read("IRQ_STATUS") & SEQ_TIMEOUT and value_of(dut.irq)
    await top.write("IRQ_STATUS", SEQ_TIMEOUT)
    await RisingEdge(dut.clk)
    assert not value_of(dut.irq) and not await top.read("IRQ_STATUS") & SEQ_TIMEOUT


@cocotb.test()
async def soft_reset_in_states(dut):
    """The soft reset in CLOCK and in TRACK: IDLE at once, then a new acquisition that matches the model."""
    words = int(os.environ.get("DSC_WORDS", "14000"))
    clock = make_clock("qpsk", 150e6, words + 64)
    top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    await top.start(firmware("qpsk", "provisioned"))
    for state in (CLOCK, TRACK):
        await top.run_to_state(state, words - 1000, every=50 if state == CLOCK else 200)
        await top.soft_reset()
    await top.hold_at(min(words, top.sent + 1000))
    results = [top.compare(dut._log, index=k) for k in range(len(top.segments))]
    assert [s for _, s in results[1].states][-1] == TRACK, f"no lock after the reset in CLOCK: {results[1].states}"
    assert results[2].states[1][1] == COARSE, results[2].states
    for result in results:
        assert result.states[0] == (0, IDLE)
    FIRST_READS.extend(top.first_reads)


@cocotb.test()
async def soft_reset_first_access(dut):
    """SEQ_STATE read back to back with the write that ends each soft reset of soft_reset_in_states: its reset
    value, after the two wait states of interface.rst."""
    assert len(FIRST_READS) == 2, "soft_reset_in_states did not finish"
    values = [value for value, _ in FIRST_READS]
    waits = [count for _, count in FIRST_READS]
    assert values == [0, 0], f"SEQ_STATE read {[hex(v) for v in values]}"
    assert waits == [DP_WAITS_AFTER_SRST] * 2, f"wait states {waits}"


@cocotb.test()
async def soft_reset_wait_states(dut):
    """A dp read with its setup one, two and three cycles after the write that clears SRST waits until the
    datapath is out of reset and reads the reset value; a register that is not dp never waits."""
    words = int(os.environ.get("DSC_WORDS", "3000"))
    clock = make_clock("qpsk", 150e6, words + 64)
    top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    await top.start(firmware("qpsk", "provisioned"))
    seen = []
    for delay in range(DP_WAITS_AFTER_SRST + 1):
        await top.run_to_state(CLOCK, words - 500, every=50)
        value, waits = await top.read_after_soft_reset("SEQ_STATE", delay)
        seen.append(("SEQ_STATE", delay, value, waits))
        top.hold = None
    for name in ("STATUS", "ID"):
        value, waits = await top.read_after_soft_reset(name, 0)
        seen.append((name, 0, value, waits))
        top.hold = None
    dut._log.info(f"reads after the soft reset (register, delay, value, wait states): {seen}")
    for name, delay, value, waits in seen:
        if name == "SEQ_STATE":
            assert (value, waits) == (0, DP_WAITS_AFTER_SRST - delay), (name, delay, hex(value), waits)
        else:
            assert waits == 0, (name, waits)
    assert seen[-1][2] == ID_VALUE


@cocotb.test()
async def timeout_retry_to_lock(dut):
    """CMA times out before its dwell ends, the retry takes the provisioned CD again, and a raised timeout locks."""
    words = int(os.environ.get("DSC_WORDS", "12000"))
    clock = make_clock("qpsk", 150e6, words + 64)
    top = TopSeq(dut, clock, words, GapPattern("random", seed=SEED, density=0.8))
    changes = firmware("qpsk", "provisioned")
    # a CMA timeout of 100 step ticks against a dwell of 256
    reset_timeout = reset_values(N)["SEQ_TIMEOUT_C"]
    changes["SEQ_TIMEOUT_C"] = reset_timeout & 0xFFFF_0000 | 100
    await top.start(changes)
    await top.write("IRQ_ENABLE", SEQ_TIMEOUT)
    await top.run_to_state(CMA, 3000)
    top.hold = None
    await top.run_to_state(CLOCK, 6000)
    commit_word = top.sent
    raised = {"SEQ_TIMEOUT_C": reset_timeout}
    await top.write("SEQ_TIMEOUT_C", reset_timeout)
    await top.write("COMMIT", 1)
    top.hold = None
    await top.run_until(words)
    result = top.compare(dut._log, firmware=[(commit_word, raised)])

    timeouts = [(w, STATE_NAMES[state]) for w, name, state in result.events if name == "SEQ_TIMEOUT"]
    assert [name for _, name in timeouts] == ["CMA"], f"timeouts {timeouts}"
    entries = [(w, state) for w, state in result.states if w >= timeouts[0][0]]
    assert [state for _, state in entries][:3] == [COARSE, CD_SET, CLOCK], f"retry {result.states}"
    assert entries[-1][1] == TRACK, f"no lock after the retry: {result.states}"
    assert await top.read("SEQ_TIMEOUT_COUNT") == 1
    state = await top.read("SEQ_STATE")
    assert state & 0xF == TRACK and not state & 0x10, f"SEQ_STATE 0x{state:x}"
    assert await top.read("IRQ_STATUS") & SEQ_TIMEOUT and value_of(dut.irq)
    lock_block = (entries[-1][0] + 6) // 10 + 1
    for w, (_, data) in enumerate(top.llr):
        if w < 10 * lock_block:
            assert not np.any(data), f"LLR word {w} is not zero before carrier lock"
