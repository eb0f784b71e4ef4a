import os

import cocotb
from cocotb.triggers import RisingEdge, Timer

from dsc_model import channel as ch
from dsc_tb.env import DscEnv, value_of

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
OFFSET_HZ = float(os.environ.get("DSC_OFFSET_HZ", "2e9"))
ESN0_DB = 20.0
FS = 64e9

# reset centroid window in blocks, and the blocks the estimates are taken from
WINDOW = 256 if N == 2048 else 64
ESTIMATES = 2

# the floor takes the noise outside the band out of the centroid, and a window
# of the reset length scatters by under a bin rms
TOLERANCE_BINS = 3


@cocotb.test()
async def offset_estimate(dut):
    """The centroid of the CD unit's spectrum follows the carrier offset of the channel."""
    config = ch.ChannelConfig(
        modulation="qpsk",
        cd_ps_nm=float(int(ch.max_cd_for_overlap(N - 10 * P) // 100) * 100),
        dgd_ps=20.0,
        random_polarization=True,
        freq_offset_hz=OFFSET_HZ,
        linewidth_hz=100e3,
        esn0_db=ESN0_DB,
        sampling_phase=None,
    )
    words = 10 * (WINDOW * ESTIMATES + 12)
    out = ch.generate(config, words, P, seed=61)

    dut.rst.value = 1
    await Timer(1, unit="ns")
    env = DscEnv(dut, P, N, watchdog_cycles=2000)
    await env.start()
    env.adc.extend(out.adc)
    env.adc.release()

    tone = dut.u_tone
    estimates = []
    previous = 0
    while env.adc.sent < words or len(estimates) < ESTIMATES:
        await RisingEdge(dut.clk)
        valid = value_of(tone.m_delta_valid)
        if valid and not previous:
            delta = value_of(tone.m_delta)
            estimates.append(delta - 4096 if delta >> 11 else delta)
        previous = valid
        if env.adc.sent >= words and len(estimates) < ESTIMATES:
            raise AssertionError(f"only {len(estimates)} estimates")
    assert len(estimates) == ESTIMATES, f"{len(estimates)} windows where {ESTIMATES} were due"
    expected = OFFSET_HZ * N / FS
    for delta in estimates:
        assert abs(delta - expected) <= TOLERANCE_BINS, (estimates, expected)
    env.check()
