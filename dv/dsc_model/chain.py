"""Word-level bit-accurate model of the receive chain."""

from dataclasses import dataclass, field

import numpy as np

from . import cd as cd_unit
from . import frontend as fe_unit
from .regs import levels_in_use, shadow_reset

EPOCH_MOD = 4


def reset_values(N):
    """Reset values of the shadow registers at FFT size N, by name."""
    return shadow_reset(N)


@dataclass
class Sizes:
    P: int
    N: int

    def __post_init__(self):
        self.syms = self.P // 2
        self.hop = 10 * self.P
        self.ovl = self.N - self.hop
        self.row = self.N // 8
        self.lead = -(-self.ovl // self.P)
        if self.ovl < 0 or self.N % 8:
            raise ValueError(f"unsupported size P={self.P} N={self.N}")


@dataclass
class ModelOutput:
    fe_x: np.ndarray
    fe_y: np.ndarray
    fe_first: np.ndarray
    fe_epoch: np.ndarray
    cd_x: np.ndarray
    cd_y: np.ndarray
    cd_first: np.ndarray
    cd_epoch: np.ndarray
    extra: dict = field(default_factory=dict)


class Schedule:
    """Committed sets by block, and the epoch and set in force for every word.

    Each entry b of `configs` is a commit that takes effect at block b, so it
    is latched on word 10b - lead. A set holds every register: names not
    given take their reset values, and a level word of 0 the level of the
    set's format.
    """

    def __init__(self, sizes, configs):
        configs = dict(configs or {})
        base = reset_values(sizes.N)
        self.sizes = sizes
        self.blocks = sorted(set(configs) | {0})
        self.sets = {}
        for b in self.blocks:
            regs = dict(base)
            unknown = set(configs.get(b, {})) - set(base)
            if unknown:
                raise KeyError(f"unknown registers {sorted(unknown)}")
            regs.update(configs.get(b, {}))
            self.sets[b] = levels_in_use(regs)
        if self.blocks[0] < 0:
            raise ValueError("commit at a negative block")

    def commit_index(self, b):
        """Index of the set in force at block b."""
        return int(np.searchsorted(self.blocks, b, side="right") - 1)

    def for_block(self, b):
        return self.sets[self.blocks[self.commit_index(b)]]

    def block_epoch(self, b):
        return self.commit_index(b) % EPOCH_MOD

    def word_epoch(self, w):
        """Epoch on the ADC and FE buses for word w: commits latched at or before w."""
        latched = sum(1 for b in self.blocks if b >= 1 and 10 * b - self.sizes.lead <= w)
        return latched % EPOCH_MOD

    def for_fe_word(self, w):
        return self.for_block(w // 10)


class DscModel:
    def __init__(self, P, N):
        self.sizes = Sizes(P, N)
        self.P = P
        self.N = N

    def run(self, adc_words, configs=None):
        """Run the chain on adc_words (W, 4, P) from reset.

        Returns the FE words (one per ADC word) and the CD words (ten per
        complete block) per polarization, with their first and epoch markers.
        """
        adc = np.asarray(adc_words, dtype=np.int64)
        W = adc.shape[0]
        if adc.shape[1:] != (4, self.P):
            raise ValueError(f"adc_words must be (W, 4, {self.P}), got {adc.shape}")
        sched = Schedule(self.sizes, configs)

        fe = fe_unit.FrontEnd(self.P)
        fe_x, fe_y = fe.run(adc, [sched.for_fe_word(w) for w in range(W)])
        fe_first = (np.arange(W) % 10 == 0).astype(np.int64)
        fe_epoch = np.array([sched.word_epoch(w) for w in range(W)], dtype=np.int64)

        cdc = cd_unit.CdComp(self.P, self.N)
        blocks = W // 10
        cd_sets = [sched.for_block(b) for b in range(blocks)]
        cd_x, cd_y = cdc.run(fe_x, fe_y, cd_sets)
        cd_first = (np.arange(10 * blocks) % 10 == 0).astype(np.int64)
        cd_epoch = np.repeat([sched.block_epoch(b) for b in range(blocks)], 10).astype(np.int64)

        return ModelOutput(
            fe_x=fe_x,
            fe_y=fe_y,
            fe_first=fe_first,
            fe_epoch=fe_epoch,
            cd_x=cd_x,
            cd_y=cd_y,
            cd_first=cd_first,
            cd_epoch=cd_epoch,
            extra={"fe_stats": fe.stats, "fe_gain": fe.gains, "fe_power": fe.power},
        )
