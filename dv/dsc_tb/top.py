"""Register access and segment bookkeeping shared by the benches of dsc_top."""

import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge

from dsc_model.chain import reset_values
from dsc_model.regs import register_table
from dsc_tb.env import DscEnv


class TopBench:
    """A DscEnv with an APB master, the shadow and committed sets, and the segments.

    A segment holds the words accepted between two resets. Each bench keeps
    its own segment record (its class in SEGMENT) and appends one at every
    reset.
    """

    SEGMENT = None

    # cycles waited after the last word before the stream is held
    SETTLE = 8

    def __init__(self, dut, P, N, gaps, watchdog_cycles):
        self.dut = dut
        self.N = N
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

    def restart_segments(self, start, end):
        """After a hard reset from `start` to `end`, a new segment with the reset register values."""
        self.segments[-1].end_time = start
        self.shadow = reset_values(self.N)
        self.committed = dict(self.shadow)
        self.segments.append(self.SEGMENT(end, self.committed))

    async def soft_reset(self, cycles, commit_after=None):
        """CTRL.SRST set and cleared in mid-traffic, and a new segment from the release.

        With commit_after, those shadow registers are written during the reset
        and COMMIT is written in the first cycle after the release. Without it,
        STATUS is read in that cycle.
        """
        self.env.adc.release()
        self.env.in_reset = True
        await self.write("CTRL", 1)
        set_end = get_sim_time("ns")
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        if commit_after is not None:
            for name, value in commit_after.items():
                await self.write(name, value)
                self.shadow[name] = int(value) & 0xFFFF_FFFF
        await self.write("CTRL", 0)
        clear_end = get_sim_time("ns")
        if commit_after is not None:
            # back to back with the release, so in its first cycle
            _, error = await self.apb.write(self.addr["COMMIT"], 1)
            assert not error, "commit in the first cycle after the soft reset refused"
        else:
            _, error = await self.apb.read(self.addr["STATUS"])
            assert not error, "read in the first cycle after the soft reset refused"
        self.env.in_reset = False
        self.segments[-1].end_time = set_end
        self.segments.append(self.SEGMENT(clear_end, self.committed))
        if commit_after is not None:
            self.segments[-1].configs[1] = dict(self.shadow)
            self.committed = dict(self.shadow)
