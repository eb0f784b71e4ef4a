import cocotb
import numpy as np

from dsc_model import cpr
from tb_cpr import P, SEED, SYMS, Carrier, CprBench

LEVEL = 90
QAM16 = 1
SHIFT = 4


def quadrants(phi):
    """Quadrant count Q of each group from its unwrapped phase (theta lies in -512 to 511)."""
    return ((np.asarray(phi) + 512) // 1024) % 16


class BpsBench(CprBench):
    """The carrier bench with words built by the test and the model's outputs kept."""

    def __init__(self, dut, seed, level=LEVEL, shift=SHIFT, demap_ctrl=QAM16):
        super().__init__(dut, seed, ctrl=shift, demap_ctrl=demap_ctrl, demap_level=level)
        self.carrier = Carrier(self.rng, noise=2.0, level=level)
        self.phases = []

    async def send(self, x, y, valid=1, cfg=None, carrier=False):
        first = int(valid and self.ticks % 10 == 0)
        if cfg is not None:
            if first:
                self.epoch = (self.epoch + 1) % 4
            else:
                cfg = None
        nco = int(self.rng.integers(0, 1 << 20))
        freq = int(self.rng.integers(0, 1 << 20))
        if carrier:
            # carrier words carry an NCO at a constant frequency, so the track sees no step
            nco, freq = self.nco.ports()
            self.nco.advance()
        await self.cycle(tick=1, valid=valid, first=first, x=x, y=y, nco=nco, freq=freq, cfg=cfg)
        if self.expected.valid:
            self.phases.append(self.expected.unwrapped)

    async def carrier_words(self, count, density=0.7, cfg=None):
        sent = 0
        while sent < count:
            if self.gaps.random() >= density:
                await self.cycle()
                continue
            x = self.carrier.word()
            await self.send(x, (x[0], -x[1]), cfg=cfg, carrier=True)
            sent += 1

    async def restart(self, cfg, carrier=None):
        for _ in range(2):
            await self.cycle(rst=1, cfg=cfg)
        self.carrier = carrier or Carrier(self.rng, noise=2.0, level=cfg[2])
        self.phases = []

    def flat(self, pol):
        return np.concatenate([phi[pol] for phi in self.phases])


def tie_symbols(level, fine):
    """Symbols whose trial distances have several minima, the least not at index 0.

    With fine set, the coarse minimum is unique and the fine minima tie at the
    fine trials of that winner. A word filled with one such symbol keeps the tie
    in every window sum, because each group adds the same metric.
    """
    values = np.arange(-511, 512)
    re, im = (part.ravel() for part in np.meshgrid(values, values, indexing="ij"))
    u_re, u_im = cpr.trial_rotate(re[:, None], im[:, None], cpr.COARSE_COS[None, :], cpr.COARSE_SIN[None, :])
    coarse = cpr.distance(u_re, u_im, level)
    lowest = coarse.min(axis=1, keepdims=True)
    coarse_ties = (coarse == lowest).sum(axis=1)
    winner = coarse.argmin(axis=1)
    if not fine:
        chosen = (coarse_ties > 1) & (winner != 0)
        metric = coarse
    else:
        w_re, w_im = cpr.trial_rotate(re, im, cpr.COARSE_COS[winner], cpr.COARSE_SIN[winner])
        v_re, v_im = cpr.trial_rotate(w_re[:, None], w_im[:, None], cpr.FINE_COS[None, :], cpr.FINE_SIN[None, :])
        metric = cpr.distance(v_re, v_im, level)
        least = metric.min(axis=1, keepdims=True)
        chosen = (coarse_ties == 1) & ((metric == least).sum(axis=1) > 1) & (metric.argmin(axis=1) != 0)
    # one symbol for every distinct set of tied indices
    picked = {}
    for k in np.flatnonzero(chosen):
        key = tuple(np.flatnonzero(metric[k] == metric[k].min()))
        if fine:
            key = (int(winner[k]),) + key
        picked.setdefault(key, (int(re[k]), int(im[k])))
    return picked


def filled(symbol):
    return np.full(SYMS, symbol[0], dtype=np.int64), np.full(SYMS, symbol[1], dtype=np.int64)


@cocotb.test()
async def bps_window_edges(dut):
    """Words whose phase and slicing level change at word boundaries, runs between invalid words, and a lone word after reset."""
    bench = BpsBench(dut, SEED)
    await bench.start()

    # a phase step of 25 to 45 degrees every second word moves the estimate at word boundaries
    for _ in range(40):
        step = bench.rng.choice([-1.0, 1.0]) * bench.rng.uniform(25.0, 45.0)
        bench.carrier.phase = np.radians((np.degrees(bench.carrier.phase) + 45.0 + step) % 90.0 - 45.0)
        await bench.carrier_words(2)

    # runs of one to D + 1 valid words between invalid ones, with new levels at first words
    ahead = cpr.lookahead(P)
    bench.carrier.rate = np.radians(2.0) / cpr.GROUP
    for _ in range(40):
        for _ in range(bench.gaps.randint(1, ahead + 1)):
            level = int(bench.rng.integers(80, 101))
            cfg = (SHIFT, QAM16, level) if bench.rng.random() < 0.5 else None
            x = bench.carrier.word()
            await bench.send(x, (x[0], -x[1]), cfg=cfg)
        for _ in range(bench.gaps.randint(1, ahead + 1)):
            await bench.send(bench.symbols("random"), bench.symbols("random"), valid=0)
    await bench.flush()
    changes = sum(
        int(abs(int(word[0][0]) - int(previous[0][-1])) >= 32) for previous, word in zip(bench.phases[:80], bench.phases[1:80])
    )

    # the first word after reset meets zero history on both sides of its window
    for _ in range(3):
        await bench.restart((SHIFT, QAM16, LEVEL))
        x = bench.carrier.word()
        await bench.send(x, (x[0], -x[1]))
        for _ in range(2 * ahead + 1):
            await bench.send(bench.symbols("random"), bench.symbols("random"), valid=0)
        await bench.flush()
    assert bench.compared >= 120, bench.compared
    assert changes >= 15, f"the estimate changed by half a coarse step at only {changes} word boundaries"
    assert bench.model.formats == {QAM16}


@cocotb.test()
async def bps_trial_ties(dut):
    """Coarse and fine ties with the least index not zero, held over whole windows, at two levels."""
    bench = BpsBench(dut, SEED + 10)
    await bench.start()
    ties_before = list(bench.model.ties)
    for level in (LEVEL, 64):
        await bench.restart((SHIFT, QAM16, level))
        coarse = list(tie_symbols(level, fine=False).items())
        fine = list(tie_symbols(level, fine=True).items())
        seams = [key for key in (dict(coarse)) if 7 in key and 8 in key]
        dut._log.info(
            "level %d: %d coarse tie sets (%d across the half-turn seam), %d fine tie sets",
            level, len(coarse), len(seams), len(fine),
        )
        order = bench.rng.permutation(len(coarse))[:10]
        for index in order:
            x = filled(coarse[index][1])
            y = filled(fine[int(bench.rng.integers(len(fine)))][1])
            # long enough that one word's window holds the tie alone
            for _ in range(2 * cpr.lookahead(P) + 2):
                await bench.send(x, y)
        for key in seams[:2]:
            x = filled(dict(coarse)[key])
            for _ in range(2 * cpr.lookahead(P) + 2):
                await bench.send(x, x)
    await bench.flush()
    coarse_ties = bench.model.ties[0] - ties_before[0]
    fine_ties = bench.model.ties[1] - ties_before[1]
    assert coarse_ties >= 20 and fine_ties >= 20, f"coarse ties {coarse_ties}, fine ties {fine_ties}"
    assert bench.compared >= 10 * (2 * cpr.lookahead(P) + 2), bench.compared


@cocotb.test()
async def bps_ramp_across_quadrants(dut):
    """16QAM on a ramp the search follows, then on one too fast for it, so quadrants change inside words."""
    bench = BpsBench(dut, SEED + 20)
    sign = 1 if SEED % 2 else -1
    # 4 degrees per group leaves the edges of the 13-group window 24 degrees off
    bench.carrier.rate = sign * np.radians(4.0) / cpr.GROUP
    await bench.start()
    words = 40 if P == 160 else 120
    await bench.carrier_words(words)
    await bench.flush()

    # the followed ramp is decided without a quadrant error
    phi = bench.flat(0)
    symbols = np.arange(phi.size) * cpr.GROUP + 1.5
    truth = symbols * bench.carrier.rate / (2 * np.pi) * 4096
    error = (phi - truth + 8192) % 16384 - 8192
    settled = error[4 * cpr.groups_per_word(P) : -4]
    offset = np.round(settled / 1024)
    assert np.all(offset == offset[0]), "the unwrapped phase lost a quarter turn on a ramp the search follows"
    inside = max(int(np.count_nonzero(np.diff(quadrants(word[0])))) for word in bench.phases)
    assert inside >= 1, "no quadrant change inside a word"

    # too fast to follow, so the jumps land in both groups of a word
    jumps = 0
    for degrees in (14.0, 22.0, 30.0, 38.0):
        await bench.restart((SHIFT, QAM16, LEVEL))
        bench.carrier.rate = -sign * np.radians(degrees) / cpr.GROUP
        await bench.carrier_words(100)
        await bench.flush()
        for previous, word in zip(bench.phases, bench.phases[1:]):
            q = quadrants(np.concatenate([[previous[0][-1]], word[0]]))
            jumps = max(jumps, int(np.count_nonzero(np.diff(q))))
    assert jumps >= 2, f"no word with two quadrant changes on the fast ramps ({jumps})"
    assert bench.compared >= words + 100


@cocotb.test()
async def slip_counted_once(dut):
    """A quarter turn in three 30 degree steps is one slip per polarization, in QPSK and in 16QAM.

    The middle step falls inside a group, on a group boundary and on a word
    boundary, and Y turns the other way.
    """
    bench = BpsBench(dut, SEED + 30)
    await bench.start()
    offsets = (6, 4, 0) if P == 16 else (6, 4, 0, SYMS // 2)
    for qam16 in (0, 1):
        for offset in offsets:
            level = LEVEL if qam16 else None
            carrier = Carrier(bench.rng, noise=2.0, level=level)
            edge = 20 * SYMS + offset
            for at in (edge - 24, edge, edge + 24):
                carrier.steps[at] = np.radians(30.0)
            await bench.restart((SHIFT, qam16, LEVEL), carrier)
            before = bench.events
            await bench.carrier_words(40)
            await bench.flush()
            assert bench.model.slip_count == [1, 1], (
                f"format {qam16}: slip counts {bench.model.slip_count} for the staircase at symbol {edge}"
            )
            assert bench.events - before in (1, 2), f"{bench.events - before} slip events"
    assert bench.model.formats == {0, 1}
