import numpy as np
import pytest

from dsc_model import adapt, eqchain, foe
from dsc_model import channel as ch
from dsc_model.chain import reset_values

P = 16
N = 256
CD = 5300
OFFSET_HZ = 150e6


def regs(**changes):
    values = reset_values(N)
    values.update(
        {
            "CD_VALUE": CD,
            "CD_DELTA": round(OFFSET_HZ * N / 64e9) & 0xFFF,
            "FOE_NCO": round(OFFSET_HZ * 2**20 / 32e9) & 0xF_FFFF,
            "FOE_CTRL": 0x0602,
            "FE_GAIN_X": 0x2000,
            "FE_GAIN_Y": 0x2000,
        }
    )
    values.update(changes)
    return values


def aligned_channel(words, seed, **changes):
    """Reference impairments without polarization mixing, symbols on the centre tap."""
    config = ch.reference_channel(
        "qpsk", esn0_db=16.0, cd_ps_nm=CD, random_polarization=False, dgd_ps=0.0, sampling_phase=1.0
    )
    for name, value in changes.items():
        setattr(config, name, value)
    return ch.generate(config, words, P, seed=seed)


def evm(symbols):
    z = np.asarray(symbols)
    d = 128 * (np.sign(z.real) + 1j * np.sign(z.imag))
    return float(np.sqrt(np.mean(np.abs(z - d) ** 2) / (2 * 128**2)))


def record_symbols(records, pol):
    return np.concatenate([r.symbols[pol][0] + 1j * r.symbols[pol][1] for r in records])


def test_timing_matches_unit_latencies():
    # chain latency to the CD output of architecture.rst, then MIMO 6, FOE 7,
    # CPR 2·D + 28 with D = ceil(14/NG) and demapper 6
    reduced = eqchain.Timing(16, 256)
    assert reduced.cd_take == 66 + 1
    assert reduced.ph_delay == 7 + 2 * 7 + 28 == 49
    assert reduced.llr_tick == 66 + 6 + 7 + 42 + 6
    full = eqchain.Timing(160, 2048)
    assert full.cd_take == 73 + 1
    assert full.ph_delay == 7 + 2 * 1 + 28 == 37
    assert full.llr_tick == 73 + 6 + 7 + 30 + 6


def test_llr_count_follows_ticks():
    out = aligned_channel(300, seed=1)
    result = eqchain.ChainModel(P, N).run(out.adc, {0: regs()})
    assert len(result.llr) == eqchain.Timing(P, N).llr_words(300) == 300 - 127
    assert np.array_equal(np.flatnonzero(result.first), np.arange(0, len(result.llr), 10))
    assert np.all(result.llr[:, :, 2:] == 0) and np.all(result.mode == 0)


def test_phase_word_belongs_to_its_eq_word():
    """The phase returned with a word is the rotation between its EQ and carrier output symbols."""
    out = aligned_channel(400, seed=2)
    result = eqchain.ChainModel(P, N).run(out.adc, {0: regs(EQ_CTRL=0)}, trace=True)
    worst = 0.0
    for record in result.trace:
        side, (eq_x, eq_y) = record.eq
        assert side[0] == 1
        for pol, eq in enumerate((eq_x, eq_y)):
            phi = record.phase[pol]
            decided = (eq[0] + 1j * eq[1]) * np.exp(-2j * np.pi * phi / 256) * (511 / 512) ** 2
            seen = record.symbols[pol][0] + 1j * record.symbols[pol][1]
            # the bus rounds the 10-bit angle of the rotation to 8 bits
            bound = 3.0 + np.abs(eq[0] + 1j * eq[1]) * np.pi / 256
            worst = max(worst, float(np.max(np.abs(decided - seen) / bound)))
    # two rotations by 10-bit angles of symbols near 180 LSB round to 1.5 LSB
    # per component; a word off by one would be off by the carrier step
    assert worst < 1.0, worst


@pytest.mark.parametrize("window, ahead", [(0, 2), (2, 7)])
def test_tap_write_reaches_the_equalizer_three_ticks_later(window, ahead):
    out = aligned_channel(220, seed=3)
    model = eqchain.ChainModel(P, N)
    timing = model.timing
    hold = {0: regs(EQ_CTRL=0, CPR_CTRL=window << 8 | 3)}
    base = model.run(out.adc, hold, trace=True)
    tick = timing.cd_take + 40
    # the centre tap of the start setting is about one half, so the write turns it over
    flipped = (-(adapt.BANK_ONE // 2), 0)
    changed = model.run(out.adc, hold, commands=[(tick, adapt.CMD_WRITE, 7, flipped)], trace=True)
    differs = [
        record.eq[0][3]
        for record, other in zip(base.trace, changed.trace)
        if not np.array_equal(record.eq[1][0][0], other.eq[1][0][0])
    ]
    assert differs and differs[0] == tick + 3 - timing.cd_take

    # the carrier window reaches 3 or 14 groups ahead, so the LLRs can change
    # up to 2 or 7 words earlier at this size, and the changed word itself
    # changes. Whether an earlier word moves by an LSB depends on the noise,
    # so the first change is bounded.
    llr_differs = np.flatnonzero(np.any(base.llr != changed.llr, axis=(1, 2)))
    assert differs[0] - ahead <= llr_differs[0] <= differs[0]


def test_cma_then_dd_converge_on_aligned_channel():
    out = aligned_channel(1200, seed=4)
    configs = {0: regs(), 60: regs(EQ_CTRL=2, FOE_CTRL=0x0A01)}
    result = eqchain.ChainModel(P, N).run(out.adc, configs, trace=True)
    late = result.trace[-200:]
    for pol in range(2):
        assert evm(record_symbols(late, pol)) < 0.3
    status = result.status_after(1200)
    assert status["EQ_STATUS"] & 3 == 2 and status["EQ_REINIT_COUNT"] == 0


def test_singular_preload_reseeds_and_recovers():
    """Both outputs on X by tap preload: the check re-seeds Y orthogonal to X."""
    out = aligned_channel(900, seed=5)
    model = eqchain.ChainModel(P, N)
    timing = model.timing
    # YX takes the start taps of XX and YY is cleared, so both outputs follow X
    start = adapt.start_taps()[0][0]
    commands = []
    for tap in range(15):
        commands.append((2 * tap, adapt.CMD_WRITE, 2 * 15 + tap, (int(start[tap]), 0)))
        commands.append((2 * tap + 1, adapt.CMD_WRITE, 3 * 15 + tap, (0, 0)))
    result = model.run(out.adc, {0: regs()}, commands=commands, trace=True)
    reinit = [tick for tick, name in result.events if name == "EQ_REINIT"]
    first_update = timing.eq_take + timing.ph_delay + adapt.CAPTURE_TO_UPDATE
    period = 4
    assert reinit and reinit[0] == first_update + 10 * period - 1, reinit
    early = [r for r in result.trace if r.tick < reinit[0]]
    x_early, y_early = record_symbols(early[-40:], 0), record_symbols(early[-40:], 1)
    assert np.allclose(x_early, y_early, atol=2), "both outputs should follow X before the re-seed"
    recovered = [r for r in result.trace if r.tick > reinit[0] + timing.loop_delay + 300]
    x_late, y_late = record_symbols(recovered, 0), record_symbols(recovered, 1)
    correlation = abs(np.vdot(x_late, y_late)) / np.sqrt(np.vdot(x_late, x_late).real * np.vdot(y_late, y_late).real)
    assert correlation < 0.2, correlation
    assert evm(y_late) < 0.35 and evm(x_late) < 0.35


def decoded_bits(llr, pol):
    syms = llr.shape[1] // 2
    return (llr[:, pol * syms : (pol + 1) * syms, :2] < 0).astype(np.int64).reshape(-1, 2)


def symbol_bits(symbols):
    return np.stack([symbols.real < 0, symbols.imag < 0], axis=1).astype(np.int64)


def test_pi_half_slip_confined_by_differential_decoding():
    """Quarter-turn steps of the carrier cost symbols next to them only, with differential decoding."""
    words = 900
    syms = P // 2
    lag = 28
    # steps at position 4 of word 500 (a group boundary) and position 0 of word 650
    steps = (500 * syms + 4, 650 * syms)
    samples = tuple((2 * (m - lag), np.pi / 2) for m in steps)
    out = aligned_channel(words, seed=7, esn0_db=20.0, phase_steps=samples)
    configs = {0: regs(DEMAP_CTRL=2), 40: regs(EQ_CTRL=2, FOE_CTRL=0x0A01, DEMAP_CTRL=2)}
    result = eqchain.ChainModel(P, N).run(out.adc, configs)
    start = 300 * syms
    near = np.zeros(words * syms, dtype=bool)
    for m in steps:
        near[m - 32 : m + 32] = True
    disturbed = 0
    for pol in range(2):
        sym = out.symbols[pol]
        m = np.arange(start, len(result.llr) * syms)
        step = sym[m - lag] * np.conj(sym[m - lag - 1]) * (1 + 1j)
        errors = np.any(decoded_bits(result.llr, pol)[m] != symbol_bits(step), axis=1)
        assert not np.any(errors & ~near[m]), np.flatnonzero(errors & ~near[m])[:10] + start
        disturbed += int(np.sum(errors & near[m]))
    assert disturbed > 0, "the steps did not reach the decisions"
