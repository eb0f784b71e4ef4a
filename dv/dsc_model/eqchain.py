"""Closed-loop word-level model of the chain from the ADC words to the LLR words.

The front end and the CD compensation do not depend on anything later in the
chain, so their words come from ``DscModel``. The equalizer, the frequency and
carrier recovery and the demapper form a loop through the taps and the phase
bus, so they are stepped together once per tick with the delays of their
documents.
"""

from dataclasses import dataclass, field

import numpy as np

from . import adapt as adapt_unit
from . import cd as cd_unit
from . import cpr as cpr_unit
from . import demap as demap_unit
from . import foe as foe_unit
from . import mimo as mimo_unit
from .chain import DscModel, ModelOutput, Schedule, Sizes

FE_LATENCY = 9
EQ_SIDEBAND_NONE = (0, 0, 0, -1)
EVENT_BITS = {"EQ_REINIT": 1 << 2, "CPR_SLIP": 1 << 3}


class Timing:
    """Ticks at which each unit takes the word of CD word c, counted from reset."""

    def __init__(self, P, N):
        self.P = P
        self.N = N
        # the MIMO takes a CD word one tick after the CD output register loads it
        self.cd_take = FE_LATENCY + 1 + cd_unit.word_latency(P, N) + 1
        self.eq_take = self.cd_take + mimo_unit.LATENCY
        self.cpr_take = self.eq_take + foe_unit.LATENCY
        self.ph_delay = cpr_unit.ph_delay(P)
        self.demap_take = self.eq_take + self.ph_delay
        # the demapper output registers load on this tick and m_llr_valid is
        # high in the next cycle
        self.llr_tick = self.demap_take + demap_unit.LATENCY - 1
        self.llr_offset = self.llr_tick
        self.loop_delay = self.ph_delay + 18

    def llr_words(self, ticks):
        """LLR words that leave the block after `ticks` ticks from reset."""
        return max(0, ticks - self.llr_tick)


@dataclass
class TraceRecord:
    tick: int
    eq: tuple
    phase: tuple
    symbols: tuple


@dataclass
class ChainOutput:
    llr: np.ndarray
    mode: np.ndarray
    first: np.ndarray
    epoch: np.ndarray
    status: list
    events: list
    trace: list = field(default_factory=list)

    def status_after(self, words, since=0):
        """Loop status registers after `words` ticks, with IRQ_STATUS holding
        the loop events of ticks `since` to `words` - 1."""
        values = dict(self.status[words][1])
        bits = 0
        for tick, name in self.events:
            if since <= tick < words:
                bits |= EVENT_BITS[name]
        values["IRQ_STATUS"] = bits
        return values


@dataclass(frozen=True)
class LoopWidths:
    """Widths and decimations of the loop units; the defaults are the shipped ones.

    ``tap_w`` is the tap word that the MIMO multiplies. Up to the 12-bit tap
    bus it takes the upper bits of the bus, and a wider word widens the bus.
    ``bank_w``, ``error_w``, ``gradient_w``, ``rounding``, ``groups``,
    ``ph_w`` and ``window_w`` are those of ``adapt.Widths``, ``nco_w``, ``foe_est_w`` and ``foe_taps`` those of
    ``foe.FoeModel`` and ``demap_in_w`` the symbol input of the demapper.
    """

    tap_w: int = mimo_unit.MIMO_TAP_W
    bank_w: int = adapt_unit.BANK_W
    error_w: int = adapt_unit.ERROR_W
    gradient_w: int = None
    rounding: str = adapt_unit.SHIPPED.rounding
    groups: int = None
    ph_w: int = adapt_unit.PH_W
    window_w: int = adapt_unit.WINDOW_W
    nco_w: int = foe_unit.PHASE_W
    foe_est_w: int = foe_unit.ESTIMATOR_W
    foe_taps: int = None
    demap_in_w: int = demap_unit.EQ_W

    @property
    def bus_w(self):
        return max(self.tap_w, adapt_unit.TAP_W)

    @property
    def adapt(self):
        return adapt_unit.Widths(
            bank_w=self.bank_w,
            tap_w=self.bus_w,
            error_w=self.error_w,
            gradient_w=self.gradient_w,
            rounding=self.rounding,
            groups=self.groups,
            ph_w=self.ph_w,
            window_w=self.window_w,
        )


SHIPPED = LoopWidths()


def cfg_words(regs, names):
    return tuple(int(regs[name]) for name in names)


@dataclass
class LoopTick:
    """What one tick of the loop units shows: the EQ word that the adaptation
    took, the carrier output that the demapper took, whether the adaptation
    re-seeded, and the demapped word as (CD word index, its committed set,
    mode, LLRs) or None."""

    eq: tuple
    ph: object
    reinit: bool
    demapped: tuple


class LoopUnits:
    """The MIMO, adaptation, FOE, CPR and demapper with the registers between
    them, stepped once per tick with the delays of their documents."""

    def __init__(self, P, base, ph_delay, widths=SHIPPED):
        self.mimo = mimo_unit.MimoModel(P, tap_w=widths.tap_w, bus_w=widths.bus_w)
        self.adapt = adapt_unit.AdaptModel(P, ph_delay=ph_delay, cfg=cfg_words(base, adapt_unit.CFG_NAMES),
                                           widths=widths.adapt)
        self.foe = foe_unit.FoeModel(P, nco_w=widths.nco_w, est_w=widths.foe_est_w, taps=widths.foe_taps)
        self.foe.reset(base["FOE_CTRL"], base["FOE_NCO"])
        self.cpr = cpr_unit.CprModel(P, base["CPR_CTRL"], base["DEMAP_CTRL"], base["DEMAP_LEVEL"])
        self.demap = demap_unit.DemapModel(P, in_w=widths.demap_in_w)
        self.demap.reset(base["DEMAP_CTRL"], base["DEMAP_SCALE"], base["DEMAP_LEVEL"])
        self.half = np.zeros(P // 2, dtype=np.int64)
        empty_eq = ((self.half, self.half), (self.half, self.half))
        self.eq_line = [(EQ_SIDEBAND_NONE, empty_eq)] * mimo_unit.LATENCY
        self.foe_line = [(EQ_SIDEBAND_NONE, empty_eq, 0, 0)] * foe_unit.LATENCY
        self.cpr_ports = self.cpr.output
        self.cpr_index = []

    def step(self, side, cd_word, sched, base, command=None):
        """One tick with the CD bus word ``cd_word`` ((x re, im), (y re, im))
        and its sideband (valid, first, epoch, CD word index). Every unit
        takes the fields committed for the block of its word, and ``base``
        when it has none."""
        eq_side, eq_word = self.eq_line[0]
        foe_side, foe_word, foe_nco, foe_freq = self.foe_line[0]
        ph = self.cpr_ports

        # mimo with the taps of B[n - 3]
        out_x, out_y = self.mimo.step(side[0], cd_word[0], cd_word[1], self.adapt.mimo_taps())
        self.eq_line = self.eq_line[1:] + [(side, (out_x, out_y))]

        # adaptation
        eq_regs = sched.for_block(eq_side[3] // 10) if eq_side[0] else base
        ph_x = ph.ph_x if ph.valid else self.half
        ph_y = ph.ph_y if ph.valid else self.half
        result = self.adapt.step(
            (side[0], cd_word[0], cd_word[1]),
            (eq_side[0], eq_side[1], eq_side[2], eq_word[0], eq_word[1]),
            (ph.valid, ph_x, ph_y),
            cfg_words(eq_regs, adapt_unit.CFG_NAMES),
            command,
        )

        # frequency recovery
        x_rot, y_rot, nco, freq = self.foe.step(
            eq_side[0], eq_side[1], eq_side[2], eq_word[0], eq_word[1],
            eq_regs["FOE_CTRL"], eq_regs["FOE_NCO"],
        )
        self.foe_line = self.foe_line[1:] + [(eq_side, (x_rot, y_rot), nco, freq)]

        # carrier recovery
        cpr_regs = sched.for_block(foe_side[3] // 10) if foe_side[0] else base
        if foe_side[0]:
            self.cpr_index.append(foe_side[3])
        self.cpr_ports = self.cpr.step(
            foe_side[0], foe_side[1], foe_side[2], foe_word[0], foe_word[1],
            foe_nco, foe_freq, cpr_regs["CPR_CTRL"], cpr_regs["DEMAP_CTRL"], cpr_regs["DEMAP_LEVEL"],
        )

        # demapper, whose output registers load demap_unit.LATENCY - 1 ticks later
        demapped = None
        if ph.valid:
            word_index = self.cpr_index.pop(0)
            regs = sched.for_block(word_index // 10)
            mode, llr = self.demap.step(
                1, ph.first, ph.epoch, ph.x, ph.y,
                regs["DEMAP_CTRL"], regs["DEMAP_SCALE"], regs["DEMAP_LEVEL"],
            )
            demapped = (word_index, regs, mode, llr)
        else:
            self.demap.step(0, ph.first, ph.epoch, None, None, 0, 0, 0)
        return LoopTick((eq_side, eq_word), ph, bool(result.reinit), demapped)


class ChainModel:
    """Steps the MIMO, adaptation, FOE, CPR and demapper models tick by tick.

    ``run`` takes the ADC words of one segment (from the end of a reset to the
    next reset), the commits by block as ``Schedule`` takes them, and tap
    commands as (tick, bits, addr, (re, im)), each executing at its tick.
    It returns every LLR word that leaves the block within those ticks, in
    order, with its mode tag, and the status after every tick.
    """

    def __init__(self, P, N, widths=SHIPPED):
        self.P = P
        self.N = N
        self.sizes = Sizes(P, N)
        self.timing = Timing(P, N)
        self.widths = widths

    def cd_front(self, cd_words, sched):
        """CD words (x, y), each (W, P) complex, on the CD bus as the CD compensation would send them."""
        cd_x, cd_y = (np.asarray(v) for v in cd_words)
        count = cd_x.shape[0]
        first = (np.arange(count) % 10 == 0).astype(np.int64)
        epoch = np.array([sched.block_epoch(c // 10) for c in range(count)], dtype=np.int64)
        return ModelOutput(None, None, None, None, cd_x, cd_y, first, epoch)

    def run(self, adc_words, configs=None, commands=(), trace=False, cd_words=None):
        """With trace set, every LLR word also keeps a record of the EQ word,
        the phase word returned to the adaptation with it and the symbols that
        the demapper took. With ``cd_words`` given, the front end and CD
        compensation are left out, ``adc_words`` is ignored and the CD words
        enter at the ticks at which the CD compensation would send them, for
        as many ticks as every LLR word needs to leave."""
        t = self.timing
        P = self.P
        w = self.widths
        sched = Schedule(self.sizes, configs)
        if cd_words is None:
            adc = np.asarray(adc_words, dtype=np.int64)
            ticks = adc.shape[0]
            front = DscModel(P, self.N).run(adc, configs)
        else:
            front = self.cd_front(cd_words, sched)
            ticks = t.llr_tick + len(front.cd_x) + 1
        cd_count = min(len(front.cd_x), max(0, ticks - t.cd_take))
        base = sched.for_block(0)

        loop = LoopUnits(P, base, t.ph_delay, w)
        by_tick = {}
        for tick, bits, addr, (re, im) in commands:
            word = (int(re) & 0xFF_FFFF) | ((int(im) & 0xFF_FFFF) << 24)
            by_tick[tick] = (bits, addr, word)

        zeros = np.zeros(P, dtype=np.int64)
        empty_cd = ((zeros, zeros), (zeros, zeros))
        split = lambda z: (np.real(z).astype(np.int64), np.imag(z).astype(np.int64))
        llr, modes, firsts, epochs = [], [], [], []
        status = [(0, self._status(loop))]
        events = []
        records = []
        eq_seen = [None] * (t.ph_delay + 1)

        for n in range(ticks):
            # cd bus
            c = n - t.cd_take
            if 0 <= c < cd_count:
                side = (1, int(front.cd_first[c]), int(front.cd_epoch[c]), c)
                cd_word = (split(front.cd_x[c]), split(front.cd_y[c]))
            else:
                side = EQ_SIDEBAND_NONE
                cd_word = empty_cd

            tick = loop.step(side, cd_word, sched, base, by_tick.get(n))
            eq_seen = eq_seen[1:] + [tick.eq]
            if tick.reinit:
                events.append((n, "EQ_REINIT"))
            if loop.cpr_ports.event:
                events.append((n, "CPR_SLIP"))

            if tick.demapped is not None and n + demap_unit.LATENCY - 1 < ticks:
                _, _, mode, word_llr = tick.demapped
                ph = tick.ph
                llr.append(word_llr)
                modes.append(mode)
                firsts.append(ph.first)
                epochs.append(ph.epoch)
                if trace:
                    records.append(TraceRecord(n, eq_seen[0], (ph.ph_x, ph.ph_y), (ph.x, ph.y)))

            status.append((n + 1, self._status(loop)))

        return ChainOutput(
            llr=np.array(llr, dtype=np.int64).reshape(-1, P, demap_unit.LLR_PER_SYM),
            mode=np.array(modes, dtype=np.int64),
            first=np.array(firsts, dtype=np.int64),
            epoch=np.array(epochs, dtype=np.int64),
            status=status,
            events=events,
            trace=records,
        )

    @staticmethod
    def _status(loop):
        eq_status, reinit_count, sing_metric = loop.adapt.status()
        estimate, freq = loop.foe.status()
        stat = loop.cpr_ports.stat
        return {
            "EQ_STATUS": int(eq_status),
            "EQ_REINIT_COUNT": int(reinit_count),
            "EQ_SING_METRIC": int(sing_metric),
            "FOE_ESTIMATE": int(estimate),
            "FOE_FREQ": int(freq),
            "CPR_SLIP_COUNT": int(stat & 0xFFFF_FFFF),
            "CPR_PHASE": int(stat >> 32),
        }
