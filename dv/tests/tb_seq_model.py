"""Sequencer against its reference model, every output compared in every cycle."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from dsc_model import seq as seqm
from dsc_model.seq import SeqInputs, SeqModel
from dsc_tb.env import start_clock, value_of

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
COMMIT_HOLD = {16: 127, 160: 129}[P]

CFG_PORTS = dict(
    ctrl="cfg_seq_ctrl",
    cd="cfg_seq_cd",
    timeout_a="cfg_seq_timeout_a",
    timeout_b="cfg_seq_timeout_b",
    timeout_c="cfg_seq_timeout_c",
    timeout_d="cfg_seq_timeout_d",
    dwell="cfg_seq_dwell",
    lock="cfg_seq_lock",
    lol="cfg_seq_lol",
    demap_ctrl="cfg_demap_ctrl",
)
STROBES = ("sweep_start", "cand_applied", "sweep_abort", "lol")
EVENTS = ("evt_seq_timeout", "evt_loss_of_lock")
STAT_NAMES = ("SEQ_STATE", "SEQ_TIMEOUT_COUNT", "SEQ_DELTA", "SEQ_SWEEP_CD", "SEQ_OWN_CD", "SEQ_LOCK_WORDS")


class Tracker:
    """Stands in for the commit tracker of dsc_ctrl and drives own_in_force.

    A latch point copies the owned words into the committed copy when no
    commit is in flight and they differ, or when a firmware commit is
    pending. Either keeps the tracker busy for COMMIT_HOLD words.
    """

    def __init__(self, lead):
        self.lead = lead
        self.copy_words = 0
        self.copy_values = [0] * 6
        self.busy_until = None
        self.firmware_pending = False
        self.firmware_latches = 0

    def reset(self):
        self.__init__(self.lead)

    def equal(self, words, values):
        if words != self.copy_words:
            return False
        return all(values[k] == self.copy_values[k] for k in range(6) if words >> k & 1)

    def step(self, word, words, values):
        """At the root tick of a latch word; returns own_in_force for it."""
        if self.busy_until is not None and word >= self.busy_until:
            self.busy_until = None
        at_latch = (word + self.lead) % 10 == 0 and word + self.lead >= 10
        differs = not self.equal(words, values)
        if at_latch and self.busy_until is None and (differs or self.firmware_pending):
            self.copy_words = words
            self.copy_values = list(values)
            self.busy_until = word + COMMIT_HOLD
            if self.firmware_pending:
                self.firmware_latches += 1
            self.firmware_pending = False
        return int(self.equal(words, values))


class Harness:
    def __init__(self, dut, seed, gaps=0.0, timeout_max=seqm.TIMEOUT_MAX):
        self.dut = dut
        self.rng = random.Random(seed)
        self.gaps = gaps
        self.model = SeqModel(P, N, timeout_max)
        self.tracker = Tracker(self.model.lead)
        self.cfg = dict(seqm.CFG_DEFAULTS)
        self.cycles = 0
        self.word = 0
        self.in_force_override = None
        self.timing_lock = 0
        self.reinit = 0
        self.states = []
        self.event_count = {name: 0 for name in EVENTS}
        self.recent = []
        self.strobe_count = {name: 0 for name in STROBES}

    # driving

    def drive_cfg(self, **cfg):
        self.cfg.update(cfg)
        for name, port in CFG_PORTS.items():
            getattr(self.dut, port).value = self.cfg[name] & 0xFFFF_FFFF

    def _clear_inputs(self):
        dut = self.dut
        for name in ("tone_valid", "cand_valid", "sweep_done", "mon_valid", "stat_read_valid", "tick"):
            getattr(dut, name).value = 0

    async def start(self, cycles=4, **cfg):
        dut = self.dut
        dut.rst.value = 1
        self._clear_inputs()
        for name in ("tone_delta", "cand_cd", "sweep_cd", "eq_reinit_count", "mon_evm_x", "mon_evm_y",
                     "mon_slips", "mon_scale", "stat_read_index"):
            getattr(dut, name).value = 0
        dut.timing_lock.value = 0
        dut.own_in_force.value = 0
        self.drive_cfg(**cfg)
        start_clock(dut.clk)
        await self.reset(cycles)

    async def reset(self, cycles):
        """Hold rst for `cycles` cycles with no tick, as the tick root does."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst.value = 1
        self._clear_inputs()
        dut.eq_reinit_count.value = 0
        self.reinit = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.model.reset()
        self.tracker.reset()
        self.word = 0

    def _in_force(self, owned):
        words, values = owned
        if self.model.word % 10 == self.model.step_position:
            value = self.tracker.step(self.model.word, words, values)
        else:
            # between step ticks the register may hold anything; the unit must not look
            value = self.rng.getrandbits(1)
        if self.in_force_override is not None:
            value = self.in_force_override
        return value

    async def tick(self, tone=None, cand=None, done=None, mon=None, read=False, reinit=False):
        """One tick, after a random number of gap cycles in which the tick's inputs are already on the pins."""
        dut = self.dut
        if reinit:
            self.reinit = (self.reinit + 1) & 0xFFFF
        owned = (self.model.out.own_words, self.model.out.own_value)
        inputs = SeqInputs(
            tone=tone, cand=cand, done=done, mon=mon, timing_lock=self.timing_lock,
            eq_reinit_count=self.reinit, own_in_force=self._in_force(owned),
        )
        dut.tone_valid.value = int(tone is not None)
        dut.tone_delta.value = (tone or 0) & 0xFFF
        dut.cand_valid.value = int(cand is not None)
        dut.cand_cd.value = (cand or 0) & 0x3_FFFF
        dut.sweep_done.value = int(done is not None)
        dut.sweep_cd.value = (done or 0) & 0x3_FFFF
        dut.mon_valid.value = int(mon is not None)
        if mon is not None:
            dut.mon_evm_x.value = mon[0]
            dut.mon_evm_y.value = mon[1]
            dut.mon_slips.value = mon[2]
            dut.mon_scale.value = mon[3]
        dut.timing_lock.value = inputs.timing_lock
        dut.eq_reinit_count.value = inputs.eq_reinit_count
        dut.own_in_force.value = inputs.own_in_force
        while self.gaps and self.rng.random() < self.gaps:
            await self._cycle(False, inputs, False)
        await self._cycle(True, inputs, read)

    async def idle(self, read=False):
        dut = self.dut
        dut.tick.value = 0
        await self._cycle(False, None, read)

    async def _cycle(self, tick, inputs, read):
        dut = self.dut
        dut.tick.value = int(tick)
        read = bool(read)
        dut.stat_read_valid.value = int(read)
        dut.stat_read_index.value = seqm.STAT_TIMEOUT_COUNT if read else self.rng.choice((47, 48, 50, 56))
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.stat_read_valid.value = 0
        dut.tick.value = 0
        if tick:
            strobes = {k: v for k, v in vars(inputs).items() if v is not None and k in ("tone", "cand", "done", "mon")}
            self.recent = (self.recent + [(self.model.word, strobes, inputs.own_in_force)])[-12:]
            expected = self.model.tick(self.cfg, inputs, read_timeout_count=read)
            self.word += 1
        else:
            expected = self.model.idle(read_timeout_count=read)
        self.cycles += 1
        self.compare(expected)

    def compare(self, expected):
        dut = self.dut
        seen_words = value_of(dut.own_words)
        seen_value = value_of(dut.own_value)
        seen_values = [(seen_value >> (32 * k)) & 0xFFFF_FFFF for k in range(6)]
        stat = value_of(dut.stat_seq)
        seen_stat = [(stat >> (32 * k)) & 0xFFFF_FFFF for k in range(6)]
        problems = []
        if seen_words != expected.own_words:
            problems.append(f"own_words {seen_words:#x}, expected {expected.own_words:#x}")
        for k in range(6):
            if expected.own_words >> k & 1 and seen_values[k] != expected.own_value[k]:
                problems.append(f"own_value[{k}] {seen_values[k]:#x}, expected {expected.own_value[k]:#x}")
        for k, name in enumerate(STAT_NAMES):
            if seen_stat[k] != expected.stat[k]:
                problems.append(f"{name} {seen_stat[k]:#x}, expected {expected.stat[k]:#x}")
        if value_of(dut.timing_hold) != expected.timing_hold:
            problems.append(f"timing_hold {value_of(dut.timing_hold)}, expected {expected.timing_hold}")
        enable = getattr(dut, "timing_enable", None)
        if enable is not None and value_of(enable) != expected.timing_enable:
            problems.append(f"timing_enable {value_of(enable)}, expected {expected.timing_enable}")
        for name in STROBES + EVENTS:
            seen = value_of(getattr(dut, name))
            if seen != getattr(expected, name):
                problems.append(f"{name} {seen}, expected {getattr(expected, name)}")
        if expected.cand_applied and value_of(dut.cand_block) != expected.cand_block:
            problems.append(f"cand_block {value_of(dut.cand_block)}, expected {expected.cand_block}")
        if problems:
            recent = self.model.trace[-6:]
            trace = [(w, seqm.STATE_NAMES[s], t, lost) for w, s, t, lost in recent]
            raise AssertionError(
                f"cycle {self.cycles}, word {self.model.word - 1}, model state "
                f"{seqm.STATE_NAMES[self.model.state]}: " + "; ".join(problems) + f"; model trace {trace}; recent ticks {self.recent}"
            )
        for name in EVENTS:
            self.event_count[name] += getattr(expected, name)
        state = expected.stat[0] & 0xF
        if not self.states or self.states[-1][0] != state:
            self.states.append((state, self.model.word))

    @property
    def state(self):
        return self.model.state

    async def run_until(self, condition, limit, **inputs):
        for _ in range(limit):
            if condition():
                return
            await self.tick(**inputs)
        raise AssertionError(f"condition not met within {limit} ticks; states {self.states}")

    async def to_step(self):
        """Advance to just before the next step tick."""
        while self.model.word % 10 != self.model.step_position:
            await self.tick()


def window(evm=0x1000, slips=0, scale=0x0456_123):
    return (evm, evm, slips, scale & 0xFF_FFFF)


# timeouts longer than the commit hold, so a state can settle before it times out
SMALL = dict(
    timeout_a=0x0014_0012, timeout_b=0x0016_0018, timeout_c=0x0019_0017, timeout_d=0x0015,
    dwell=0x0002_0003, lock=0x0302_6000, lol=0x0002_8000,
)

# the input that a state waits for, withheld to make it time out
WITHHELD = {
    seqm.COARSE: "no coarse estimate",
    seqm.CD_SET: "own_in_force held low",
    seqm.SWEEP: "no sweep result",
    seqm.CLOCK: "timing_lock low",
    seqm.CMA: "own_in_force held low",
    seqm.DD: "own_in_force held low",
    seqm.CARRIER: "bad monitor windows",
}


async def drive_to(h, target, tone=9, limit=600):
    """Give each state the input it waits for until `target` is entered."""
    order = (seqm.IDLE, seqm.COARSE, seqm.CD_SET, seqm.SWEEP, seqm.CLOCK, seqm.CMA, seqm.DD, seqm.CARRIER,
             seqm.TRACK)
    for _ in range(limit):
        if h.state == target:
            return
        state = h.state
        h.timing_lock = int(order.index(target) > order.index(seqm.CLOCK))
        inputs = {}
        if state == seqm.COARSE:
            inputs["tone"] = tone
        elif state == seqm.SWEEP and h.model.sweep_started:
            inputs["done"] = 0x2_0001
        elif state == seqm.CARRIER and h.model.word % 10 == 0:
            inputs["mon"] = window()
        await h.tick(**inputs)
    raise AssertionError(f"{seqm.STATE_NAMES[target]} not reached; states {h.states}")


@cocotb.test()
async def timeout_in_each_state(dut):
    """Each state times out after T step ticks, counts it and starts again from COARSE."""
    h = Harness(dut, SEED, gaps=0.3 if SEED % 2 == 0 else 0.0)
    provisioned = seqm.CTRL_ENABLE | seqm.CTRL_CD_PROV
    await h.start(ctrl=provisioned, cd=0x1_2345, **SMALL)
    expected_count = 0
    for state in (seqm.COARSE, seqm.CD_SET, seqm.SWEEP, seqm.CLOCK, seqm.CMA, seqm.DD, seqm.CARRIER):
        h.drive_cfg(ctrl=seqm.CTRL_ENABLE if state == seqm.SWEEP else provisioned)
        h.in_force_override = None
        await drive_to(h, seqm.COARSE)
        await drive_to(h, state)
        entered = h.model.word - 1
        if state in (seqm.CD_SET, seqm.CMA, seqm.DD):
            h.in_force_override = 0
        if state == seqm.CLOCK:
            h.timing_lock = 0
        limit = min(max(seqm.state_timeout(state, h.cfg), 1), seqm.TIMEOUT_MAX)
        left = None
        for _ in range(10 * limit + 20):
            bad = window(evm=0x7000) if state == seqm.CARRIER and h.model.word % 10 == 0 else None
            await h.tick(mon=bad)
            if h.model.timeout_count != expected_count:
                left = h.model.word - 1
                break
        h.in_force_override = None
        expected_count += 1
        assert h.state == seqm.COARSE, (WITHHELD[state], seqm.STATE_NAMES[h.state])
        assert left - entered == 10 * limit, (seqm.STATE_NAMES[state], entered, left, limit)
        assert h.model.timeout_count == expected_count
        assert h.event_count["evt_seq_timeout"] == expected_count
        assert h.model.fallback == 0

    # with FALLBACK set a timeout sends every later acquisition to the sweep
    h.drive_cfg(ctrl=provisioned | seqm.CTRL_FALLBACK)
    await drive_to(h, seqm.CLOCK)
    h.timing_lock = 0
    await h.run_until(lambda: h.state == seqm.COARSE, 10 * 22 + 20)
    assert h.model.fallback == 1 and h.model.out.stat[0] & 0x10
    await drive_to(h, seqm.SWEEP)
    await drive_to(h, seqm.TRACK)
    h.timing_lock = 0
    await h.run_until(lambda: h.state == seqm.COARSE, 40)
    await h.run_until(lambda: h.state == seqm.SWEEP, 300, tone=-5)

    # cleared with ENABLE
    await h.to_step()
    h.drive_cfg(ctrl=0)
    await h.run_until(lambda: h.state == seqm.IDLE, 20)
    assert h.model.fallback == 0
    for _ in range(12):
        await h.tick(read=h.rng.random() < 0.2)


@cocotb.test()
async def reset_in_each_state(dut):
    """A reset in each state returns to IDLE owning nothing; a tick and a read in the first cycle after it."""
    h = Harness(dut, SEED + 10, gaps=0.3 if SEED % 2 == 0 else 0.0)
    ctrl = seqm.CTRL_ENABLE | seqm.CTRL_CD_PROV | seqm.CTRL_SCALE_AUTO
    await h.start(ctrl=ctrl, cd=777, **SMALL)
    for state in (seqm.COARSE, seqm.CD_SET, seqm.CLOCK, seqm.CMA, seqm.DD, seqm.CARRIER, seqm.TRACK, seqm.SWEEP):
        h.drive_cfg(ctrl=ctrl if state != seqm.SWEEP else seqm.CTRL_ENABLE)
        h.timing_lock = 0
        await drive_to(h, state)
        # move to a random point inside the state
        for _ in range(h.rng.randint(0, 12)):
            if h.state != state:
                break
            await h.tick()
        await h.reset(h.rng.randint(1, 5))
        assert value_of(dut.own_words) == 0 and value_of(dut.timing_hold) == 0
        await h.tick(read=True, tone=3)
        assert h.state == seqm.IDLE


@cocotb.test()
async def firmware_commits_during_acquisition(dut):
    """Firmware commits hold the tracker, so the owned values take effect late and each state settles late."""
    h = Harness(dut, SEED + 20, gaps=0.3 if SEED % 2 == 0 else 0.0)
    ctrl = seqm.CTRL_ENABLE | seqm.CTRL_CD_PROV | seqm.CTRL_SCALE_AUTO
    await h.start(ctrl=ctrl, cd=0x3_F000, demap_ctrl=1, **SMALL)
    h.drive_cfg(timeout_a=0x0040_0040, timeout_b=0x0040_0040, timeout_c=0x0040_0040, timeout_d=0x40)
    h.timing_lock = 1
    settle_waits = []
    entered = None
    for _ in range(1500):
        if h.model.word % 10 == 0 and h.rng.random() < 0.4:
            h.tracker.firmware_pending = True
        mon = window(evm=0x2000, scale=h.rng.getrandbits(24)) if h.model.word % 10 == 2 else None
        tone = h.rng.randint(-40, 40) if h.state == seqm.COARSE else None
        before = (h.state, h.model.settled)
        await h.tick(mon=mon, tone=tone)
        if h.state != before[0]:
            entered = h.model.word
        elif not before[1] and h.model.settled and entered is not None:
            settle_waits.append(h.model.word - entered)
        if h.state == seqm.TRACK and h.model.settled:
            break
    assert h.state == seqm.TRACK, h.states
    assert h.model.out.own_value[seqm.OWN_EQ] == seqm.MODE_RDE | 1 << 2, "RDE and grid decisions from DD on in 16QAM"
    assert h.tracker.firmware_latches > 0
    assert max(settle_waits) > 10, settle_waits


@cocotb.test()
async def random_traffic(dut):
    """Random strobes, windows, re-seeds, lock changes, configuration changes, reads and resets."""
    h = Harness(dut, SEED + 30, gaps=0.25)
    rng = h.rng
    await h.start(ctrl=seqm.CTRL_ENABLE, **SMALL)
    visited = set()
    outstanding = False
    calm = False
    for count in range(12000):
        # calm stretches let an acquisition reach TRACK, stormy ones break it
        if count % 600 == 0:
            calm = rng.random() < 0.5
            if calm:
                h.drive_cfg(ctrl=rng.choice((1, 3, 9, 11)))
                h.timing_lock = 1
        storm = 0.0 if calm else 1.0
        if rng.random() < 0.004 * storm:
            await h.reset(rng.randint(1, 4))
            continue
        if rng.random() < 0.002 * storm:
            h.drive_cfg(ctrl=rng.choice((0, 1, 3, 5, 7, 9, 11, 15, 15, 15)))
        if rng.random() < 0.005 * storm:
            # outside IDLE a timeout is only raised, never lowered below the age of a state
            # (see timeout_lowered_in_state)
            def timeout(name):
                fields = []
                for shift in (0, 16):
                    old = h.cfg[name] >> shift & 0xFFFF
                    low = 25 if h.state == seqm.IDLE else max(old, 25)
                    fields.append(rng.randint(low, max(low, 40)) << shift)
                return fields[0] | fields[1]
            h.drive_cfg(
                timeout_a=timeout("timeout_a"),
                timeout_b=timeout("timeout_b"),
                timeout_c=timeout("timeout_c"),
                timeout_d=timeout("timeout_d") & 0xFFFF,
                dwell=rng.randint(0, 3) << 16 | rng.randint(0, 3),
                lock=rng.randint(0, 2) << 24 | rng.randint(0, 3) << 16 | rng.choice((0x4000, 0x6000)),
                lol=rng.randint(0, 3) << 16 | rng.choice((0x6000, 0x8000)),
                demap_ctrl=rng.getrandbits(2),
                cd=rng.getrandbits(18),
            )
        if rng.random() < 0.005 * storm:
            h.timing_lock ^= 1
        if rng.random() < 0.01:
            h.tracker.firmware_pending = True
        tone = rng.getrandbits(12) if rng.random() < 0.05 else None
        # the estimator sends no candidate before the last one is acknowledged
        if h.model.out.cand_applied or h.model.out.sweep_start or h.state != seqm.SWEEP:
            outstanding = False
        cand = None
        if not outstanding and rng.random() < 0.03:
            cand = rng.getrandbits(18)
            outstanding = True
        done = rng.getrandbits(18) if rng.random() < 0.01 else None
        mon = None
        if rng.random() < 0.08:
            if calm:
                mon = (rng.randint(0, 0x6000), rng.randint(0, 0x6000), 0, rng.getrandbits(24))
            else:
                mon = (rng.choice((0x3000, 0x6000, 0x6001, 0x7000, 0x8000, 0x8001, 0xFFFF)),
                       rng.choice((0x3000, 0x6000, 0x7000, 0x8001)), rng.choice((0, 0, 0, 1, 2, 255)),
                       rng.getrandbits(24))
        await h.tick(tone=tone, cand=cand, done=done, mon=mon, reinit=rng.random() < 0.005 * storm,
                     read=rng.random() < 0.01)
        if rng.random() < 0.02:
            await h.idle(read=rng.random() < 0.5)
        visited.add(h.state)
    assert visited == set(range(9)), f"states visited {sorted(visited)}"


@cocotb.test()
async def timeout_lowered_in_state(dut):
    """A commit that lowers the timeout of the current state below its age times it out at the next step tick."""
    h = Harness(dut, SEED + 40)
    await h.start(ctrl=seqm.CTRL_ENABLE | seqm.CTRL_CD_PROV, cd=50, **SMALL)
    await drive_to(h, seqm.CLOCK)
    h.timing_lock = 0
    for _ in range(120):
        await h.tick()
    assert h.state == seqm.CLOCK and h.model.age >= 10, h.model.age
    h.drive_cfg(timeout_b=0x0003_0018)
    await h.run_until(lambda: h.model.timeout_count == 1, 12)
    assert h.state == seqm.COARSE


@cocotb.test()
async def timeout_count_saturates(dut):
    """A COARSE timeout of one step tick times out at every step tick until the count saturates at 0xFFFF."""
    h = Harness(dut, SEED + 50)
    await h.start(ctrl=seqm.CTRL_ENABLE, **dict(SMALL, timeout_a=0x0014_0001))
    await h.run_until(lambda: h.model.timeout_count == 0xFFFE, 10 * 0xFFFF + 40)
    await h.run_until(lambda: h.model.timeout_count == 0xFFFF, 12)
    events = h.event_count["evt_seq_timeout"]
    assert events == 0xFFFF
    for _ in range(25):
        await h.tick()
    assert h.model.timeout_count == 0xFFFF and h.event_count["evt_seq_timeout"] >= events + 2

    # a read at a step tick that times out returns the saturated count and leaves 1
    await h.to_step()
    assert (value_of(dut.stat_seq) >> 32) & 0xFFFF == 0xFFFF
    await h.tick(read=True)
    assert h.model.timeout_count == 1
    await h.idle(read=True)
    assert h.model.timeout_count == 0 and (value_of(dut.stat_seq) >> 32) & 0xFFFF == 0


@cocotb.test()
async def fallback_from_each_state(dut):
    """With CD_PROV and FALLBACK a timeout in any state sets the fallback flag, so the retry sweeps."""
    h = Harness(dut, SEED + 60, gaps=0.3 if SEED % 2 == 0 else 0.0)
    ctrl = seqm.CTRL_ENABLE | seqm.CTRL_CD_PROV | seqm.CTRL_FALLBACK
    await h.start(ctrl=ctrl, cd=0x2_0F00, **SMALL)
    for state in (seqm.COARSE, seqm.CD_SET, seqm.CLOCK, seqm.CMA, seqm.DD, seqm.CARRIER, seqm.SWEEP):
        h.in_force_override = None
        await drive_to(h, seqm.COARSE)
        if state == seqm.SWEEP:
            # the sweep is reached through the flag set by a timeout of CLOCK
            await drive_to(h, seqm.CLOCK)
            h.timing_lock = 0
            await h.run_until(lambda: h.state == seqm.COARSE, 10 * 0x16 + 20)
        await drive_to(h, state)
        count = h.model.timeout_count
        if state in (seqm.CD_SET, seqm.CMA, seqm.DD):
            h.in_force_override = 0
        if state == seqm.CLOCK:
            h.timing_lock = 0
        limit = min(max(seqm.state_timeout(state, h.cfg), 1), seqm.TIMEOUT_MAX)
        for _ in range(10 * limit + 20):
            bad = window(evm=0x7000) if state == seqm.CARRIER and h.model.word % 10 == 0 else None
            await h.tick(mon=bad)
            if h.model.timeout_count != count:
                break
        h.in_force_override = None
        assert h.state == seqm.COARSE and h.model.fallback == 1, (WITHHELD[state], h.states[-4:])
        assert h.model.out.stat[0] & 0x10
        await h.run_until(lambda: h.state != seqm.COARSE, 300, tone=-3)
        assert h.state == seqm.SWEEP, f"retry after a timeout in {seqm.STATE_NAMES[state]} went to {h.states[-2:]}"

        # clearing ENABLE clears the flag, and the next acquisition takes the provisioned CD again
        await h.to_step()
        h.drive_cfg(ctrl=0)
        await h.run_until(lambda: h.state == seqm.IDLE, 20)
        assert h.model.fallback == 0
        h.drive_cfg(ctrl=ctrl)
        await h.run_until(lambda: h.state == seqm.COARSE, 20)


@cocotb.test()
async def reset_in_idle(dut):
    """A reset in IDLE with ENABLE clear, then ENABLE at the first tick after it."""
    h = Harness(dut, SEED + 70, gaps=0.3 if SEED % 2 == 0 else 0.0)
    await h.start(ctrl=0, **SMALL)
    for _ in range(h.rng.randint(20, 40)):
        await h.tick(tone=5)
    assert h.state == seqm.IDLE
    await h.reset(h.rng.randint(1, 5))
    h.drive_cfg(ctrl=seqm.CTRL_ENABLE | seqm.CTRL_CD_PROV)
    await h.tick(read=True, tone=3)
    await drive_to(h, seqm.CD_SET)
