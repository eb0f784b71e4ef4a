import os

import cocotb
import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from dsc_model import channel as ch
from dsc_model import fixed
from dsc_model import tone as tone_model
from dsc_model.chain import DscModel, Schedule, Sizes
from dsc_model.regs import register_table
from dsc_tb.apb import ApbMaster
from dsc_tb.env import DscEnv, GapPattern, value_of

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
SEED = int(os.environ.get("DSC_SEED", "1"))
OFFSET_HZ = float(os.environ.get("DSC_OFFSET_HZ", "0"))
CD_SIGN = int(os.environ.get("DSC_CD_SIGN", "1"))
FULL_SIZE = N == 2048
ADDR = {reg.name: reg.addr for reg in register_table(P, N)}
RESET = {reg.name: reg.reset for reg in register_table(P, N)}
FS = 64e9

# the reduced size is run at the largest fibre whose spread fits its overlap
MAX_CD = 25_000.0 if FULL_SIZE else float(int(ch.max_cd_for_overlap(N - 10 * P) // 100) * 100)

# the tone takes the last row of block b on the tick of FE word t7(b), which is
# the tick of root word t7(b) + 10; matrices are taken six ticks later and an
# estimate 11 + log2 N ticks later
T7_OFFSET = (40 if FULL_SIZE else 36) + 10
MATRIX_TAKEN = T7_OFFSET + 6
DELTA_TAKEN = T7_OFFSET + tone_model.delta_ticks(N) + 1

ESN0_DB = 20.0
# the centroid keeps the signal share S/(S + N) of the offset, with the noise
# over the whole sampled band
SIGNAL_SHARE = 1.0 / (1.0 + 2.0 / 10 ** (ESN0_DB / 10))


def cd_field(value):
    return int(round(value)) & 0x3_FFFF


class ToneProbe:
    """Takes the tone outputs inside dsc_top on the tone unit's own ticks."""

    def __init__(self, dut):
        self.unit = dut.u_tone
        self.ticks = 0
        self.matrices = []
        self.deltas = []

    def restart(self):
        self.ticks = 0
        self.matrices = []
        self.deltas = []

    def sample(self):
        unit = self.unit
        if not value_of(unit.tick):
            return
        # outputs hold the value of the previous tick, so each is seen once
        if value_of(unit.m_tone_valid):
            narrow = [int(v) for v in fixed.unpack(value_of(unit.m_tone_narrow), 8, 32)]
            wide = [int(v) for v in fixed.unpack(value_of(unit.m_tone_wide), 8, 32)]
            self.matrices.append((self.ticks, value_of(unit.m_tone_block), value_of(unit.m_tone_epoch), narrow, wide))
        if value_of(unit.m_delta_valid):
            self.deltas.append((self.ticks, fixed.to_signed(value_of(unit.m_delta), 12), value_of(unit.m_delta_freq)))
        self.ticks += 1


class AcqTop:
    def __init__(self, dut, gaps=None):
        self.dut = dut
        self.env = DscEnv(dut, P, N, gaps=gaps, watchdog_cycles=4000)
        self.apb = None
        self.tone = ToneProbe(dut)
        self.segment_start = 0

    async def start(self):
        self.dut.rst.value = 1
        await Timer(1, unit="ns")
        await self.env.start()
        self.apb = ApbMaster(self.dut)
        cocotb.start_soon(self._probe())

    async def _probe(self):
        while True:
            await FallingEdge(self.dut.clk)
            if value_of(self.dut.rst):
                continue
            self.tone.sample()

    async def write(self, name, value):
        _, error = await self.apb.write(ADDR[name], int(value) & 0xFFFF_FFFF)
        assert not error, f"write of {name} failed"

    async def read(self, name):
        data, error = await self.apb.read(ADDR[name])
        assert not error, f"read of {name} failed"
        return data

    async def provision(self, changes):
        """Write the set with no word arriving, commit it and apply it with a soft reset."""
        self.env.adc.release(self.env.adc.sent)
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        for name, value in changes.items():
            await self.write(name, value)
        await self.write("COMMIT", 1)
        await self.write("CTRL", 1)
        status = await self.read("STATUS")
        assert status & 0x8, f"STATUS 0x{status:x}: the pending commit was not applied by the soft reset"
        await self.write("CTRL", 0)
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.segment_start = self.env.adc.sent
        self.tone.restart()


def tone_expected(adc_words, configs, blocks):
    model = DscModel(P, N)
    out = model.run(adc_words, configs)
    schedule = Schedule(Sizes(P, N), configs)
    tone = tone_model.ToneModel(P, N)
    matrices = []
    deltas = []
    for b, (x, y) in enumerate(tone_model.block_spectra(P, N, out.fe_x, out.fe_y, schedule, blocks)):
        regs = schedule.for_block(b)
        record = tone.block(x, y, schedule.block_epoch(b), regs["TONE_CTRL"], regs["CD_DELTA"])
        matrices.append((10 * b + MATRIX_TAKEN, b, record["epoch"], record["narrow"], record["wide"]))
        if record["delta"] is not None:
            deltas.append((10 * b + DELTA_TAKEN, record["delta"], record["delta_freq"], record["power"]))
    return matrices, deltas


@cocotb.test()
async def tone_matches_model(dut):
    """Every tone matrix and estimate of dsc_top equals the model, and δ is within a bin of the offset."""
    average = 6
    windows = 2
    blocks = windows * (1 << average) + 1
    words = 10 * blocks + DELTA_TAKEN + 20
    config = ch.ChannelConfig(
        modulation="qpsk",
        cd_ps_nm=CD_SIGN * MAX_CD,
        dgd_ps=20.0,
        rotation_rad_s=50e3,
        random_polarization=True,
        freq_offset_hz=OFFSET_HZ,
        linewidth_hz=100e3,
        esn0_db=ESN0_DB,
        sampling_phase=None,
    )
    out = ch.generate(config, words, P, seed=SEED * 7 + 3)
    changes = {
        "CD_VALUE": cd_field(CD_SIGN * MAX_CD),
        "TONE_CTRL": (RESET["TONE_CTRL"] & ~0xF_0000) | (average << 16),
    }

    top = AcqTop(dut, GapPattern("random", seed=SEED, density=0.7))
    await top.start()
    top.env.adc.extend(out.adc)
    await top.provision(changes)
    top.env.adc.release()
    await top.env.adc.wait_idle()
    for _ in range(40):
        await RisingEdge(dut.clk)
    top.env.check()

    delta_word = await top.read("TONE_DELTA")
    power_word = await top.read("TONE_POWER")

    matrices, deltas = tone_expected(out.adc, {0: changes}, blocks)
    seen = [m for m in top.tone.matrices if m[1] < blocks]
    assert len(seen) == blocks, f"{len(seen)} matrices of blocks below {blocks}, {blocks} expected"
    for got, want in zip(seen, matrices):
        assert got == want, f"matrix of block {want[1]}: seen {got[:3]} {got[3:]}, expected {want[:3]} {want[3:]}"
    assert [d[:3] for d in top.tone.deltas] == [d[:3] for d in deltas], (top.tone.deltas, deltas)
    assert fixed.to_signed(delta_word & 0xFFF, 12) == deltas[-1][1] and delta_word >> 31 == 1, hex(delta_word)
    assert power_word == deltas[-1][3], (power_word, deltas[-1][3])

    target = SIGNAL_SHARE * OFFSET_HZ * N / FS
    estimates = [d[1] for d in deltas]
    dut._log.info(f"offset {OFFSET_HZ / 1e9:+.1f} GHz, CD {CD_SIGN * MAX_CD:+.0f} ps/nm: estimates {estimates}, target {target:.2f} bins")
    for estimate in estimates:
        assert abs(estimate - target) <= 1.0, (estimates, target)
