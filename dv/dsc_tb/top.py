"""Register access and segment bookkeeping shared by the benches of dsc_top."""

import numpy as np
from cocotb.triggers import RisingEdge

from dsc_model.chain import reset_values
from dsc_model.regs import register_table
from dsc_tb.env import DscEnv


class TopBench:
    """A DscEnv with an APB master, the shadow and committed sets, and the segments.

    A segment holds the words accepted between two resets. Each bench keeps
    its own segment record and appends one at every reset.
    """

    # cycles waited after the last word before the stream is held
    SETTLE = 8

    def __init__(self, dut, P, N, gaps, watchdog_cycles):
        self.dut = dut
        self.env = DscEnv(dut, P, N, gaps=gaps, watchdog_cycles=watchdog_cycles)
        self.addr = {reg.name: reg.addr for reg in register_table(P, N)}
        self.apb = None
        self.shadow = reset_values(N)
        self.committed = dict(self.shadow)
        self.all_words = []
        self.segments = []

    def add_words(self, words):
        self.all_words.extend(list(words))
        self.env.adc.extend(words)

    async def write(self, name, value):
        _, error = await self.apb.write(self.addr[name], int(value) & 0xFFFF_FFFF)
        assert not error, f"write of {name} failed"

    async def read(self, name):
        data, error = await self.apb.read(self.addr[name])
        assert not error, f"read of {name} failed"
        return data

    def first_index(self):
        """Index in the driver's list of word 0 of the current segment."""
        return int(np.searchsorted(self.env.adc.sent_times, self.segments[-1].start_time, side="left"))

    def segment_word(self):
        return self.env.adc.sent - self.first_index()

    async def hold_at(self, word):
        """Send the words before segment word `word` and hold the stream there."""
        target = self.first_index() + word
        assert self.env.adc.sent <= target, f"already past word {word}"
        self.env.adc.release(target)
        await self.env.adc.wait_sent(target)
        for _ in range(self.SETTLE):
            await RisingEdge(self.dut.clk)
