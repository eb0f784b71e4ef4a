"""Closed-loop model of the whole chain under the acquisition sequencer.

The sequencer changes the CD value, δ, the NCO preload, the adaptation mode
and the LLR scale through the owned-field commits of the register file, and
its decisions depend on what the tone, the clock recovery, the CD estimator,
the adaptation and the monitor report. Every unit is therefore stepped tick
by tick, and each one reads the registered outputs of the others as they
were after the previous tick. The front end has no field that the sequencer
owns, and with its corrections off (the reset ``FE_CTRL``) it keeps no state
from word to word, so each word is put through it on its own.

The ADC words come from a source with ``word(n)`` and ``step(n, advance)``,
the clock synthesizer model of ``channel.AdcClock``, so the steps of the
clock recovery move the sampling instant of later words. An array of ADC
words can be given instead, and its steps are then only counted.
"""

import bisect
import re
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import cd as cd_unit
from . import demap as demap_unit
from . import frontend as fe_unit
from . import regs as regs_unit
from .cd_est import CdEstModel
from .chain import Sizes
from .eqchain import EQ_SIDEBAND_NONE, LoopUnits, Timing
from .monitor import MonitorModel
from .seq import TRACK, SeqInputs, SeqModel
from .timing import TimingModel
from .tone import ToneModel, delta_ticks

COMMIT_HOLD = {(16, 256): 137, (160, 2048): 129}
CHAIN_LATENCY = {(16, 256): 127, (160, 2048): 122}
# root ticks between FE word w and the tick on which dsc_cd takes it
FE_TO_CD = 10

# 16QAM fields that firmware commits for acquisition with FE_GAIN 0x2000; the levels follow the format
FIRMWARE_16QAM = {
    "DEMAP_CTRL": 1,
    # the step grows with the square of the input level, so FE_GAIN 0x2000 takes two shifts more
    "EQ_STEP": 0x0010_0404,
}
# added at the full size: grid decisions once the sequencer commits RDE, and a
# 512-word FOE window, because 64-word fourth-power estimates of 16QAM move the
# NCO by tens of MHz and the phase search slips with it
EQ_QAM_DD = 1 << 2
FOE_CTRL_16QAM_FULL = 0x4903

SEQ_CFG = dict(
    ctrl="SEQ_CTRL", cd="SEQ_CD", timeout_a="SEQ_TIMEOUT_A", timeout_b="SEQ_TIMEOUT_B",
    timeout_c="SEQ_TIMEOUT_C", timeout_d="SEQ_TIMEOUT_D", dwell="SEQ_DWELL", lock="SEQ_LOCK",
    lol="SEQ_LOL", demap_ctrl="DEMAP_CTRL",
)
MON_CFG = dict(
    mon_ctrl="MON_CTRL", mon_llr_gain="MON_LLR_GAIN", cd_value="CD_VALUE", eq_dd_level="EQ_DD_LEVEL",
    demap_ctrl="DEMAP_CTRL", demap_level="DEMAP_LEVEL",
)


def acq_constant(name):
    """A constant of rtl/include/dsc_acq.vh."""
    text = (Path(__file__).resolve().parents[2] / "rtl" / "include" / "dsc_acq.vh").read_text()
    return int(re.search(rf"`define\s+{name}\s+(\d+)", text).group(1))


def t7(N, b):
    """FE-named tick on which dsc_tone takes the last row of block b (tone.rst)."""
    return 10 * b + {2048: 40, 256: 36}[N]


def effective_own(committed, own_words, own_values):
    """Owned words as the register file commits them.

    A sequencer that is enabled in the committed set but owns nothing yet is
    taken to own DEMAP_SCALE with the value 0, so the LLRs are zero from the
    block that enables it.
    """
    if committed["SEQ_CTRL"] & 1 and own_words == 0:
        return 1 << 5, [0] * 6
    return own_words, list(own_values)


class Schedule:
    """Committed sets by block, growing as commits are latched."""

    def __init__(self, base):
        self.blocks = [0]
        self.sets = [dict(base)]

    def add(self, block, regs):
        assert block > self.blocks[-1], (block, self.blocks[-1])
        self.blocks.append(block)
        self.sets.append(dict(regs))

    def index(self, b):
        return bisect.bisect_right(self.blocks, b) - 1

    def for_block(self, b):
        return self.sets[self.index(b)]

    def block_epoch(self, b):
        return self.index(b) % 4


@dataclass
class AcqResult:
    words: int
    states: list
    lock_word: int
    llr_zero_until: int
    events: list = field(default_factory=list)
    seq_status: list = field(default_factory=list)
    mon_status: list = field(default_factory=list)
    llr: list = field(default_factory=list)
    steps: list = field(default_factory=list)
    configs: dict = field(default_factory=dict)
    # energies of the last fine pass and the index of its best candidate
    fine_energies: list = field(default_factory=list)
    fine_best: int = None


class AcqModel:
    """Runs one segment from the end of a reset with the firmware's committed set."""

    def __init__(self, P, N, committed):
        self.P = P
        self.N = N
        self.sizes = Sizes(P, N)
        self.timing = Timing(P, N)
        self.lead = self.sizes.lead
        self.hold = COMMIT_HOLD[(P, N)]
        self.committed = dict(committed)
        self.t7_offset = t7(N, 0)

    def run(self, source, max_words, stop_at_track=True, keep=False, firmware=()):
        """``firmware`` lists (word, changes): a COMMIT written with the stream held
        before that word, so it is pending from that word's tick on."""
        P, N, t = self.P, self.N, self.timing
        ticks = max_words
        committed = dict(self.committed)
        pending = None
        commits = {}
        for word, changes in firmware:
            if any(name.startswith("FE_") for name in changes):
                raise ValueError("the front end is modelled with the fields of the reset only")
            commits.setdefault(word, {}).update(changes)
        # the reset clears the owned copy to what the committed set alone gives
        copy_words, copy_values = effective_own(self.committed, 0, [0] * 6)
        base = regs_unit.overlay(self.committed, copy_words, copy_values)
        if base["FE_CTRL"] & 0xF:
            raise ValueError("the front end is modelled word by word, which needs DC_EN to AGC_EN clear")
        sched = Schedule(base)
        recorded = isinstance(source, np.ndarray)

        fe = fe_unit.FrontEnd(P)
        cdc = cd_unit.CdComp(P, N)
        # front-end words and CD blocks are dropped once no later tick reads them
        fe_words = {}
        cd_words = {}

        def block_samples(pol, b):
            begin = cdc.hop * b - cdc.ovl
            first_word = max(begin, 0) // P
            samples = np.zeros(N, dtype=complex)
            stream = np.concatenate([fe_words[w][pol] for w in range(first_word, 10 * b + 10)])
            skip = max(begin, 0) - first_word * P
            samples[N - (stream.size - skip) :] = stream[skip:]
            return samples

        def drop_before(n):
            oldest = min(n - FE_TO_CD - self.t7_offset, n - t.cd_take) // 10
            for b in [b for b in cd_words if b < oldest]:
                del cd_words[b]
            first_word = (cdc.hop * oldest - cdc.ovl) // P
            for w in [w for w in fe_words if w < first_word]:
                del fe_words[w]

        def cd_block(b):
            if b in cd_words:
                return cd_words[b]
            regs = sched.for_block(b)
            out, forward, spectra = [], [], []
            for pol in range(2):
                rows, multiplied = cdc.rows(block_samples(pol, b), regs)
                forward.append(rows)
                spectra.append(multiplied)
                out.append(cdc.kept(cdc.inverse(multiplied)).reshape(10, P))
            cd_words[b] = (out, (forward, spectra), sched.block_epoch(b))
            return cd_words[b]

        # units
        loop = LoopUnits(P, base, t.ph_delay)
        tone = ToneModel(P, N)
        timing = TimingModel(base["TIMING_CTRL"], base["TIMING_LOCK"])
        cd_est = CdEstModel()
        monitor = MonitorModel(P)
        monitor.reset({k: base[v] for k, v in MON_CFG.items()})
        seq = SeqModel(P, N)

        # commit tracker of the owned fields
        busy_until = None

        def view():
            return regs_unit.overlay(committed, copy_words, copy_values)

        zeros = np.zeros(P, dtype=np.int64)
        empty_cd = ((zeros, zeros), (zeros, zeros))
        split = lambda z: (np.real(z).astype(np.int64), np.imag(z).astype(np.int64))

        tone_matrix = {}
        tone_delta = {}
        delta_delay = delta_ticks(N)
        previous = dict(
            timing_lock=0, cand=None, done=None, mon=None, reinit=0, foe=(0, 0), slips=0,
            taps=loop.adapt.tap_next,
        )
        states = [(0, 0)]
        events = []
        seq_status, mon_status, llr_words = [], [], []
        lock_word = None
        zero_until = None
        steps = []

        for n in range(ticks):
            # adc word and front end
            adc_word = source[n] if recorded else source.word(n)
            fe_x, fe_y = fe.run(np.asarray(adc_word, dtype=np.int64)[None], [base])
            fe_words[n] = (np.asarray(fe_x[0], dtype=complex), np.asarray(fe_y[0], dtype=complex))
            if n % 10 == 0:
                drop_before(n)

            # commit tracker at the latch point, ahead of the sequencer's step
            if n in commits:
                pending = dict(pending or committed)
                pending.update(commits[n])
            own_words, own_values = effective_own(committed, seq.out.own_words, seq.out.own_value)
            if busy_until is not None and n >= busy_until:
                busy_until = None
            if (n + self.lead) % 10 == 0 and n + self.lead >= 10 and busy_until is None:
                differs = own_words != copy_words or any(
                    own_words >> k & 1 and own_values[k] != copy_values[k] for k in range(6)
                )
                if differs or pending is not None:
                    if pending is not None:
                        committed, pending = pending, None
                        events.append((n, "FIRMWARE", (n + self.lead) // 10))
                    own_words, own_values = effective_own(committed, seq.out.own_words, seq.out.own_value)
                    copy_words, copy_values = own_words, list(own_values)
                    sched.add((n + self.lead) // 10, view())
                    busy_until = n + self.hold
                    events.append((n, "COMMIT", (n + self.lead) // 10))
            in_force = int(own_words == copy_words and all(
                own_values[k] == copy_values[k] for k in range(6) if own_words >> k & 1))
            now = view()

            # spectra of a block reach the tone on the tick of its last row
            b_tone, rem = divmod(n - FE_TO_CD - self.t7_offset, 10)
            if rem == 0 and b_tone >= 0 and 10 * b_tone + 9 < ticks:
                _, (forward, spectra), epoch = cd_block(b_tone)
                regs = sched.for_block(b_tone)
                record = tone.block(spectra[0], spectra[1], epoch, regs["TONE_CTRL"], regs["CD_DELTA"], forward=forward)
                tone_matrix[n + 5] = (record["block"], record["narrow"], record["wide"], record["epoch"])
                if record["delta"] is not None:
                    tone_delta[n + delta_delay] = record["delta"]
            matrix = tone_matrix.pop(n - 1, None)

            # cd bus
            c = n - t.cd_take
            if c >= 0 and c // 10 * 10 + 9 < ticks:
                out, _, epoch = cd_block(c // 10)
                side = (1, int(c % 10 == 0), epoch, c)
                cd_word = (split(out[0][c % 10]), split(out[1][c % 10]))
            else:
                side = EQ_SIDEBAND_NONE
                cd_word = empty_cd

            tick = loop.step(side, cd_word, sched, base)
            if tick.reinit:
                events.append((n, "EQ_REINIT", None))

            # the monitor takes the carrier output word with the demapper
            mon_word = None
            if tick.demapped is not None:
                word_index, regs, mode, word_llr = tick.demapped
                # the output registers take the word demap_unit.LATENCY - 1 ticks later
                if n + demap_unit.LATENCY - 1 < ticks:
                    if keep:
                        llr_words.append((word_index, mode, word_llr))
                    if zero_until is None and np.any(word_llr):
                        zero_until = word_index
                ph = tick.ph
                mon_word = (regs, ph.first, ph.epoch, list(zip(*ph.x)), list(zip(*ph.y)))
            taps = list(zip(np.ravel(previous["taps"][0]).tolist(), np.ravel(previous["taps"][1]).tolist()))
            estimate, nco_freq = previous["foe"]
            if mon_word is not None:
                regs, first, epoch, xs, ys = mon_word
                mon = monitor.tick({k: regs[v] for k, v in MON_CFG.items()}, 1, first, epoch, xs, ys, taps,
                                   estimate, nco_freq, previous["slips"], seq.out.lol)
            else:
                mon = monitor.tick({}, 0, 0, 0, None, None, taps, estimate, nco_freq, previous["slips"],
                                   seq.out.lol)

            # clock recovery and CD estimator take the matrices of the tone
            if matrix is not None:
                block, narrow, wide, epoch = matrix
                regs = sched.for_block(block)
                clock = timing.tick(1, epoch, wide, seq.out.timing_hold, regs["TIMING_CTRL"], regs["TIMING_LOCK"],
                                    enable=seq.out.timing_enable)
            else:
                clock = timing.tick(0, 0, None, seq.out.timing_hold, 0, 0, enable=seq.out.timing_enable)
            if clock["step_valid"]:
                steps.append((n, clock["step_dir"]))
                if not recorded:
                    source.step(n, clock["step_dir"] == 1)
            estimator = cd_est.tick(
                seq.out.sweep_start, seq.out.sweep_abort,
                (matrix[0], matrix[1], matrix[2]) if matrix is not None else None,
                seq.out.cand_applied, seq.out.cand_block,
                now["CDEST_CTRL"], now["CDEST_COARSE"], now["CDEST_FINE"], now["CDEST_CENTER"],
            )

            # sequencer
            inputs = SeqInputs(
                tone=tone_delta.pop(n - 1, None),
                cand=previous["cand"],
                done=previous["done"],
                mon=previous["mon"],
                timing_lock=previous["timing_lock"],
                eq_reinit_count=previous["reinit"],
                own_in_force=in_force,
            )
            before = seq.state
            out = seq.tick({k: now[v] for k, v in SEQ_CFG.items()}, inputs)
            if seq.state != before:
                states.append((n, seq.state))
            if out.evt_seq_timeout:
                events.append((n, "SEQ_TIMEOUT", before))
            if out.evt_loss_of_lock:
                events.append((n, "LOSS_OF_LOCK", None))
            if keep:
                seq_status.append(list(out.stat))
                mon_status.append(list(mon.stat))

            # registered outputs for the next tick
            _, reinit_count, _ = loop.adapt.status()
            estimate_now, freq_now = loop.foe.status()
            previous = dict(
                timing_lock=clock["lock"],
                cand=estimator["req_value"] if estimator["req_valid"] else None,
                done=estimator["result"] if estimator["done_valid"] else None,
                mon=(mon.evm_x, mon.evm_y, mon.slips, mon.scale) if mon.valid else None,
                reinit=int(reinit_count),
                foe=(int(estimate_now), int(freq_now)),
                slips=int(loop.cpr_ports.stat & 0xFFFF_FFFF),
                taps=loop.adapt.tap_next,
            )
            if seq.state == TRACK and lock_word is None:
                lock_word = n
                if stop_at_track:
                    break

        return AcqResult(
            words=n + 1, states=states, lock_word=lock_word, llr_zero_until=zero_until, events=events,
            seq_status=seq_status, mon_status=mon_status, llr=llr_words, steps=steps,
            configs=dict(zip(sched.blocks, sched.sets)),
            fine_energies=list(cd_est.fine_energies), fine_best=cd_est.best_index if cd_est.fine else None,
        )
