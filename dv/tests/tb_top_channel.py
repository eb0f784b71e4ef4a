import os

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

from dsc_model import channel as ch
from dsc_model import floatchain as fc
from dsc_model.regs import register_table
from dsc_tb.apb import ApbMaster
from dsc_tb.env import DscEnv, GapPattern

P = int(os.environ.get("DSC_P", "16"))
N = int(os.environ.get("DSC_N", "256"))
HOP = 10 * P
OVL = N - HOP
LEAD = -(-OVL // P)
ADDR = {reg.name: reg.addr for reg in register_table(P, N)}
RESET = {reg.name: reg.reset for reg in register_table(P, N)}
STAT_DONE = 1 << 1

# front-end bounds, in-band error after the best real gain: ADC quantization
# -43.5 dB, DC estimate at a time constant of 256 words -39 dB, Gram-Schmidt
# statistics over 16,384 samples -42 dB, 5-tap skew FIR about -44 dB at the
# codes used; 5.6 dB of margin on the sum of -35.6 dB
FE_AFTER_DB = -30.0
FE_BEFORE_DB = -25.0

# the datapath moves only on ADC words, so words beyond the last block used
# push it out of the pipeline
FLUSH_BLOCKS = 8

# the full size is tested at the required 25,000 ps/nm; a smaller size at the
# largest fibre whose delay spread fits its overlap, rounded down to 100 ps/nm
FULL_SIZE = N == 2048
TEST_CD = 25_000.0 if FULL_SIZE else float(int(ch.max_cd_for_overlap(OVL) // 100) * 100)

# the transform pair has unity gain, so CD words are in FE LSB
CD_GAIN = 1.0

# +D against the undispersed signal through the matched filter within
# |f| <= 18 GHz: the bit-accurate model on the same ADC words reaches -36.9 dB
# at 5,300 ps/nm and N = 256 and -41.5 dB at 25,000 ps/nm and N = 2048
# (overlap-save floor and ADC quantization), 5.5 dB or more inside the bound
CD_SIGN_BOUND_DB = -36.0 if FULL_SIZE else -30.0

# CD words against the float overlap-save filter on the same FE samples, per
# component in CD LSB: forward rounding and twiddles 0.035, H multiply and
# coefficient 0.014, inverse 0.015 to 0.019, output step 0.083 LSB^2, so
# sigma = 0.38 LSB; peak is 7 sigma of the part before the output step plus
# its half LSB, rounded up
CD_RMS_BOUND_LSB = 0.5
CD_PEAK_BOUND_LSB = 2.5


class Firmware:
    def __init__(self, dut, env):
        self.apb = ApbMaster(dut)
        self.env = env

    async def write(self, name, value):
        _, error = await self.apb.write(ADDR[name], value & 0xFFFF_FFFF)
        assert not error, f"write of {name} failed"

    async def read(self, name, signed=False):
        data, error = await self.apb.read(ADDR[name])
        assert not error, f"read of {name} failed"
        if signed and data >> 31:
            data -= 1 << 32
        return data

    async def commit(self):
        """Request a commit and return the block at which it took effect."""
        before = await self.read("EPOCH")
        await self.write("COMMIT", 1)
        for _ in range(4000):
            if await self.read("EPOCH") != before:
                return await self.read("COMMIT_BLOCK")
        raise AssertionError("commit was never latched")

    async def wait_event(self, mask, words):
        """Wait for an interrupt status bit, clear it, and fail after about `words` words."""
        start = self.env.adc.sent
        while self.env.adc.sent < start + words:
            if await self.read("IRQ_STATUS") & mask:
                await self.write("IRQ_STATUS", mask)
                return
        raise AssertionError(f"no event 0x{mask:x} within {words} words")


async def start(dut, gaps=None):
    # rst is high from before the first clock edge
    dut.rst.value = 1
    await Timer(1, unit="ns")
    env = DscEnv(dut, P, N, gaps=gaps, watchdog_cycles=2000)
    await env.start()
    for _ in range(4):
        await RisingEdge(dut.clk)
    return env, Firmware(dut, env)


# front end


def skew_field(codes):
    return sum((int(code) & 0x3F) << (8 * lane) for lane, code in enumerate(codes))


def firmware_iq(power_i, power_q, cross):
    """Coefficients a, b, c as register values at unchanged total power."""
    residual = power_q - cross * cross / power_i
    gain = np.sqrt((power_i + power_q) / 2.0)
    a = gain / np.sqrt(power_i)
    b = gain / np.sqrt(residual)
    c = -b * cross / power_i
    return [int(np.floor(value * 2**14 + 0.5)) for value in (a, b, c)]


def fit_error_db(measured, reference):
    """In-band error after the best real gain, in dB of the reference power."""
    measured, reference = fc.band_limit(measured), fc.band_limit(reference)
    gain = np.real(np.vdot(reference, measured)) / np.real(np.vdot(reference, reference))
    return fc.error_db(measured / gain, reference)


FE_CONFIG = ch.ChannelConfig(
    modulation="qpsk",
    cd_ps_nm=TEST_CD,
    dgd_ps=20.0,
    rotation_rad_s=50e3,
    random_polarization=True,
    freq_offset_hz=150e6,
    linewidth_hz=100e3,
    esn0_db=20.0,
    sampling_phase=None,
    dc_offset_lsb=(6.0, -4.0, 3.0, -5.0),
    skew_samples=(6 / 32, -4 / 32, 3 / 32, -5 / 32),
    iq_gain=(1.12, 0.9),
    iq_phase_deg=(6.0, -5.0),
)


@cocotb.test()
async def frontend_correction(dut):
    """DC, skew and IQ imbalance corrected with firmware-computed Gram-Schmidt coefficients."""
    words = 2600
    out = ch.generate(FE_CONFIG, words, P, seed=31)
    env, firmware = await start(dut)
    env.adc.extend(out.adc)

    # first pass: DC and skew, fast DC acquisition, statistics over 1024 words
    window = 10
    codes = [-round(32 * tau) for tau in FE_CONFIG.skew_samples]
    await firmware.write("FE_SKEW", skew_field(codes))
    await firmware.write("FE_CTRL", 0x3 | (5 << 8) | (8 << 16))
    await firmware.write("FE_STAT_CTRL", window)
    env.adc.release()
    first_block = await firmware.commit()
    await firmware.wait_event(STAT_DONE, 2**window + 200)
    names = ("XII", "XQQ", "XIQ", "YII", "YQQ", "YIQ")
    stats = {name: await firmware.read("FE_STAT_" + name, signed=name.endswith("IQ")) for name in names}
    assert await firmware.read("FE_STAT_COUNT") == 1

    # second pass: IQ correction from the statistics, slower DC tracking
    x_coef = firmware_iq(stats["XII"], stats["XQQ"], stats["XIQ"])
    y_coef = firmware_iq(stats["YII"], stats["YQQ"], stats["YIQ"])
    for pol, coef in (("X", x_coef), ("Y", y_coef)):
        for letter, value in zip("ABC", coef):
            await firmware.write(f"FE_IQ_{pol}{letter}", value & 0xFFFF)
    await firmware.write("FE_CTRL", 0x7 | (8 << 8) | (8 << 16))
    iq_block = await firmware.commit()
    await env.adc.wait_idle()
    for _ in range(200):
        await RisingEdge(dut.clk)
    env.check()

    # fe words in arrival order are fe words 0, 1, 2, ...
    fe = np.array([env.fe.stream(0), env.fe.stream(1)])
    epochs = env.fe.epochs()
    count = fe.shape[1]
    assert count >= words - 12, f"only {count} front-end words"
    samples = fe.reshape(2, -1)
    ideal = 2.0 * out.lsb_per_unit * (out.lanes_ideal[0::2] + 1j * out.lanes_ideal[1::2])

    # statistics of the first window against the float chain on the same samples
    lanes = fc.deskew(fc.remove_dc(ch.adc_to_lanes(out.adc).astype(float)), FE_CONFIG.skew_samples) * 4.0
    stat_words = np.arange(2**window) + 10 * first_block
    subset = (stat_words[:, None] * P + (np.arange(16) * (P // 16))[None, :]).reshape(-1)
    for pol, prefix in ((0, "X"), (1, "Y")):
        i, q = lanes[2 * pol, subset], lanes[2 * pol + 1, subset]
        expected = {"II": np.sum(i * i), "QQ": np.sum(q * q), "IQ": np.sum(i * q)}
        for key, value in expected.items():
            measured = stats[prefix + key] * 2**window
            tolerance = 0.02 * np.sqrt(expected["II"] * expected["QQ"])
            assert abs(measured - value) < tolerance, (prefix + key, measured, value)

    # the bus epoch changes at the latch point, the fields at the hop
    latch = 10 * iq_block - LEAD
    assert epochs[latch] != epochs[latch - 1] and np.all(epochs[latch:] == epochs[latch])

    # before the IQ correction the imbalance shows; after it, and three DC time
    # constants of 256 words, the signal matches
    a_words = np.arange(10 * first_block + 300, 10 * iq_block)
    b_words = np.arange(10 * iq_block + 768, count - 2)
    assert a_words.size > 300 and b_words.size > 300, (a_words.size, b_words.size)

    def error(word_index):
        rows = (word_index[:, None] * P + np.arange(P)[None, :]).reshape(-1)
        return max(fit_error_db(samples[pol, rows], ideal[pol, rows]) for pol in range(2))

    before, after = error(a_words), error(b_words)
    dut._log.info(f"front end in-band error before IQ correction {before:.1f} dB, after {after:.1f} dB")
    assert before > FE_BEFORE_DB, before
    assert after < FE_AFTER_DB, after


# chromatic dispersion


def cd_field(value):
    return int(value) & 0x3FFFF


def cd_blocks(env):
    """CD output (2, B, 10 P) of whole blocks in arrival order, block 0 first."""
    flags = env.cd.first_flags()
    count = flags.size - flags.size % 10
    assert count >= 10, "no whole CD block"
    assert np.array_equal(np.flatnonzero(flags[:count]), np.arange(0, count, 10)), "first marks off the block grid"
    words = np.array([env.cd.stream(0), env.cd.stream(1)])[:, :count]
    return words.reshape(2, count // 10, 10 * P)


def matched_response(freqs):
    """Root-raised-cosine magnitude of the receive matched filter at frequencies in Hz."""
    return np.sqrt(ch.raised_cosine(freqs, 32e9, 0.1))


def matched(signal):
    """The record filtered by the receive matched filter centred on zero, periodically."""
    freqs = np.fft.fftfreq(signal.shape[-1], 1.0 / 64e9)
    return np.fft.ifft(np.fft.fft(signal, axis=-1) * matched_response(freqs), axis=-1)


def reference_blocks(signal, blocks):
    """Reference (2, M) delayed by overlap/2 and cut into blocks of 10 P samples."""
    delayed = np.concatenate([np.zeros((2, OVL // 2), dtype=complex), signal], axis=1)
    return delayed[:, : blocks * HOP].reshape(2, blocks, HOP)


CD_SIGN_CONFIG = ch.ChannelConfig(
    modulation="qpsk",
    cd_ps_nm=TEST_CD,
    dgd_ps=20.0,
    rotation_rad_s=50e3,
    random_polarization=True,
    sampling_phase=None,
)


@cocotb.test()
async def cd_sign(dut):
    """A provisioned +D cancels a fibre of +D and a provisioned -D doubles it."""
    blocks = 34
    out = ch.generate(CD_SIGN_CONFIG, 10 * (blocks + FLUSH_BLOCKS), P, seed=41)
    env, firmware = await start(dut, gaps=GapPattern("random", seed=41, density=0.7))
    env.adc.extend(out.adc)

    await firmware.write("CD_VALUE", cd_field(TEST_CD))
    env.adc.release()
    plus_block = await firmware.commit()
    await env.adc.wait_sent(10 * (plus_block + 14))
    await firmware.write("CD_VALUE", cd_field(-TEST_CD))
    minus_block = await firmware.commit()
    await env.adc.wait_idle()
    for _ in range(50):
        await RisingEdge(dut.clk)
    env.check()

    measured = cd_blocks(env)
    have = measured.shape[1]
    assert have >= blocks, f"only {have} CD blocks"
    # the CD unit carries the matched filter at δ = 0, so the reference does too
    reference = CD_GAIN * 2.0 * out.lsb_per_unit * reference_blocks(matched(out.undispersed), have)

    def error(block_range):
        chosen = [b for b in block_range if 1 <= b < have]
        assert len(chosen) >= 8, block_range
        return fc.in_band_error_db(measured[:, chosen].reshape(2, -1), reference[:, chosen].reshape(2, -1))

    plus = error(range(plus_block, minus_block))
    minus = error(range(minus_block, have))
    dut._log.info(f"CD {TEST_CD:+.0f} ps/nm: error {plus:.1f} dB with +D, {minus:.1f} dB with -D")
    assert plus < CD_SIGN_BOUND_DB, plus
    assert minus > 0.0, minus


@cocotb.test()
async def cd_against_float(dut):
    """CD output against the float overlap-save filter on the same ADC words."""
    blocks = 24
    config = ch.reference_channel("qpsk", esn0_db=15.0, cd_ps_nm=TEST_CD)
    out = ch.generate(config, 10 * (blocks + FLUSH_BLOCKS), P, seed=51)
    env, firmware = await start(dut, gaps=GapPattern("burst", seed=51))
    env.adc.extend(out.adc)

    scale = RESET["CD_SCALE"]
    await firmware.write("CD_VALUE", cd_field(TEST_CD))
    env.adc.release()
    cd_block = await firmware.commit()
    await env.adc.wait_idle()
    for _ in range(50):
        await RisingEdge(dut.clk)
    env.check()

    # the front end passes samples through at its reset values, twice the ADC code
    fe = np.array([env.fe.stream(0), env.fe.stream(1)])
    lanes = ch.adc_to_lanes(out.adc).astype(float)
    adc = np.array([lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]])
    seen = fe.shape[1] * P
    assert np.array_equal(fe.reshape(2, -1), 2.0 * adc[:, :seen]), "front end is not a pass-through at reset"

    measured = cd_blocks(env)
    have = measured.shape[1]
    assert have >= blocks, f"only {have} CD blocks"
    epochs = env.cd.epochs()[: 10 * have].reshape(have, 10)
    assert np.all(epochs == epochs[:, :1]), "epoch changes inside a block"
    assert epochs[cd_block - 1, 0] != epochs[cd_block, 0], "epoch does not change at the commit block"

    delta = RESET["CD_DELTA"]
    bins = np.fft.fftfreq(N, 1.0 / N)
    expected = np.empty_like(measured)
    for b in range(have):
        beta = (TEST_CD if b >= cd_block else 0.0) * scale * 2.0**-52
        response = fc.cd_compensator(N, beta=beta, delta_bins=delta) * matched_response((bins - delta) * 64e9 / N)
        start_sample = b * HOP - OVL
        frame = np.zeros((2, N), dtype=complex)
        low = max(start_sample, 0)
        frame[:, low - start_sample :] = 2.0 * adc[:, low : start_sample + N]
        block = np.fft.ifft(np.fft.fft(frame, axis=-1) * response, axis=-1)
        expected[:, b] = CD_GAIN * block[:, OVL // 2 : OVL // 2 + HOP]

    difference = measured - expected
    worst = np.max(np.abs(np.concatenate([difference.real.reshape(-1), difference.imag.reshape(-1)])))
    rms = np.sqrt(np.mean(np.abs(difference) ** 2) / 2.0)
    dut._log.info(f"CD against float: worst {worst:.2f} LSB, rms {rms:.3f} LSB per component")
    assert worst <= CD_PEAK_BOUND_LSB, worst
    assert rms <= CD_RMS_BOUND_LSB, rms
