"""Tone and clock recovery models closed through the ADC clock model, one root word at a time."""

import numpy as np

from . import cd as cd_unit
from . import timing as timing_model
from . import tone as tone_model
from .chain import Schedule, Sizes

# the tone takes the last row of block b on the tick of root word 10b + T7
T7 = {2048: 50, 256: 46}


def matrix_tick(N, block):
    """Root word on whose tick the clock recovery takes the matrix of a block."""
    return 10 * block + T7[N] + 6


def fe_words(adc):
    """FE words of an ADC word at the front end's reset values, twice the ADC codes."""
    adc = np.asarray(adc, dtype=np.int64)
    return 2 * (adc[0] + 1j * adc[1]), 2 * (adc[2] + 1j * adc[3])


class ClockLoop:
    """The ADC clock, the CD spectra, the tone and the clock recovery stepped by root word.

    ``word(r)`` returns ADC word r with every step decided so far, and
    ``tick(r)`` runs the tick of root word r, taking a matrix where one is due
    and handing a decided step back to the clock as belonging to word r. The
    front end is taken at its reset values, where it passes twice the ADC
    codes, and the registers hold one committed set from block 0.
    """

    def __init__(self, P, N, clock, regs, feedback=True):
        self.P = P
        self.feedback = feedback
        self.N = N
        self.clock = clock
        self.sizes = Sizes(P, N)
        self.schedule = Schedule(self.sizes, {0: regs})
        self.regs = self.schedule.for_block(0)
        self.comp = cd_unit.CdComp(P, N)
        self.tone = tone_model.ToneModel(P, N)
        self.timing = timing_model.TimingModel(self.regs["TIMING_CTRL"], self.regs["TIMING_LOCK"])
        self.fe = np.zeros((2, clock.words * P), dtype=complex)
        self.words = []
        self.matrices = []
        self.steps = []
        self.status = []

    def word(self, r):
        assert r == len(self.words), "words are taken in order"
        adc = self.clock.word(r)
        self.words.append(adc)
        self.fe[:, r * self.P : (r + 1) * self.P] = fe_words(adc)
        return adc

    def spectra(self, block):
        """Forward and H multiply output rows of a block, each a pair (x, y)."""
        pairs = [self.comp.rows(self.comp.block(stream, block), self.regs) for stream in self.fe]
        return (pairs[0][0], pairs[1][0]), (pairs[0][1], pairs[1][1])

    def tick(self, r, hold=0, enable=0):
        block, offset = divmod(r - T7[self.N] - 6, 10)
        valid = block >= 0 and offset == 0
        parts = None
        if valid:
            forward, (x, y) = self.spectra(block)
            record = self.tone.block(x, y, 0, self.regs["TONE_CTRL"], self.regs["CD_DELTA"], forward=forward)
            parts = record["wide"]
            self.matrices.append((r, block, parts))
        result = self.timing.tick(valid, 0, parts, hold, self.regs["TIMING_CTRL"], self.regs["TIMING_LOCK"], enable)
        if result["step_valid"]:
            if self.feedback:
                self.clock.step(r, result["step_dir"])
            self.steps.append((r, result["step_dir"]))
        self.status.append(result)
        return result
