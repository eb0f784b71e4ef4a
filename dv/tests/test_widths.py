import numpy as np
import pytest

from dsc_model import cd as cd_unit
from dsc_model import chain
from dsc_model import floatchain
from dsc_model import frontend as fe_unit
from dsc_model import widths as wd

SIZES = [(16, 256), (160, 2048)]
SETTINGS = wd.FeSettings(
    dc_shift=4,
    delays=(5, -7, 13, -31),
    iq=((1.02, 0.97, -0.05), (0.99, 1.04, 0.03)),
    gain=(0.93, 1.07),
)


def random_adc(P, words, seed):
    rng = np.random.default_rng(seed)
    return np.clip(np.round(rng.normal(0.0, 32.0, (words, 4, P)) + 3.0), -128, 127).astype(np.int64)


def model_frontend(adc, settings):
    P = adc.shape[2]
    regs = chain.reset_values(256 if P == 16 else 2048)
    regs.update(wd.fe_register_set(settings, P))
    x, y = fe_unit.FrontEnd(P).run(adc, [regs] * adc.shape[0])
    return np.array([x.reshape(-1), y.reshape(-1)]), (x, y), regs


@pytest.fixture(scope="module")
def case():
    return wd.StudyCase("reduced", seed=3)


@pytest.mark.parametrize("P,N", SIZES)
@pytest.mark.parametrize("settings", [SETTINGS, wd.FeSettings(dc_en=False, skew_en=False, iq_en=False)])
def test_frontend_copy_equals_model(P, N, settings):
    adc = random_adc(P, 40, seed=P)
    ours, _ = wd.frontend_fixed(adc, settings)
    expected, _, _ = model_frontend(adc, settings)
    assert np.array_equal(ours, expected)


@pytest.mark.parametrize("P,N,value", [(16, 256, 4_000), (16, 256, -5_317), (160, 2048, -24_814)])
def test_cd_copy_equals_model(P, N, value):
    adc = random_adc(P, 60, seed=N)
    fe, (x, y), regs = model_frontend(adc, SETTINGS)
    regs["CD_VALUE"] = value & 0x3FFFF
    cx, cy = cd_unit.CdComp(P, N).run(x, y, [regs] * 6)
    ours = wd.cd_fixed(fe, N, P, value, regs["CD_SCALE"])
    assert np.array_equal(ours, np.array([cx.reshape(-1), cy.reshape(-1)]))


@pytest.mark.parametrize("N", [256, 2048])
@pytest.mark.parametrize("delta", [0, 5, -13, 1000])
def test_coefficient_phase_equals_model(N, delta):
    regs = chain.reset_values(N)
    regs.update(CD_VALUE=-12_345 & 0x3FFFF, CD_DELTA=delta & 0xFFF)
    hr, hi = cd_unit.coef_phase_term(N, regs)
    ours = wd.coef_rows(N, -12_345, regs["CD_SCALE"], delta)
    assert np.array_equal(hr, ours[0]) and np.array_equal(hi, ours[1])


@pytest.mark.parametrize("N", [256, 2048])
@pytest.mark.parametrize("delta", [0, 5, -13, 96, -97, 1000])
def test_coefficient_equals_model(N, delta):
    regs = chain.reset_values(N)
    regs.update(CD_VALUE=-12_345 & 0x3FFFF, CD_DELTA=delta & 0xFFF)
    hr, hi = cd_unit.coef_rows(N, regs)
    ours = wd.coefficients(N, -12_345, regs["CD_SCALE"], delta)
    assert np.array_equal(hr, ours[0]) and np.array_equal(hi, ours[1])


def test_float_reference_compensates_dispersion(case):
    plain = wd.FeSettings(dc_en=False, skew_en=False, iq_en=False)
    fe = wd.frontend_float(case.adc, plain, np.zeros((case.adc.shape[0], 4)))
    out = wd.cd_float(fe, case.N, case.P, case.cd, case.scale)
    shift = (case.N - 10 * case.P) // 2
    sent = floatchain.matched_filter(2.0 * case.channel.lsb_per_unit * case.channel.undispersed)
    skip = 10 * case.P
    aligned = sent[:, skip - shift : out.shape[1] - shift]
    _, band = wd.error_snr(out[:, skip:], aligned)
    assert band > 25.0, f"float chain leaves {band:.1f} dB against the undispersed signal"
    wrong = wd.cd_float(fe, case.N, case.P, -case.cd, case.scale)
    _, band = wd.error_snr(wrong[:, skip:], aligned)
    assert band < 10.0


def test_shipped_penalty_within_share(case):
    _, band = case.measure()
    assert wd.penalty_db(band) <= sum(wd.SHARE_DB.values()), f"in-band SNR {band:.2f} dB"
    units, floor_band = wd.unit_errors(case)
    assert floor_band > band + 10.0
    for unit, power in units.items():
        penalty = wd.penalty_db(wd.snr_of(power))
        assert 0.0 < penalty <= wd.SHARE_DB[unit], f"{unit}: {penalty:.4f} dB"


@pytest.mark.parametrize("name,value", [("cd_w", 6), ("fe_w", 6), ("twiddle_w", 8)])
def test_short_width_exceeds_share(case, name, value):
    _, band = case.measure(wd.SHIPPED.varied(**{name: value}))
    assert wd.penalty_db(band) > sum(wd.SHARE_DB.values())


@pytest.mark.parametrize("code", [-32, -18, -12, 15, 20, 31])
def test_skew_filter_within_front_end_share(case, code):
    band = wd.skew_error(case, code)
    assert wd.penalty_db(band) <= wd.SHARE_DB["front end"], f"code {code}: {band:.2f} dB"


def test_four_skew_taps_exceed_front_end_share(case):
    band = wd.skew_error(case, 20, wd.SHIPPED, lambda d: wd.fe_unit.skew_gains(d, 4))
    assert wd.penalty_db(band) > wd.SHARE_DB["front end"], f"{band:.2f} dB"


# carrier path


@pytest.fixture(scope="module")
def carrier_case():
    return wd.CarrierCase("16qam", "quick", seed=5)


@pytest.fixture(scope="module")
def carrier_shipped(carrier_case):
    return carrier_case.curve(wd.CARRIER_SHIPPED)


def direct_carrier_bits(case, esn0_db):
    from dsc_model import cpr, demap

    received = case.received(esn0_db)
    re = np.clip(np.round(received.real), -511, 511).astype(np.int64)
    im = np.clip(np.round(received.imag), -511, 511).astype(np.int64)
    carrier = cpr.CprModel(case.P, cpr.CTRL_RESET, 1, wd.QAM_LEVEL)
    demapper = demap.DemapModel(case.P)
    demapper.reset(1, demap.SCALE_RESET, wd.QAM_LEVEL)
    zero = np.zeros(case.syms, dtype=np.int64)
    llrs = []
    for tick in range(case.words + carrier.latency):
        span = slice(tick * case.syms, (tick + 1) * case.syms)
        valid = int(tick < case.words)
        x, y = ((re[0, span], im[0, span]), (re[1, span], im[1, span])) if valid else ((zero, zero), (zero, zero))
        out = carrier.step(valid, 0, 0, x, y, 0, 0, cpr.CTRL_RESET, 1, wd.QAM_LEVEL)
        if out.valid:
            llrs.append(demapper.step(1, 0, 0, out.x, out.y, 1, demap.SCALE_RESET, wd.QAM_LEVEL)[1])
    return np.concatenate([w.reshape(2, case.syms, 4) for w in llrs], axis=1)


def test_carrier_path_equals_model_at_shipped(carrier_case):
    from dsc_model import cpr, foe

    llr = direct_carrier_bits(carrier_case, 13.5)
    ours = carrier_case.fixed_bits(13.5)
    expected = np.where(llr == 0, carrier_case.coin, (llr < 0).astype(np.int64))
    assert np.array_equal(ours, expected)
    carrier_case.fixed_bits(13.5, wd.CARRIER_SHIPPED.varied(group=8, window_half=1, clamp=63, table_w=8))
    assert (cpr.GROUP, cpr.WINDOW_HALF, cpr.DISTANCE_CLAMP) == (4, None, 127)
    assert np.array_equal(foe.COS, foe.sin_table()[0])


def test_carrier_recovery_penalty_within_share():
    case = wd.CarrierCase("16qam", "reduced", seed=1)
    penalty = wd.required_esn0(case.curve(wd.CARRIER_SHIPPED)) - wd.required_esn0(case.curve())
    assert 0.0 < penalty <= wd.CARRIER_SHARE_DB["carrier recovery"], f"{penalty:.3f} dB against the float chain"


def test_carrier_path_fixed_near_float(carrier_case, carrier_shipped):
    penalty = wd.required_esn0(carrier_shipped) - wd.required_esn0(carrier_case.curve())
    assert 0.0 < penalty <= sum(wd.CARRIER_SHARE_DB.values()), f"{penalty:.3f} dB against the float chain"


@pytest.mark.parametrize("name,value", [("eq_w", 4), ("clamp", 31), ("table_w", 4), ("bps_half", 0)])
def test_short_carrier_width_exceeds_share(carrier_case, carrier_shipped, name, value):
    varied = carrier_case.curve(wd.CARRIER_SHIPPED.varied(**{name: value}))
    penalty = wd.required_esn0(varied) - wd.required_esn0(carrier_shipped)
    assert penalty > wd.CARRIER_SHARE_DB["carrier recovery"], f"{name} = {value}: {penalty:.3f} dB"


@pytest.fixture(scope="module")
def mimo_case():
    return wd.MimoCase("16qam", "quick", seed=7)


def test_mimo_taps_invert_channel(mimo_case):
    re, im = mimo_case.eq_bus(40.0)
    kept = slice(mimo_case.skip, -mimo_case.skip)
    error = (re + 1j * im)[:, kept] - mimo_case.sent[:, kept]
    snr = 10.0 * np.log10(np.mean(np.abs(mimo_case.sent[:, kept]) ** 2) / np.mean(np.abs(error) ** 2))
    assert snr > 25.0, f"EQ bus against the sent symbols: {snr:.1f} dB"
    (near, _), _ = mimo_case.eq_bus(40.0, wd.CARRIER_SHIPPED.varied(tap_w=4))
    assert not np.array_equal(near, re)


def test_short_mimo_taps_exceed_share(mimo_case):
    shipped = wd.required_esn0(mimo_case.curve(wd.CARRIER_SHIPPED))
    short = wd.required_esn0(mimo_case.curve(wd.CARRIER_SHIPPED.varied(tap_w=4)))
    assert short - shipped > wd.CARRIER_SHARE_DB["MIMO equalizer"], f"{short - shipped:.3f} dB"


# closed loop


@pytest.fixture(scope="module")
def tiny_loop():
    case = wd.LoopCase("qpsk", "tiny", seed=9)
    return case, case.fixed_bits(7.25)[1].llr


def test_loop_entry_equals_chain_from_cd_words(tiny_loop):
    from dsc_model import eqchain

    case, llr = tiny_loop
    configs = wd.loop_registers("qpsk", case.N)
    explicit = eqchain.ChainModel(case.P, case.N, eqchain.LoopWidths()).run(
        None, configs, commands=case.preload(), cd_words=case.cd_words(7.25)
    )
    assert np.array_equal(explicit.llr, llr)
    assert len(llr) == case.words


def test_phase_bus_of_eight_bits_is_exact(tiny_loop):
    from dsc_model import eqchain

    case, llr = tiny_loop
    eight = case.fixed_bits(7.25, wd.LoopConfig(eqchain.LoopWidths(ph_w=8)))[1].llr
    assert np.array_equal(eight, llr)
    seven = case.fixed_bits(7.25, wd.LoopConfig(eqchain.LoopWidths(ph_w=7)))[1].llr
    assert not np.array_equal(seven, llr)


@pytest.mark.parametrize(
    "changes",
    [
        {"tap_w": 8},
        {"bank_w": 18},
        {"error_w": 8},
        {"gradient_w": 16},
        {"rounding": "floor"},
        {"groups": 4},
        {"nco_w": 12},
        {"demap_in_w": 8},
        {"window_w": 10},
    ],
)
def test_loop_width_reaches_output(tiny_loop, changes):
    from dsc_model import eqchain

    case, llr = tiny_loop
    varied = case.fixed_bits(7.25, wd.LoopConfig(eqchain.LoopWidths(**changes)))[1].llr
    assert varied.shape == llr.shape and not np.array_equal(varied, llr)


def test_loop_adapts_to_the_channel():
    """The preloaded taps are those of another channel, so a held bank must lose to the adapting one."""
    case = wd.LoopCase("qpsk", "quick", seed=9)
    reference, _, _ = case.errors(case.float_bits(7.25))
    shipped, _, _ = case.errors(case.fixed_bits(7.25)[0])
    held, _, _ = case.errors(case.fixed_bits(7.25, wd.LoopConfig(step=25))[0])
    assert shipped <= 1.5 * reference, f"{shipped} errors against {reference} in the float chain"
    assert held >= 1.2 * shipped, f"a held bank makes {held} errors against {shipped}"


def test_frequency_estimator_word_matches_float():
    reference = wd.foe_errors("qpsk", "reduced", 3, est_w=None)
    shipped = wd.foe_errors("qpsk", "reduced", 3)
    assert shipped.size == reference.size > 50
    spread = wd.rms_hz(reference)
    assert wd.rms_hz(shipped - reference) < 0.02 * spread, f"{wd.rms_hz(shipped - reference) / 1e6:.1f} MHz to float"
    short = wd.foe_errors("qpsk", "reduced", 3, est_w=6)
    assert wd.rms_hz(short - reference) > 0.1 * spread
