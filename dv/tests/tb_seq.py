"""Smoke bench of the acquisition sequencer alone, checking properties stated in sequencer.rst."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
LEAD = -(-(N - 10 * P) // P)
STEP_POS = 10 - LEAD

IDLE, COARSE, CD_SET, SWEEP, CLOCK, CMA, DD, CARRIER, TRACK = range(9)
STATE_NAMES = ("IDLE", "COARSE", "CD_SET", "SWEEP", "CLOCK", "CMA", "DD", "CARRIER", "TRACK")
ENABLE, CD_PROV, FALLBACK, SCALE_AUTO = 1, 2, 4, 8
STAT_TIMEOUT_COUNT = 49


def nco_of(delta):
    value = delta * (1 << (21 - (N.bit_length() - 1)))
    return max(-(1 << 19), min((1 << 19) - 1, value)) & 0xF_FFFF


class SeqBench:
    def __init__(self, dut, gaps=False):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.gaps = gaps
        self.words = 0
        self.states = []
        self.strobes = {"sweep_start": 0, "cand_applied": 0, "lol": 0, "sweep_abort": 0}
        self.applied_word = None
        self.events = {"evt_seq_timeout": 0, "evt_loss_of_lock": 0}
        self.pending = {}
        self.in_force = 1

    async def start(self, cfg):
        dut = self.dut
        dut.rst.value = 1
        dut.tick.value = 0
        for name in ("tone_valid", "cand_valid", "sweep_done", "mon_valid", "stat_read_valid"):
            getattr(dut, name).value = 0
        for name in ("tone_delta", "cand_cd", "sweep_cd", "eq_reinit_count", "mon_evm_x", "mon_evm_y",
                     "mon_slips", "mon_scale", "stat_read_index"):
            getattr(dut, name).value = 0
        dut.timing_lock.value = 0
        dut.own_in_force.value = 1
        self.set_cfg(cfg)
        start_clock(dut.clk)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst.value = 0

    def set_cfg(self, cfg):
        defaults = dict(
            ctrl=0, cd=0, timeout_a=0x0064_0190, timeout_b=0x0578_3E80, timeout_c=0x0640_0C80,
            timeout_d=0x320, dwell=0x0002_0003, lock=0x0002_6000, lol=0x0002_8000, demap_ctrl=0,
        )
        defaults.update(cfg)
        for name, value in defaults.items():
            getattr(self.dut, f"cfg_seq_{name}" if name != "demap_ctrl" else "cfg_demap_ctrl").value = value

    @property
    def state(self):
        return value_of(self.dut.stat_seq) & 0xF

    def owned(self):
        value = value_of(self.dut.own_value)
        return [(value >> (32 * k)) & 0xFFFF_FFFF for k in range(6)]

    async def cycle(self, **inputs):
        """One clock: drive inputs for this cycle with a tick, sample outputs after the edge."""
        dut = self.dut
        tick = 1 if not self.gaps else int(self.rng.random() < 0.7)
        dut.tick.value = tick
        for name, value in inputs.items():
            getattr(dut, name).value = value if tick or name.startswith("stat_") else 0
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for name in inputs:
            if name.endswith("valid"):
                getattr(dut, name).value = 0
        self.words += tick
        for name in self.strobes:
            self.strobes[name] += value_of(getattr(dut, name)) and tick
        if self.applied_word is None and value_of(dut.cand_applied):
            self.applied_word = self.words - 1
        for name in self.events:
            self.events[name] += value_of(getattr(dut, name))
        if not self.states or self.states[-1][0] != self.state:
            self.states.append((self.state, self.words))
        return tick

    async def until(self, condition, limit, **inputs):
        for _ in range(limit):
            if condition():
                return
            await self.cycle(**inputs)
        raise AssertionError(f"condition not met within {limit} cycles, states {self.states}")

    async def strobe(self, **inputs):
        """Present a one-tick strobe, retrying on gap cycles."""
        while not await self.cycle(**inputs):
            pass


async def acquire_to_track(bench, delta=5, scale=0x123456):
    dut = bench.dut
    await bench.until(lambda: bench.state == COARSE, 40)
    assert value_of(dut.timing_hold) == 1
    await bench.strobe(tone_valid=1, tone_delta=delta & 0xFFF)
    await bench.until(lambda: bench.state not in (COARSE,), 60)
    dut.timing_lock.value = 1
    await bench.until(lambda: bench.state == CARRIER, 400)
    for _ in range(3):
        if bench.state == TRACK:
            break
        await bench.strobe(mon_valid=1, mon_evm_x=0x1000, mon_evm_y=0x1000, mon_slips=0, mon_scale=scale)
        for _ in range(12):
            await bench.cycle()
    await bench.until(lambda: bench.state == TRACK, 40)


@cocotb.test()
async def provisioned_path(dut):
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    await bench.start(dict(ctrl=ENABLE | CD_PROV | SCALE_AUTO, cd=12345))
    await bench.until(lambda: bench.state == COARSE, 40)
    words, cd, delta, mode, preload, nco, scale = bench.owned(), None, None, None, None, None, None
    assert value_of(dut.own_words) == 0x3F, "COARSE owns every word while the scale is zero"
    assert words[5] == 0 and words[2] == 0 and words[3] == 2, hex(words[3])

    await bench.strobe(tone_valid=1, tone_delta=(-7) & 0xFFF)
    await bench.until(lambda: bench.state == CD_SET, 40)
    words = bench.owned()
    assert words[0] == 12345 and words[1] == (-7) & 0xFFF and words[4] == nco_of(-7), [hex(w) for w in words]
    assert (value_of(dut.stat_seq) >> 64) & 0xFFF == (-7) & 0xFFF
    await bench.until(lambda: bench.state == CLOCK, 40)
    assert value_of(dut.timing_hold) == 0
    for _ in range(40):
        await bench.cycle()
    assert bench.state == CLOCK, "CLOCK left without timing lock"
    dut.timing_lock.value = 1
    await bench.until(lambda: bench.state == CMA, 40)
    assert bench.owned()[2] == 1 and bench.owned()[3] == 2
    await bench.until(lambda: bench.state == DD, 80)
    assert bench.owned()[2] == 2 and bench.owned()[3] == 0
    await bench.until(lambda: bench.state == CARRIER, 80)
    assert value_of(dut.own_words) == 0x3F and bench.owned()[5] == 0

    # one bad window resets the count, then two good windows lock
    await bench.strobe(mon_valid=1, mon_evm_x=0x7000, mon_evm_y=0x1000, mon_slips=0, mon_scale=0xABCDEF)
    for _ in range(12):
        await bench.cycle()
    for _ in range(2):
        await bench.strobe(mon_valid=1, mon_evm_x=0x1000, mon_evm_y=0x2000, mon_slips=0, mon_scale=0xABCDEF)
        assert bench.state == CARRIER
        for _ in range(12):
            await bench.cycle()
    await bench.until(lambda: bench.state == TRACK, 20)
    assert bench.owned()[5] == 0x0ABC_0DEF, hex(bench.owned()[5])
    start = [w for s, w in bench.states if s == COARSE][0]
    locked = [w for s, w in bench.states if s == TRACK][0]
    assert value_of(dut.stat_seq) >> 160 == locked - start, (value_of(dut.stat_seq) >> 160, locked - start)
    assert bench.events["evt_seq_timeout"] == 0


@cocotb.test()
async def timeout_and_fallback(dut):
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    await bench.start(dict(ctrl=ENABLE | CD_PROV | FALLBACK, cd=100, timeout_b=0x0002_0010))
    await bench.until(lambda: bench.state == COARSE, 40)
    await bench.strobe(tone_valid=1, tone_delta=3)
    await bench.until(lambda: bench.state == CLOCK, 60)
    entered = bench.words
    await bench.until(lambda: bench.state == COARSE, 60)
    assert bench.events["evt_seq_timeout"] == 1
    assert 10 <= bench.words - entered <= 21, bench.words - entered
    status = value_of(dut.stat_seq)
    assert status & 0x10, "fallback flag not set"
    assert (status >> 32) & 0xFFFF == 1
    await bench.strobe(tone_valid=1, tone_delta=3)
    await bench.until(lambda: bench.state == SWEEP, 60)

    # a sweep left by a timeout is aborted
    await bench.until(lambda: bench.state == COARSE, 400)
    assert bench.strobes["sweep_abort"] == 1 and bench.strobes["sweep_start"] == 1
    assert (value_of(dut.stat_seq) >> 32) & 0xFFFF == 2

    # clear on read in the cycle of the read
    await bench.cycle(stat_read_valid=1, stat_read_index=STAT_TIMEOUT_COUNT)
    assert (value_of(dut.stat_seq) >> 32) & 0xFFFF == 0


@cocotb.test()
async def sweep_handshake(dut):
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    await bench.start(dict(ctrl=ENABLE))
    await bench.until(lambda: bench.state == COARSE, 40)
    await bench.strobe(tone_valid=1, tone_delta=2)
    await bench.until(lambda: bench.state == SWEEP, 40)
    await bench.until(lambda: bench.strobes["sweep_start"] == 1, 40)
    assert value_of(dut.timing_hold) == 1
    # the candidate is acknowledged at the first step tick that finds it in force
    dut.own_in_force.value = 0
    await bench.strobe(cand_valid=1, cand_cd=(-1500) & 0x3FFFF)
    await bench.until(lambda: bench.owned()[0] == (-1500) & 0x3FFFF, 40)
    for _ in range(35):
        await bench.cycle()
    assert bench.strobes["cand_applied"] == 0, "acknowledged before the candidate was in force"
    dut.own_in_force.value = 1
    released = bench.words
    await bench.until(lambda: bench.strobes["cand_applied"] == 1, 40)
    assert bench.applied_word - released < 10, (bench.applied_word, released)
    assert value_of(dut.cand_block) == (bench.applied_word + LEAD) // 10, (value_of(dut.cand_block), bench.applied_word)
    assert bench.applied_word % 10 == STEP_POS
    await bench.strobe(sweep_done=1, sweep_cd=2222)
    await bench.until(lambda: bench.state == CLOCK, 40)
    assert bench.owned()[0] == 2222
    assert (value_of(dut.stat_seq) >> 96) & 0xFFFF_FFFF == 0x8000_0000 | 2222
    assert bench.strobes["sweep_start"] == 1 and bench.strobes["cand_applied"] == 1


@cocotb.test()
async def loss_of_lock(dut):
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    await bench.start(dict(ctrl=ENABLE | CD_PROV | SCALE_AUTO, cd=77))
    await acquire_to_track(bench)
    assert bench.owned()[5] == 0x0123_0456
    for _ in range(2):
        await bench.strobe(mon_valid=1, mon_evm_x=0x9000, mon_evm_y=0x1000, mon_slips=0, mon_scale=0)
        for _ in range(12):
            await bench.cycle()
    await bench.until(lambda: bench.state == COARSE, 20)
    assert bench.events["evt_loss_of_lock"] == 1 and bench.strobes["lol"] == 1
    assert bench.owned()[5] == 0 and value_of(dut.own_words) == 0x3F

    # the acquisition that follows locks again
    await acquire_to_track(bench, scale=0x654321)
    assert bench.owned()[5] == 0x0654_0321 and bench.events["evt_loss_of_lock"] == 1


@cocotb.test()
async def reset_in_each_state(dut):
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    await bench.start(dict(ctrl=ENABLE | CD_PROV, cd=5))
    for target in (COARSE, CD_SET, CLOCK, CMA, DD, CARRIER):
        await bench.until(lambda: bench.state == COARSE, 60)
        dut.timing_lock.value = 1
        if target != COARSE:
            await bench.strobe(tone_valid=1, tone_delta=1)
        await bench.until(lambda: bench.state == target, 200)
        dut.rst.value = 1
        await bench.cycle()
        dut.rst.value = 0
        assert bench.state == IDLE and value_of(dut.own_words) == 0, target
        assert value_of(dut.timing_hold) == 0


@cocotb.test()
async def qam_dd_owned(dut):
    """16QAM: QAM_DD is owned with mode 3 from DD on, kept through a FORMAT change in TRACK, and 0 after a loss of lock."""
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    await bench.start(dict(ctrl=ENABLE | CD_PROV | SCALE_AUTO, cd=321, demap_ctrl=1))
    seen = {}

    def record():
        seen.setdefault(bench.state, set()).add(bench.owned()[2])
        return False

    await bench.until(lambda: bench.state == COARSE, 40)
    await bench.strobe(tone_valid=1, tone_delta=3)
    dut.timing_lock.value = 1
    for _ in range(400):
        record()
        if bench.state == CARRIER:
            break
        await bench.cycle()
    assert bench.state == CARRIER, bench.states
    assert value_of(dut.own_words) & 0x4, "EQ_CTRL not owned in CARRIER"
    for _ in range(3):
        if bench.state == TRACK:
            break
        await bench.strobe(mon_valid=1, mon_evm_x=0x1000, mon_evm_y=0x1000, mon_slips=0, mon_scale=0x10010)
        for _ in range(12):
            record()
            await bench.cycle()
    await bench.until(lambda: bench.state == TRACK, 40)
    record()
    expected = {COARSE: {0}, CD_SET: {0}, CLOCK: {0}, CMA: {1}, DD: {7}, CARRIER: {7}, TRACK: {7}}
    assert seen == expected, {k: sorted(v) for k, v in seen.items()}

    # FORMAT back to QPSK in TRACK: the owned mode stays until DD is entered again
    bench.set_cfg(dict(ctrl=ENABLE | CD_PROV | SCALE_AUTO, cd=321, demap_ctrl=0))
    for _ in range(40):
        await bench.cycle()
    assert bench.state == TRACK and bench.owned()[2] == 7, hex(bench.owned()[2])

    # loss of lock by the clock: back to COARSE with the grid decisions off
    dut.timing_lock.value = 0
    await bench.until(lambda: bench.state == COARSE, 40)
    assert bench.owned()[2] == 0 and value_of(dut.own_words) == 0x3F
    await bench.strobe(tone_valid=1, tone_delta=3)
    dut.timing_lock.value = 1
    await bench.until(lambda: bench.state == DD, 400)
    assert bench.owned()[2] == 2, f"QPSK DD must leave QAM_DD clear, EQ_CTRL 0x{bench.owned()[2]:x}"

    # disabled: nothing owned, firmware's EQ_CTRL applies whole
    bench.set_cfg(dict(ctrl=0, cd=321, demap_ctrl=1))
    await bench.until(lambda: bench.state == IDLE, 40)
    assert value_of(dut.own_words) == 0


def timeout_cfg(target):
    """Fields that leave every state before `target` at once and time `target` out after two step ticks."""
    fields = dict(timeout_a=0x0064_0190, timeout_b=0x0578_3E80, timeout_c=0x0640_0C80, timeout_d=0x320)
    name, shift = {COARSE: ("timeout_a", 0), CD_SET: ("timeout_a", 16), SWEEP: ("timeout_b", 0),
                   CLOCK: ("timeout_b", 16), CMA: ("timeout_c", 0), DD: ("timeout_c", 16),
                   CARRIER: ("timeout_d", 0)}[target]
    fields[name] = fields[name] & ~(0xFFFF << shift) | 2 << shift
    # the dwell of the timed-out state is longer than its timeout
    fields["dwell"] = {CMA: 0x0001_0010, DD: 0x0010_0001}.get(target, 0x0001_0001)
    fields["ctrl"] = ENABLE if target == SWEEP else ENABLE | CD_PROV
    fields["cd"] = 300
    return fields


@cocotb.test()
async def timeout_in_every_state(dut):
    """Every timed state held on its exit condition times out to COARSE within its two step ticks."""
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    await bench.start(timeout_cfg(COARSE))
    for target in (COARSE, CD_SET, SWEEP, CLOCK, CMA, DD, CARRIER):
        bench.set_cfg(timeout_cfg(target))
        dut.own_in_force.value = 1
        dut.timing_lock.value = int(target != CLOCK)
        dut.rst.value = 1
        await bench.cycle()
        dut.rst.value = 0
        await bench.until(lambda: bench.state == COARSE, 40)
        count = bench.events["evt_seq_timeout"]
        aborts = bench.strobes["sweep_abort"]
        if target != COARSE:
            await bench.strobe(tone_valid=1, tone_delta=1)
            await bench.until(lambda: bench.state == target, 400)
            if target == CD_SET:
                # CD_SET leaves at the first step tick that finds the owned CD in force
                dut.own_in_force.value = 0
        entered = bench.words
        await bench.until(lambda: bench.events["evt_seq_timeout"] > count, 400)
        assert bench.events["evt_seq_timeout"] == count + 1, target
        # entered at a step tick and left two step ticks later, ten words each
        assert 19 <= bench.words - entered <= 21, (STATE_NAMES[target], bench.words - entered)
        assert bench.state == COARSE, (STATE_NAMES[target], STATE_NAMES[bench.state])
        if target != COARSE:
            assert bench.states[-2][0] == target, (STATE_NAMES[target], bench.states[-3:])
        assert bench.strobes["sweep_abort"] == aborts + (target == SWEEP), STATE_NAMES[target]
        await bench.cycle()


@cocotb.test()
async def provisioned_cd_falls_back_to_sweep(dut):
    """A provisioned CD on which the clock never locks, as with the wrong sign: CLOCK times out, the
    fallback sweeps, and the swept CD locks through to TRACK with the fallback flag kept."""
    bench = SeqBench(dut, gaps=SEED % 2 == 0)
    wrong, right = (-4200) & 0x3FFFF, 4200
    await bench.start(dict(ctrl=ENABLE | CD_PROV | FALLBACK, cd=wrong, timeout_b=0x0003_0100))
    await bench.until(lambda: bench.state == COARSE, 40)
    await bench.strobe(tone_valid=1, tone_delta=3)
    await bench.until(lambda: bench.state == CLOCK, 60)
    assert bench.owned()[0] == wrong
    await bench.until(lambda: bench.state == COARSE, 60)
    assert bench.events["evt_seq_timeout"] == 1
    assert value_of(dut.stat_seq) & 0x10, "fallback flag not set"

    await bench.strobe(tone_valid=1, tone_delta=3)
    await bench.until(lambda: bench.state == SWEEP, 60)
    await bench.until(lambda: bench.strobes["sweep_start"] == 1, 40)
    await bench.strobe(cand_valid=1, cand_cd=(-1000) & 0x3FFFF)
    await bench.until(lambda: bench.strobes["cand_applied"] == 1, 60)
    await bench.strobe(sweep_done=1, sweep_cd=right)
    await bench.until(lambda: bench.state == CLOCK, 40)
    assert bench.owned()[0] == right
    dut.timing_lock.value = 1
    await bench.until(lambda: bench.state == CARRIER, 400)
    for _ in range(3):
        if bench.state == TRACK:
            break
        await bench.strobe(mon_valid=1, mon_evm_x=0x1000, mon_evm_y=0x1000, mon_slips=0, mon_scale=0)
        for _ in range(12):
            await bench.cycle()
    await bench.until(lambda: bench.state == TRACK, 40)
    status = value_of(dut.stat_seq)
    assert status & 0x10, f"SEQ_STATE 0x{status & 0xFFFF_FFFF:x}: fallback flag lost"
    assert bench.owned()[0] == right
    assert bench.events["evt_seq_timeout"] == 1 and bench.strobes["sweep_abort"] == 0
