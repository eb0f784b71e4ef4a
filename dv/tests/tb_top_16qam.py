import cocotb
import numpy as np

from dsc_model import channel as ch
from dsc_model import demap as demap_unit
from tb_top_llr import (
    FULL_SIZE,
    LEAD,
    SEED,
    TEST_CD,
    TEST_TIMEOUT_US,
    TIMING,
    TopLlr,
    channel_words,
    gaps_for,
    provision_config,
    read_status_first,
    seen_llrs,
)

ESN0_DB = 20.0
MODE_QPSK = 0
MODE_16QAM = 1
EQ_RDE = 3
EQ_QAM_DD = 1 << 2

# the commit hold of the whole chain keeps commits at least this many blocks apart
COMMIT_SPACING = -(-(LEAD + TIMING.llr_offset + 4) // 10) + 1


# the levels stay at 0, so each format commit brings its own levels
def qam16_fields():
    return {"EQ_STEP": 0x0010_0402}


def qpsk_fields():
    return {"EQ_STEP": 0x0010_0403}


def spliced_channel(parts, words, seed, **changes):
    """ADC words whose transmitter changes format at the given words.

    Each part is (first word, modulation). Every record is generated with the
    same seed, so fibre, lasers and polarization are the same in all of them,
    and the words of each are taken from its first word on.
    """
    records = {}
    adc = []
    bounds = [start for start, _ in parts[1:]] + [words]
    for (start, modulation), end in zip(parts, bounds):
        if modulation not in records:
            config = ch.reference_channel(modulation, esn0_db=ESN0_DB, cd_ps_nm=TEST_CD, **changes)
            records[modulation] = channel_words(config, words, seed)
        adc.append(records[modulation].adc[start:end])
    return np.concatenate(adc), records


def check_tags(top, switches):
    """The mode tag of every LLR word from the format in force for its block.

    switches maps a block to the format that takes effect there.
    """
    modes = np.array([mode for mode, _ in top.llr.words])
    expected = np.zeros(modes.size, dtype=np.int64)
    for block, mode in sorted(switches.items()):
        expected[10 * block :] = mode
    wrong = np.flatnonzero(modes != expected)
    assert wrong.size == 0, (
        f"mode tag of LLR word {wrong[0]} is {modes[wrong[0]]}, expected {expected[wrong[0]]}; "
        f"{wrong.size} words differ"
    )
    llrs = np.array([demap_unit.unpack_llrs(data, top.env.P) for _, data in top.llr.words])
    qpsk = expected == MODE_QPSK
    assert not np.any(llrs[qpsk][:, :, 2:]), "QPSK word with a nonzero LLR 2 or 3"
    if np.any(~qpsk):
        amplitude = llrs[~qpsk][:, :, 2:]
        assert np.any(amplitude > 0) and np.any(amplitude < 0), "16QAM words carry no amplitude decisions"
    return modes


async def mode_after(top, word, expected):
    await top.hold_at(word)
    status = await top.read_loop_status()
    assert status["EQ_STATUS"] & 0x3 == expected, f"EQ_STATUS 0x{status['EQ_STATUS']:x}, expected mode {expected}"


async def qam16_run(dut, seed, gaps, words, rde_block, track=None):
    rng = np.random.default_rng(seed)
    config = ch.reference_channel("16qam", esn0_db=ESN0_DB, cd_ps_nm=TEST_CD)
    out = channel_words(config, words, int(rng.integers(1 << 30)))
    top = TopLlr(dut, gaps)
    await top.start()
    top.add_words(out.adc)
    await top.provision({**provision_config(), **qam16_fields(), "DEMAP_CTRL": MODE_16QAM})
    await top.hold_at(10 * 4)
    await top.read_loop_status()
    await top.commit_at(rde_block, track or {"EQ_CTRL": EQ_RDE})
    for word in range(10 * rde_block + 7, 10 * rde_block + TIMING.llr_offset, 29):
        await top.hold_at(word)
        await top.read_loop_status()
    await mode_after(top, 10 * rde_block + TIMING.llr_offset + 20, 3)
    await top.finish()
    top.compare(dut._log)
    check_tags(top, {0: MODE_16QAM})
    return top


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def qam16_reference_channel(dut):
    """16QAM under the reference channel, CD provisioned, CMA then RDE by commit, random gaps."""
    if FULL_SIZE:
        top = await qam16_run(dut, SEED, gaps_for("random", SEED), words=10 * 50, rde_block=25)
        assert top.compared >= 370, top.compared
    else:
        top = await qam16_run(dut, SEED, gaps_for("random", SEED), words=10 * 62, rde_block=30)
        assert top.compared >= 480, top.compared


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def qam16_grid_decisions(dut):
    """16QAM under the reference channel, CMA then RDE with QAM_DD, so the words with a valid phase take grid decisions."""
    track = {"EQ_CTRL": EQ_RDE | EQ_QAM_DD, "EQ_STEP": 0x0010_0203}
    if FULL_SIZE:
        top = await qam16_run(dut, SEED + 20, gaps_for("random", SEED + 20), words=10 * 50, rde_block=25, track=track)
        assert top.compared >= 370, top.compared
    else:
        top = await qam16_run(dut, SEED + 20, gaps_for("random", SEED + 20), words=10 * 62, rde_block=30, track=track)
        assert top.compared >= 480, top.compared


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def qam16_burst_gaps(dut):
    """The same under burst gaps, with RDE committed early, while the CMA is far from converged."""
    top = await qam16_run(dut, SEED + 10, gaps_for("burst", SEED + 10), words=10 * 52, rde_block=14)
    assert top.compared >= 380, top.compared


async def round_trip(dut, seed, gaps, qam16_ctrl, back_ctrl):
    """QPSK with DD, a commit to 16QAM with CMA, RDE, and a commit back to QPSK with DD.

    The transmitter changes format at the first word of the block at which
    each format commit takes effect, so the LLR word that carries the first
    symbol of the new format is the first one demapped in it.
    """
    rng = np.random.default_rng(seed)
    spacing = COMMIT_SPACING
    dd_block = spacing
    qam_block = dd_block + spacing
    rde_block = qam_block + spacing
    back_block = rde_block + spacing
    words = 10 * (back_block + 8) + TIMING.llr_offset
    adc, _ = spliced_channel(
        [(0, "qpsk"), (10 * qam_block, "16qam"), (10 * back_block, "qpsk")], words, int(rng.integers(1 << 30))
    )
    top = TopLlr(dut, gaps)
    await top.start()
    top.add_words(adc)
    await top.provision({**provision_config(), "DEMAP_CTRL": back_ctrl})
    await top.commit_at(dd_block, {"EQ_CTRL": 2, "FOE_CTRL": 0x0801})
    await mode_after(top, 10 * dd_block + TIMING.llr_offset + 10, 2)
    await top.commit_at(qam_block, {**qam16_fields(), "EQ_CTRL": 1, "FOE_CTRL": 0x0600, "DEMAP_CTRL": qam16_ctrl})
    await mode_after(top, 10 * qam_block + TIMING.llr_offset + 10, 1)
    await top.commit_at(rde_block, {"EQ_CTRL": 3})
    await mode_after(top, 10 * rde_block + TIMING.llr_offset + 10, 3)
    await top.commit_at(back_block, {**qpsk_fields(), "EQ_CTRL": 2, "FOE_CTRL": 0x0801, "DEMAP_CTRL": back_ctrl})
    await top.finish()
    top.compare(dut._log)
    modes = check_tags(top, {qam_block: MODE_16QAM, back_block: MODE_QPSK})
    dut._log.info("mode tag 1 on LLR words %d to %d", 10 * qam_block, 10 * back_block - 1)
    assert modes.size > 10 * back_block + 40, f"only {modes.size} LLR words"
    return top


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def qpsk_16qam_round_trip(dut):
    """QPSK to 16QAM and back through the shadow registers, under random gaps."""
    await round_trip(dut, SEED + 20, gaps_for("random", SEED + 20), qam16_ctrl=MODE_16QAM, back_ctrl=0)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def round_trip_differential(dut):
    """The round trip under burst gaps with DIFF set throughout, which 16QAM ignores.

    The differential decoder's previous symbol carries across both changes of
    format, so the first QPSK word after 16QAM steps from a 16QAM symbol.
    """
    await round_trip(dut, SEED + 30, gaps_for("burst", SEED + 30), qam16_ctrl=MODE_16QAM | 2, back_ctrl=2)


def segment_modes(top, segment):
    times = np.array(top.llr.times)
    seg = top.segments[segment]
    next_start = top.segments[segment + 1].start_time if segment + 1 < len(top.segments) else np.inf
    w0, w1 = np.searchsorted(times, [seg.start_time, next_start])
    return np.array([mode for mode, _ in top.llr.words[w0:w1]], dtype=np.int64)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def qam16_resets_in_traffic(dut):
    """rst and then SRST in mid-traffic while in 16QAM, each with an access in its first cycle after.

    The hardware reset returns every register to QPSK, so 16QAM is committed
    again for block 3. The soft reset keeps the committed set, and RDE is
    written during it and committed in the first cycle after its release.
    """
    rng = np.random.default_rng(SEED + 40)
    config = ch.reference_channel("16qam", esn0_db=ESN0_DB, cd_ps_nm=TEST_CD)
    out = channel_words(config, 10 * 65, int(rng.integers(1 << 30)))
    top = TopLlr(dut, gaps_for("random", SEED + 40))
    await top.start()
    top.add_words(out.adc)
    qam16 = {**provision_config(), **qam16_fields(), "DEMAP_CTRL": MODE_16QAM}
    await top.provision(qam16)
    await top.send_until(10 * 19 + int(rng.integers(0, 10)))
    await top.hard_reset(int(rng.integers(4, 10)), read_status_first)
    await top.commit_at(3, qam16)
    await top.send_until(10 * 19 + int(rng.integers(0, 10)))
    await top.soft_reset(int(rng.integers(3, 10)), commit_after={"EQ_CTRL": 3})
    await top.finish()
    top.compare(dut._log)
    assert len(top.segments) == 4, len(top.segments)

    expected = {1: (MODE_16QAM, None), 2: (MODE_QPSK, 30), 3: (MODE_16QAM, None)}
    for segment, (mode, switch) in expected.items():
        modes = segment_modes(top, segment)
        want = np.full(modes.size, mode)
        if switch is not None:
            want[switch:] = MODE_16QAM
        wrong = np.flatnonzero(modes != want)
        assert modes.size > 40 and wrong.size == 0, (
            f"segment {segment}: {modes.size} LLR words, mode tag of word "
            f"{wrong[0] if wrong.size else None} differs from the committed format"
        )
    llrs = np.asarray(seen_llrs(top, 3))
    assert np.any(llrs[:, :, 2:] != 0), "no amplitude LLR after the soft reset"
    assert top.compared >= 250, top.compared
