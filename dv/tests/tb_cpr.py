import math
import os

import cocotb
import numpy as np

from dsc_model import cpr, fixed, foe
from dsc_tb.env import value_of
from dsc_tb.word import WordBench

P = int(os.environ.get("DSC_P", "16"))
SEED = int(os.environ.get("DSC_SEED", "1"))
SYMS = P // 2
EQ_W = cpr.EQ_W
PH_W = cpr.PH_W
OUTPUTS = ("m_cpr_valid", "m_cpr_first", "m_cpr_epoch", "m_cpr_x", "m_cpr_y", "m_ph_valid", "m_ph_x", "m_ph_y", "stat_cpr")


def with_noise_bits(rng, word, width):
    # bits outside the fields must be ignored
    if rng.random() < 0.3:
        word |= int(rng.integers(0, 1 << (32 - width))) << width
    return word


def ctrl_word(rng, shift, window=None):
    if window is None:
        return with_noise_bits(rng, shift, 4)
    return with_noise_bits(rng, shift | int(rng.integers(0, 16)) << 4 | window << 8, 10)


def fields(rng, shift, qam16=None, level=None):
    """Committed CPR_CTRL, DEMAP_CTRL and DEMAP_LEVEL words."""
    qam16 = int(rng.integers(0, 2)) if qam16 is None else qam16
    level = int(rng.integers(0, 512)) if level is None else level
    return ctrl_word(rng, shift), with_noise_bits(rng, qam16 | int(rng.integers(0, 2)) << 1, 2), with_noise_bits(rng, level, 9)


class Nco:
    """NCO of the frequency recovery, shared by both polarizations.

    ``freq`` is F in 2^-20 turn per symbol. The carrier phases of the tests are
    those left by an NCO that stays at ``reference``, so a word is turned by
    F - reference only.
    """

    def __init__(self, seed, freq=None):
        rng = np.random.default_rng(seed)
        self.phase = int(rng.integers(0, 1 << foe.PHASE_W))
        self.freq = int(rng.integers(-(1 << 17), 1 << 17)) if freq is None else freq
        self.reference = self.freq
        self.removed = 0

    def turned(self):
        """Phase in radians removed from each symbol of the next word by F - reference."""
        k = np.arange(SYMS)
        return 2 * np.pi * (self.removed + k * (self.freq - self.reference)) / (1 << foe.PHASE_W)

    def ports(self):
        return self.phase, self.freq % (1 << foe.PHASE_W)

    def advance(self):
        self.phase = (self.phase + SYMS * self.freq) % (1 << foe.PHASE_W)
        self.removed += SYMS * (self.freq - self.reference)


class Carrier:
    """QPSK or 16QAM symbols on a carrier phase that the tests shape word by word.

    ``level`` is the inner 16QAM level d in symbol LSB, None for QPSK.
    """

    def __init__(self, rng, amplitude=200.0, noise=3.0, level=None):
        self.rng = rng
        self.amplitude = amplitude
        self.noise = noise
        self.level = level
        self.phase = 0.0
        self.rate = 0.0
        self.steps = {}
        self.symbol = 0

    def word(self, turned=0.0):
        n = self.symbol + np.arange(SYMS)
        phase = self.phase + self.rate * np.arange(SYMS) - turned
        for at, size in self.steps.items():
            phase = phase + size * (n >= at)
        if self.level is None:
            data = self.rng.integers(0, 4, SYMS)
            z = self.amplitude * np.exp(1j * (np.pi / 4 + np.pi / 2 * data + phase))
        else:
            points = self.rng.choice([-3, -1, 1, 3], SYMS) + 1j * self.rng.choice([-3, -1, 1, 3], SYMS)
            z = self.level * points * np.exp(1j * phase)
        z = z + self.noise * (self.rng.standard_normal(SYMS) + 1j * self.rng.standard_normal(SYMS))
        self.phase += self.rate * SYMS
        self.symbol += SYMS
        re = np.clip(np.round(z.real), -512, 511).astype(np.int64)
        im = np.clip(np.round(z.imag), -512, 511).astype(np.int64)
        return re, im


class CprBench(WordBench):
    BUS = "s_foe"
    CONFIG = ("cfg_cpr_ctrl", "cfg_demap_ctrl", "cfg_demap_level")
    EXTRA = ("nco", "freq")

    def __init__(self, dut, seed, ctrl=cpr.CTRL_RESET, demap_ctrl=cpr.DEMAP_CTRL_RESET, demap_level=cpr.DEMAP_LEVEL_RESET):
        super().__init__(dut, seed, (ctrl, demap_ctrl, demap_level), SYMS, EQ_W)
        self.model = cpr.CprModel(P, *self.cfg)
        self.latency = self.model.latency
        self.carrier = Carrier(self.rng)
        self.second = None
        self.nco = Nco(seed + 1000)
        self.expected = None
        self.events = 0
        self.event_ticks = []
        self.sent_freqs = []
        self.tracked = []

    def sample(self):
        return tuple(value_of(getattr(self.dut, name)) for name in OUTPUTS), value_of(self.dut.evt_cpr_slip)

    def compare(self, now, event):
        expected = self.expected
        where = f"after tick {self.ticks - 1}"
        valid, first, epoch, data_x, data_y, ph_valid, ph_x, ph_y, stat = now
        count, phase = stat & 0xFFFF_FFFF, stat >> 32
        assert count == expected.stat & 0xFFFF_FFFF, f"{where}: CPR_SLIP_COUNT {count:#010x}, expected {expected.stat & 0xFFFF_FFFF:#010x}"
        assert event == expected.event, f"{where}: evt_cpr_slip {event}, expected {expected.event}"
        assert phase == expected.stat >> 32, f"{where}: CPR_PHASE {phase:#010x}, expected {expected.stat >> 32:#010x}"
        assert valid == expected.valid, f"{where}: m_cpr_valid {valid}, expected {expected.valid}"
        assert ph_valid == valid, f"{where}: m_ph_valid {ph_valid} differs from m_cpr_valid {valid}"
        if not valid:
            return
        assert (first, epoch) == (expected.first, expected.epoch), (
            f"{where}: first, epoch {(first, epoch)}, expected {(expected.first, expected.epoch)}"
        )
        self.assert_symbols(where, "m_cpr_x", data_x, expected.x)
        self.assert_symbols(where, "m_cpr_y", data_y, expected.y)
        for name, word, phases in (("x", ph_x, expected.ph_x), ("y", ph_y, expected.ph_y)):
            got = fixed.unpack(word, SYMS, PH_W, signed=False)
            bad = np.flatnonzero(got != phases)
            assert bad.size == 0, f"{where}: m_ph_{name} position {bad[0]} is {got[bad[0]]}, expected {phases[bad[0]]}"
        self.compared += 1

    def check(self, sampled, tick):
        now, event = sampled
        if self.previous is None:
            return
        if self.previous_rst:
            assert now[0] == 0 and now[5] == 0, "m_cpr_valid or m_ph_valid set in the cycle after a reset cycle"
            assert now[8] == 0, f"stat_cpr {now[8]:#x} after a reset cycle"
            assert event == 0, "evt_cpr_slip set in the cycle after a reset cycle"
        elif self.previous_tick:
            self.compare(now, event)
        else:
            assert now == self.previous[0], "m_cpr_*, m_ph_* or stat_cpr changed in a cycle without a tick"
            assert event == 0, "evt_cpr_slip set in a cycle that does not follow a tick"

    async def cycle(self, rst=0, tick=0, valid=0, first=0, x=None, y=None, nco=0, freq=0, cfg=None):
        await super().cycle(rst, tick, valid, first, x, y, cfg, nco=nco, freq=freq)

    def expect(self, valid, first, x, y, nco, freq):
        self.expected = self.model.step(valid, first, self.epoch, x, y, nco, freq, *self.cfg)
        self.events += self.expected.event
        if self.expected.event:
            self.event_ticks.append(self.ticks)
        if valid:
            self.sent_freqs.append(freq)
        if self.expected.valid:
            self.tracked.append((self.expected.unwrapped, self.sent_freqs.pop(0)))

    def reset_model(self):
        self.model.reset(*self.cfg)
        self.sent_freqs = []
        self.tracked = []

    def symbols(self, kind):
        if kind == "carrier":
            return self.carrier.word()
        if kind == "small":
            return self.rng.integers(-24, 25, SYMS), self.rng.integers(-24, 25, SYMS)
        if kind == "edge":
            pick = np.array([-512, 511, -511, 510, 0, -1, 1, 362, -362])
            return self.rng.choice(pick, SYMS), self.rng.choice(pick, SYMS)
        if kind == "zero":
            return np.zeros(SYMS, dtype=np.int64), np.zeros(SYMS, dtype=np.int64)
        return self.rng.integers(-512, 512, SYMS), self.rng.integers(-512, 512, SYMS)

    def new_fields(self, shifts, qam16=None, levels=None):
        if qam16 == "toggle":
            qam16 = 1 - (self.cfg[1] & 1)
        shift = int(self.rng.integers(shifts[0], shifts[1] + 1))
        level = None if levels is None else int(self.rng.integers(levels[0], levels[1] + 1))
        return fields(self.rng, shift, qam16, level)

    async def word(self, kind, valid=1, loads=0.0, shifts=(1, 4), qam16=None, levels=None):
        """One tick with a word; a first word may start a new epoch with new fields."""
        first = int(valid and self.ticks % 10 == 0)
        cfg = None
        if first and self.rng.random() < loads:
            self.epoch = (self.epoch + 1) % 4
            cfg = self.new_fields(shifts, qam16, levels)
        elif self.rng.random() < 0.1:
            # committed word changes without an epoch must not be taken
            cfg = fields(self.rng, int(self.rng.integers(0, 16)))
        turned = self.nco.turned()
        x = self.carrier.word(turned) if kind == "carrier" else self.symbols(kind)
        y = self.carrier_y(kind, x, turned)
        # drawn for every word, so that each seed keeps its symbols
        nco = int(self.rng.integers(0, 1 << 20))
        freq = int(self.rng.integers(0, 1 << 20))
        if kind == "carrier":
            # the carrier was turned by the NCO that the word carries
            nco, freq = self.nco.ports()
            self.nco.advance()
        await self.cycle(tick=1, valid=valid, first=first, x=x, y=y, nco=nco, freq=freq, cfg=cfg)

    def carrier_y(self, kind, x, turned):
        if kind != "carrier":
            return self.symbols(kind)
        if self.second is not None:
            return self.second.word(turned)
        # Y carries the conjugate, so the two polarizations slip in opposite directions
        assert self.nco.freq == self.nco.reference and self.nco.removed == 0, "an NCO step needs a second carrier"
        return x[0], -x[1]

    def slips_without_feed_forward(self, shift):
        """Slips that the track of the model would count on the compared words if F were held."""
        tracks = (cpr.Polarization(SYMS), cpr.Polarization(SYMS))
        return [sum(track.follow(unwrapped[pol], shift) for unwrapped, _ in self.tracked) for pol, track in enumerate(tracks)]

    async def traffic(self, words, density=0.6, kind="random", invalid=0.1, loads=0.0, shifts=(1, 4), qam16=None, levels=None):
        sent = 0
        while sent < words:
            if self.gaps.random() >= density:
                await self.cycle()
                continue
            valid = int(self.rng.random() >= invalid)
            await self.word(kind, valid, loads, shifts, qam16, levels)
            sent += 1


@cocotb.test()
async def random_words(dut):
    """Full-range, edge and small symbols with random gaps, invalid words and loads of CPR_CTRL."""
    bench = CprBench(dut, SEED)
    await bench.start()
    for kind in ("random", "edge", "small", "random"):
        await bench.traffic(80, density=0.6, kind=kind, invalid=0.15, loads=0.6)
    await bench.flush()
    assert bench.compared >= 250


@cocotb.test()
async def ramp_across_quadrants(dut):
    """A carrier ramp of 10 degrees per group crosses quadrants inside words and on word boundaries."""
    bench = CprBench(dut, SEED + 10)
    bench.carrier.rate = np.radians(10.0) / cpr.GROUP * (1 if SEED % 2 else -1)
    await bench.start()
    await bench.traffic(200, density=0.7, kind="carrier", invalid=0.0)
    await bench.flush()
    assert bench.compared >= 190
    turns = abs(bench.carrier.phase) / (2 * np.pi)
    assert turns > 4


@cocotb.test()
async def slips_on_boundaries(dut):
    """Staircases of 30 degree steps whose quadrant crossing falls inside a group, on a group and on a word boundary."""
    bench = CprBench(dut, SEED + 20, ctrl=4)
    await bench.start()
    for offset in (6, 4, 0, SYMS // 2 if P > 16 else 4):
        for _ in range(3):
            await bench.cycle(rst=1, cfg=(4, 0, cpr.DEMAP_LEVEL_RESET))
        bench.carrier = Carrier(bench.rng)
        edge = 20 * SYMS + offset
        for at in (edge - 24, edge, edge + 24):
            bench.carrier.steps[at] = np.radians(30.0)
        before = bench.events
        await bench.traffic(40, density=0.7, kind="carrier", invalid=0.0)
        await bench.flush()
        # X and Y slip in opposite directions, on the same word or on neighbouring ones
        assert bench.model.slip_count == [1, 1], f"slip counts {bench.model.slip_count} for the staircase at {edge}"
        assert bench.events - before in (1, 2)


@cocotb.test()
async def window_edges(dut):
    """Runs of one to three valid words between invalid ones, so windows end on word boundaries, in both formats."""
    bench = CprBench(dut, SEED + 30)
    bench.carrier.rate = np.radians(3.0) / cpr.GROUP
    await bench.start()
    await window_runs(bench, 0, None)
    await bench.flush()
    await bench.cycle(rst=1, cfg=(3, 1, 90))
    bench.carrier = Carrier(bench.rng, level=90)
    bench.carrier.rate = np.radians(3.0) / cpr.GROUP
    await window_runs(bench, 1, (90, 90))
    await bench.flush()
    assert bench.compared >= 200
    assert bench.model.formats == {0, 1}


async def window_runs(bench, qam16, levels):
    for _ in range(60):
        for _ in range(bench.gaps.randint(1, 3)):
            await bench.word("carrier", valid=1, loads=0.3, qam16=qam16, levels=levels)
        for _ in range(bench.gaps.randint(1, 3)):
            await bench.word("carrier", valid=0)
        if bench.gaps.random() < 0.3:
            await bench.cycle()


@cocotb.test()
async def track_shift_in_flight(dut):
    """New TRACK_SHIFT values at new epochs while a fast ramp keeps the track outside and back."""
    bench = CprBench(dut, SEED + 40)
    await bench.start()
    for degrees in (8.0, -2.0, 12.0, 0.0, -9.0):
        bench.carrier.rate = np.radians(degrees) / cpr.GROUP
        await bench.traffic(50, density=0.8, kind="carrier", invalid=0.05, loads=0.8, qam16=0)
    await bench.flush()
    assert bench.events >= 1, f"only {bench.events} slip events"


@cocotb.test()
async def reset_in_traffic(dut):
    """Resets of 1 to 4 cycles with words in flight, each followed by a valid word in the first cycle after it."""
    bench = CprBench(dut, SEED + 50)
    bench.carrier.rate = np.radians(7.0) / cpr.GROUP
    await bench.start()
    for length in (1, 3, 2, 4):
        await bench.traffic(40, density=0.7, kind="carrier" if length % 2 else "random", loads=0.5, qam16=0)
        for _ in range(length):
            await bench.cycle(rst=1, cfg=fields(bench.rng, int(bench.rng.integers(1, 5)), qam16=0))
        await bench.word("carrier")
        await bench.traffic(50, density=0.7, kind="carrier")
    await bench.flush()
    assert bench.compared >= 150


@cocotb.test()
async def back_to_back_slips(dut):
    """Slips in X and then in Y on consecutive ticks, so evt_cpr_slip stays high for two cycles."""
    bench = CprBench(dut, SEED + 60, ctrl=4)
    await bench.start()
    for offset in (0, 4):
        for _ in range(2):
            await bench.cycle(rst=1, cfg=(4, 0, cpr.DEMAP_LEVEL_RESET))
        bench.carrier = Carrier(bench.rng)
        bench.second = Carrier(bench.rng)
        edge = 20 * SYMS + offset
        for at in (edge - 24, edge, edge + 24):
            bench.carrier.steps[at] = np.radians(30.0)
            bench.second.steps[at + SYMS] = np.radians(30.0)
        await bench.traffic(40, density=1.0, kind="carrier", invalid=0.0)
        await bench.flush()
    pairs = sum(1 for a, b in zip(bench.event_ticks, bench.event_ticks[1:]) if b == a + 1)
    assert pairs >= 2, f"slip events at ticks {bench.event_ticks}"


@cocotb.test()
async def qam16_ramp(dut):
    """16QAM on a ramp of 6 degrees per group, tracked by the blind phase search across quadrants."""
    bench = CprBench(dut, SEED + 70, ctrl=3, demap_ctrl=1, demap_level=90)
    bench.carrier = Carrier(bench.rng, noise=2.0, level=90)
    bench.carrier.rate = np.radians(6.0) / cpr.GROUP * (1 if SEED % 2 else -1)
    await bench.start()
    await bench.traffic(200, density=0.7, kind="carrier", invalid=0.0)
    await bench.flush()
    assert bench.compared >= 190
    assert abs(bench.carrier.phase) / (2 * np.pi) > 2


@cocotb.test()
async def bps_ties(dut):
    """Zero words, symbols on exact points at phases between trials, a level of 0 and full-range symbols."""
    bench = CprBench(dut, SEED + 80, ctrl=2, demap_ctrl=1, demap_level=64)
    await bench.start()
    for phase in (0.0, 32.0, 36.0, 4.0, -28.0):
        bench.carrier = Carrier(bench.rng, noise=0.0, level=64)
        bench.carrier.phase = 2 * np.pi * phase / 4096
        await bench.traffic(12, density=0.8, kind="carrier", invalid=0.0)
        # zero runs longer than the phase-search window at the reduced size
        await bench.traffic(max(6, -(-(2 * cpr.BPS_HALF + 1) // cpr.groups_per_word(P)) + 1), density=0.8, kind="zero",
                            invalid=0.0)
    for level in (0, 1, 255, 511):
        await bench.cycle(rst=1, cfg=(2, 1, level))
        await bench.traffic(30, density=0.8, kind="random", invalid=0.1)
        await bench.traffic(6, density=0.8, kind="edge", invalid=0.0)
    await bench.flush()
    assert bench.model.ties[0] >= 10, f"coarse ties {bench.model.ties}"
    assert bench.model.ties[1] >= 10, f"fine ties {bench.model.ties}"


@cocotb.test()
async def qam16_gain(dut):
    """16QAM whose grid sits below the configured level, with the gain loop on, then held, then reset."""
    level = 80
    ctrl = 3 | 2 << 4
    bench = CprBench(dut, SEED + 110, ctrl=ctrl, demap_ctrl=1, demap_level=level)
    bench.carrier = Carrier(bench.rng, noise=6.0, level=72)
    bench.carrier.rate = np.radians(1.0) / cpr.GROUP
    await bench.start()
    await bench.traffic(300, density=0.7, kind="carrier", invalid=0.05)
    await bench.flush()
    wanted = math.sqrt(10 * level**2 / (10 * 72**2 + 2 * 6.0**2))
    for gain in bench.model.gains:
        assert abs(gain.gain / 1024 - wanted) < 0.06 * wanted, f"gain {gain.gain / 1024:.3f}, wanted {wanted:.3f}"

    # a gain shift of 0 holds the gain
    held = [gain.acc for gain in bench.model.gains]
    bench.epoch = (bench.epoch + 1) % 4
    await bench.cycle(tick=1, valid=1, first=1, x=bench.carrier.word(), y=bench.carrier.word(), cfg=(3, 1, level))
    await bench.traffic(40, density=0.7, kind="carrier", invalid=0.0)
    await bench.flush()
    assert [gain.acc for gain in bench.model.gains] == held

    # reset in traffic returns the gain to 1.0
    await bench.traffic(5, density=1.0, kind="carrier", invalid=0.0)
    await bench.cycle(rst=1, cfg=(ctrl, 1, level))
    assert [gain.gain for gain in bench.model.gains] == [1024, 1024]
    await bench.traffic(40, density=0.7, kind="carrier", invalid=0.0)
    await bench.flush()
    assert bench.compared >= 350


@cocotb.test()
async def format_switch(dut):
    """QPSK and 16QAM words alternate at new epochs under traffic with gaps, with levels that follow the symbols."""
    bench = CprBench(dut, SEED + 90, ctrl=3, demap_ctrl=0, demap_level=80)
    bench.carrier = Carrier(bench.rng, noise=2.0, level=80)
    bench.carrier.rate = np.radians(2.0) / cpr.GROUP
    await bench.start()
    await bench.traffic(300, density=0.6, kind="carrier", invalid=0.05, loads=0.8, qam16="toggle", levels=(76, 84))
    await bench.flush()
    assert bench.compared >= 250
    assert bench.model.switches >= 10, f"only {bench.model.switches} format changes"


@cocotb.test()
async def one_cycle_reset_after_slip(dut):
    """A reset of one cycle while the slip counts are not zero, then traffic."""
    bench = CprBench(dut, SEED + 100, ctrl=4)
    await bench.start()
    edge = 20 * SYMS
    for at in (edge - 24, edge, edge + 24):
        bench.carrier.steps[at] = np.radians(30.0)
    await bench.traffic(40, density=0.8, kind="carrier", invalid=0.0)
    await bench.flush()
    assert bench.model.slip_count == [1, 1]
    await bench.cycle(rst=1, cfg=(4, 0, cpr.DEMAP_LEVEL_RESET))
    bench.carrier = Carrier(bench.rng)
    await bench.word("carrier")
    await bench.traffic(40, density=0.8, kind="carrier", invalid=0.0)
    await bench.flush()
    assert bench.compared >= 70


@cocotb.test()
async def window_lengths(dut):
    """Every VV_WINDOW code on a noisy wandering carrier with gaps and invalid words, entered by a reset in traffic."""
    bench = CprBench(dut, SEED + 120)
    await bench.start()
    for code in (0, 1, 2, 3, 0):
        # the previous code's words are still in flight when the reset comes
        for _ in range(2):
            await bench.cycle(rst=1, cfg=(ctrl_word(bench.rng, 3, code), 0, cpr.DEMAP_LEVEL_RESET))
        bench.carrier = Carrier(bench.rng, noise=45.0)
        bench.carrier.rate = np.radians(float(bench.rng.uniform(-1.5, 1.5))) / cpr.GROUP
        bench.carrier.steps[int(bench.rng.integers(10, 30)) * SYMS + 2] = np.radians(35.0)
        await bench.traffic(100, density=0.7, kind="carrier", invalid=0.15)
    await bench.flush()
    assert bench.compared >= 200


@cocotb.test()
async def window_switch_in_flight(dut):
    """VV_WINDOW changes at new epochs under traffic, so one window holds groups of words with different codes."""
    bench = CprBench(dut, SEED + 130, ctrl=3)
    bench.carrier = Carrier(bench.rng, noise=40.0)
    bench.carrier.rate = np.radians(0.8) / cpr.GROUP
    await bench.start()
    codes = []
    while bench.ticks < 400:
        if bench.gaps.random() >= 0.7:
            await bench.cycle()
            continue
        valid = int(bench.rng.random() >= 0.1)
        first = int(valid and bench.ticks % 10 == 0)
        cfg = None
        if first and bench.rng.random() < 0.7:
            bench.epoch = (bench.epoch + 1) % 4
            code = int(bench.rng.integers(0, 4))
            codes.append(code)
            cfg = (ctrl_word(bench.rng, 3, code), 0, cpr.DEMAP_LEVEL_RESET)
        x = bench.carrier.word()
        await bench.cycle(tick=1, valid=valid, first=first, x=x, y=(x[0], -x[1]), nco=0, freq=0, cfg=cfg)
    await bench.flush()
    assert set(codes) == {0, 1, 2, 3}, f"codes {codes}"
    assert bench.compared >= 300


# NCO steps in 2^-20 turn per symbol: the word of a step spreads the distances of
# its groups by up to (P/2 - 1.5)*step/256, so the full size takes smaller ones
NCO_STEPS = (40, -40, 300, -300, 900, -900) + ((2500, -2500, 6000, -6000) if P <= 16 else ())


@cocotb.test()
async def nco_steps(dut):
    """NCO frequency steps of several sizes and both signs under a carrier at a constant offset, with gaps and invalid words."""
    bench = CprBench(dut, SEED + 140, ctrl=3)
    bench.second = Carrier(bench.rng)
    await bench.start()
    order = list(NCO_STEPS)
    bench.gaps.shuffle(order)
    reference = bench.nco.reference
    steps = []
    for step in order:
        # each step from -step/2 to +step/2, so the residual offset stays within half the largest step
        for offset in (-(step // 2), step - step // 2):
            steps.append(offset + reference - bench.nco.freq)
            bench.nco.freq = reference + offset
            await bench.traffic(bench.gaps.randint(8, 14), density=0.7, kind="carrier", invalid=0.1)
    steps.append(reference - bench.nco.freq)
    bench.nco.freq = reference
    await bench.traffic(10, density=0.7, kind="carrier", invalid=0.1)
    await bench.flush()
    assert set(NCO_STEPS) <= set(steps)
    assert bench.compared >= 8 * len(NCO_STEPS)
    assert bench.model.slip_count == [0, 0], f"slip counts {bench.model.slip_count} with the NCO steps fed forward"
    held = bench.slips_without_feed_forward(3)
    assert max(held) >= 1, f"the steps would pass the slip limit without the feed-forward too rarely: {held}"


@cocotb.test()
async def nco_steps_after_reset(dut):
    """NCO steps on the first valid words after a reset, between them and on invalid words, in both formats."""
    bench = CprBench(dut, SEED + 150, ctrl=3)
    await bench.start()
    stepped = set()
    for round_ in range(12):
        qam16 = round_ % 2
        level = 80 if qam16 else cpr.DEMAP_LEVEL_RESET
        for _ in range(bench.gaps.randint(1, 3)):
            await bench.cycle(rst=1, cfg=(3, qam16, level))
        bench.carrier = Carrier(bench.rng, level=level if qam16 else None)
        bench.second = Carrier(bench.rng, level=level if qam16 else None)
        bench.nco = Nco(SEED + 160 + round_)
        reference = bench.nco.reference
        # every word at an F of its own, some of them invalid; a step of 20,000 lowers the
        # track by more than the slip limit at the reduced size
        last = None
        valid_words = 0
        for index in range(6):
            size = last
            while size == last:
                size = int(bench.rng.choice((-1, 1))) * int(bench.rng.choice((60, 400, 1500, 20000)))
            valid = int(index not in (1, 3) or bench.gaps.random() < 0.5)
            bench.nco.freq = reference + size
            if valid:
                if valid_words and size != last_valid:
                    stepped.add(valid_words)
                last_valid = size
                valid_words += 1
            last = size
            await bench.word("carrier", valid=valid)
            if bench.gaps.random() < 0.3:
                await bench.cycle()
        bench.nco.freq = reference
        await bench.traffic(20, density=0.7, kind="carrier", invalid=0.1)
        await bench.flush()
    assert {1, 2, 3} <= stepped, f"steps at valid words {sorted(stepped)} after a reset"
    assert bench.compared >= 200


@cocotb.test()
async def ramp_past_slope_limit(dut):
    """A carrier ramp of 26 degrees per group, faster than the slope limit, so the track falls behind and is seeded again."""
    bench = CprBench(dut, SEED + 160)
    bench.carrier.rate = np.radians(26.0) / cpr.GROUP * (1 if SEED % 2 else -1)
    await bench.start()
    await bench.traffic(400, density=0.8, kind="carrier", invalid=0.0)
    await bench.flush()
    assert bench.compared >= 390
    for track in bench.model.polarizations:
        assert track.limited >= 1, "the slope limit never acted"
        assert track.seeds >= 1, "the track was never seeded again"
