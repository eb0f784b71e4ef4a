import numpy as np
import pytest
from scipy import stats

from dsc_model import channel as ch
from dsc_model import floatchain as fc

FS = 64e9


def periodic(**fields):
    """A noiseless periodic record without quantization unless fields say otherwise."""
    base = dict(guard_symbols=0, quantize=False)
    base.update(fields)
    return ch.ChannelConfig(**base)


# symbols, noise and theory


@pytest.mark.parametrize("modulation", ["qpsk", "16qam"])
@pytest.mark.parametrize("esn0_db", [6.0, 12.0, 18.0])
def test_esn0_matches_request(modulation, esn0_db):
    out = ch.generate(periodic(modulation=modulation, esn0_db=esn0_db), 512, 256, seed=11)
    symbols = fc.matched_filter(out.received)[:, ::2]
    measured = fc.measured_esn0_db(symbols, out.symbols)

    # 131072 complex noise samples estimate the noise power to 0.28 % rms, so
    # 0.06 dB is more than five standard deviations
    assert abs(measured - esn0_db) < 0.06, measured


def test_symbols_unit_energy_and_gray():
    out = ch.generate(periodic(modulation="16qam"), 256, 256, seed=3)
    assert abs(np.mean(np.abs(out.symbols) ** 2) - 1.0) < 0.02
    assert np.array_equal(ch.hard_decision(out.symbols, "16qam"), out.bits)
    levels = np.round(out.symbols.real * np.sqrt(10.0)).astype(int)
    expected = {3: (0, 1), 1: (0, 0), -1: (1, 0), -3: (1, 1)}
    for level, (sign, amplitude) in expected.items():
        chosen = levels == level
        assert np.all(out.bits[..., 0][chosen] == sign)
        assert np.all(out.bits[..., 2][chosen] == amplitude)

    qpsk = ch.generate(periodic(modulation="qpsk"), 64, 256, seed=4)
    assert np.all(qpsk.bits[..., 2:] == 0)
    assert np.allclose(np.abs(qpsk.symbols.real), 1 / np.sqrt(2))
    assert np.array_equal(qpsk.bits[..., 0], (qpsk.symbols.real < 0).astype(np.uint8))
    assert np.array_equal(qpsk.bits[..., 1], (qpsk.symbols.imag < 0).astype(np.uint8))


def test_llr_word_order():
    bits = np.arange(2 * 16 * 4).reshape(2, 16, 4)
    words = ch.llr_word_bits(bits, 8)
    assert words.shape == (2, 16, 4)
    assert np.array_equal(words[1, 3], bits[0, 11])
    assert np.array_equal(words[1, 8 + 5], bits[1, 13])


@pytest.mark.parametrize("modulation,esn0_db", [("qpsk", 7.0), ("qpsk", 10.0), ("16qam", 14.0)])
def test_awgn_ber_matches_theory(modulation, esn0_db):
    out = ch.generate(periodic(modulation=modulation, esn0_db=esn0_db), 1024, 256, seed=21)
    symbols = fc.matched_filter(out.received)[:, ::2]
    bits_per_symbol = out.config.bits_per_symbol
    decided = ch.hard_decision(symbols, modulation)[..., :bits_per_symbol]
    errors = int(np.count_nonzero(decided != out.bits[..., :bits_per_symbol]))
    trials = decided.size
    theory = fc.ber_qpsk(esn0_db) if modulation == "qpsk" else fc.ber_16qam(esn0_db)
    low, high = fc.binomial_interval(errors, trials, 0.999)
    assert low <= theory <= high, (errors / trials, theory, low, high)


def test_binomial_interval_closed_form():
    low, high = fc.binomial_interval(0, 1000, 0.95)
    assert low == 0.0
    assert abs(high - (1 - 0.025 ** (1 / 1000))) < 1e-9
    low, high = fc.binomial_interval(100, 10000, 0.99)
    assert low < 0.01 < high
    assert abs(stats.binom.sf(99, 10000, low) - 0.005) < 1e-9
    assert abs(stats.binom.cdf(100, 10000, high) - 0.005) < 1e-9
    assert abs(fc.ber_qpsk(0.0) - fc.qfunc(1.0)) < 1e-15


# pulse shaping


def test_rrc_waveform_is_closed_form_pulse_train():
    out = ch.generate(periodic(), 32, 256, seed=5)
    samples = out.transmitted.shape[1]
    lag = np.arange(samples)
    lag = np.where(lag < samples // 2, lag, lag - samples)
    pulse = ch.rrc_impulse(lag / 2.0, 0.1)
    upsampled = np.zeros((2, samples), dtype=complex)
    upsampled[:, ::2] = out.symbols
    expected = np.fft.ifft(np.fft.fft(upsampled, axis=-1) * np.fft.fft(pulse), axis=-1)
    assert np.max(np.abs(expected - out.transmitted)) < 1e-3


@pytest.mark.parametrize("tau", [0.0, 0.6, 1.3, 1.95])
def test_sampling_phase_places_symbols(tau):
    """Symbol k sits at sample 2k + tau of the received field, through the fibre and the mixer."""
    out = ch.generate(periodic(sampling_phase=tau, dgd_ps=0.0), 32, 256, seed=15)
    for signal in (out.transmitted, out.clean):
        aligned = fc.fractional_advance(fc.matched_filter(signal), tau)[:, ::2]
        assert np.max(np.abs(aligned - out.symbols)) < 1e-9, tau
    assert out.sampling_phase == tau


def test_random_sampling_phase_is_uniform():
    draws = [ch.generate(periodic(sampling_phase=None), 1, 16, seed=seed).sampling_phase for seed in range(400)]
    assert min(draws) >= 0.0 and max(draws) < 2.0
    assert stats.kstest(np.asarray(draws) / 2.0, "uniform").pvalue > 1e-3


def test_rrc_spectrum():
    out = ch.generate(periodic(), 1024, 256, seed=6)
    samples = out.transmitted.shape[1]
    freqs = np.fft.fftfreq(samples, 1.0 / FS)
    density = np.mean(np.abs(np.fft.fft(out.transmitted, axis=-1)) ** 2, axis=0) / samples
    expected = 2.0 * ch.raised_cosine(freqs, 32e9, 0.1)

    # bands of 0.5 GHz hold 2 x 2048 bins, so the mean has 1.6 % rms spread
    edges = np.arange(-17.5e9, 17.5e9 + 1, 0.5e9)
    for low, high in zip(edges[:-1], edges[1:]):
        band = (freqs >= low) & (freqs < high)
        assert abs(density[band].mean() / expected[band].mean() - 1.0) < 0.1, (low, high)

    stop = np.abs(freqs) > 1.1 * 16e9 + 1e6
    assert density[stop].max() < 1e-20
    assert abs(np.mean(np.abs(out.transmitted) ** 2) - 1.0) < 0.02


# fibre


def test_cd_sign_blue_arrives_first():
    cd = 25_000.0
    out = ch.generate(periodic(cd_ps_nm=cd), 256, 256, seed=7)
    samples = out.clean.shape[1]
    freqs = np.fft.fftfreq(samples, 1.0 / FS)
    for centre in (8e9, -8e9):
        band = np.abs(freqs - centre) < 1e9
        sent = np.fft.fft(out.transmitted[0]) * band
        seen = np.fft.fft(out.clean[0]) * band
        correlation = np.abs(np.fft.ifft(seen * np.conj(sent)))
        lag = int(np.argmax(correlation))
        lag = lag if lag < samples // 2 else lag - samples

        # group delay -D L lambda^2 f / c, so for D > 0 higher frequencies arrive first
        expected = -cd * 1e-3 * 1550e-9**2 * centre / ch.SPEED_OF_LIGHT * FS
        assert abs(lag - expected) <= 2, (centre, lag, expected)


@pytest.mark.parametrize(
    "samples_per_word,n,overlap,cd,floor_db,in_band_db",
    [
        (16, 256, 96, 5_300.0, -23.0, -33.0),
        (160, 2048, 448, 25_000.0, -33.0, -40.0),
        (160, 2048, 448, -25_000.0, -33.0, -40.0),
    ],
)
def test_cd_removed_by_overlap_save(samples_per_word, n, overlap, cd, floor_db, in_band_db):
    hop = n - overlap
    config = ch.ChannelConfig(cd_ps_nm=cd, quantize=False, sampling_phase=None)
    out = ch.generate(config, 40 * hop // samples_per_word, samples_per_word, seed=8)
    assert ch.cd_spread_samples(cd) <= overlap + 4

    half = overlap // 2
    skip = slice(3 * hop, None)
    right = fc.cd_compensate(out.clean, n, overlap, cd_ps_nm=cd)
    wrong = fc.cd_compensate(out.clean, n, overlap, cd_ps_nm=-cd)
    reference = out.undispersed[:, : right.shape[1] - half]
    right_db = fc.error_db(right[:, half:][:, skip], reference[:, skip])
    wrong_db = fc.error_db(wrong[:, half:][:, skip], reference[:, skip])
    right_in_band_db = fc.in_band_error_db(right[:, half:][:, skip], reference[:, skip])
    assert right_db < floor_db, right_db
    assert right_in_band_db < in_band_db, right_in_band_db
    assert wrong_db > 0.0, wrong_db


@pytest.mark.parametrize("offset_hz", [3e9, -3e9])
def test_cd_recentred_on_frequency_offset(offset_hz):
    n, overlap, cd = 2048, 448, 25_000.0
    hop = n - overlap
    config = ch.ChannelConfig(cd_ps_nm=cd, freq_offset_hz=offset_hz, quantize=False, sampling_phase=None)
    out = ch.generate(config, 30 * hop // 160, 160, seed=18)
    half = overlap // 2
    skip = slice(3 * hop, None)

    def error(delta_bins):
        result = fc.cd_compensate(out.clean, n, overlap, cd_ps_nm=cd, delta_bins=delta_bins)
        reference = out.undispersed[:, : result.shape[1] - half]
        return fc.in_band_error_db(result[:, half:][:, skip], reference[:, skip], edge=18e9 + abs(offset_hz))

    # the offset in bins re-centres the response on the carrier; without it the
    # output is 38 samples late or early against the reference
    assert error(offset_hz / (FS / n)) < -35.0
    assert error(-offset_hz / (FS / n)) > 0.0
    assert error(0.0) > 0.0


@pytest.mark.parametrize(
    "n,band_start,band_end,edge_lanes",
    [(2048, 463, 563, 76), (256, 58, 70, 12)],
)
def test_matched_filter_table_edges(n, band_start, band_end, edge_lanes):
    distance = np.arange(n // 2 + 1)
    table = np.round(1024.0 * fc.rrc_magnitude(2.0 * distance / n))
    taper = distance[(table > 0) & (table < 1024)]
    assert (taper[0], taper[-1], taper.size) == (band_start, band_end, band_end - band_start + 1)
    assert np.all(table[:band_start] == 1024) and np.all(table[band_end + 1 :] == 0)

    # A is the square root of the raised-cosine taper
    u = np.linspace(0.0, 0.7, 7001)
    assert np.max(np.abs(fc.rrc_magnitude(u) ** 2 - ch.raised_cosine(u, 1.0, 0.1))) < 1e-12

    # lanes that the band can reach while |delta| <= 3 GHz
    reach = 3 * n // 64
    centred = fc.centred_bins(n).reshape(-1, 8)
    edge = np.any((np.abs(centred) >= band_start - reach) & (np.abs(centred) <= band_end + reach), axis=1)
    assert np.count_nonzero(edge) == edge_lanes


def whole_record_matched_filter(signal, offset_hz):
    freqs = np.fft.fftfreq(signal.shape[-1], 1.0 / FS)
    return np.fft.ifft(np.fft.fft(signal, axis=-1) * fc.rrc_magnitude((freqs - offset_hz) / 32e9), axis=-1)


@pytest.mark.parametrize(
    "samples_per_word,n,overlap,cd,offset_hz,floor_db",
    [
        (16, 256, 96, 5_300.0, 0.0, -35.0),
        (16, 256, 96, 5_300.0, -3e9, -35.0),
        (160, 2048, 448, 25_000.0, 3e9, -50.0),
        (160, 2048, 448, -25_000.0, -3e9, -50.0),
    ],
)
def test_matched_cd_response_is_matched_filter(samples_per_word, n, overlap, cd, offset_hz, floor_db):
    hop = n - overlap
    config = ch.ChannelConfig(cd_ps_nm=cd, freq_offset_hz=offset_hz, quantize=False, sampling_phase=None)
    out = ch.generate(config, 40 * hop // samples_per_word, samples_per_word, seed=8)
    half = overlap // 2
    skip = slice(3 * hop, None)

    def error(delta_bins):
        result = fc.cd_compensate(out.clean, n, overlap, cd_ps_nm=cd, delta_bins=delta_bins, matched=True)
        reference = whole_record_matched_filter(out.undispersed, offset_hz)[:, : result.shape[1] - half]
        return fc.error_db(result[:, half:][:, skip], reference[:, skip])

    # the taper shortens the response, so the whole error, not only the
    # in-band part, falls below that of the dispersion alone
    assert error(offset_hz / (FS / n)) < floor_db
    if offset_hz:
        assert error(0.0) > -15.0


def test_overlap_save_framing():
    n, overlap = 256, 96
    hop = n - overlap
    rng = np.random.default_rng(9)
    signal = rng.standard_normal(10 * hop) + 1j * rng.standard_normal(10 * hop)
    identity = fc.overlap_save(signal, np.ones(n, dtype=complex), overlap)
    expected = np.concatenate([np.zeros(overlap // 2), signal])[: identity.size]
    assert np.allclose(identity, expected)

    delay = np.exp(-2j * np.pi * fc.centred_bins(n) * 7 / n)
    delayed = fc.overlap_save(signal, delay, overlap)
    assert np.allclose(delayed[hop:], np.concatenate([np.zeros(overlap // 2 + 7), signal])[hop : delayed.size])


def test_cd_beta_matches_scale_register():
    # CD_SCALE resets to lambda^2 fs^2 / (2 c N^2) per ps/nm in 2^-52 turn per bin^2
    assert round(fc.cd_beta(1.0, 2048) * 2**52) == 17_622_703
    assert abs(fc.cd_beta(1.0, 256) * 2**52 - 17_622_703 * 64) < 64


def test_dgd_delays_principal_states():
    out = ch.generate(periodic(dgd_ps=20.0), 64, 256, seed=10)
    half = 20e-12 * FS / 2.0
    expected = np.array(
        [fc.fractional_advance(out.transmitted[:1], -half)[0], fc.fractional_advance(out.transmitted[1:], half)[0]]
    )
    assert np.max(np.abs(out.clean - expected)) < 1e-9


def test_polarization_rotation_is_unitary_and_turns():
    out = ch.generate(periodic(rotation_rad_s=50e3 * 1e4, random_polarization=True, dgd_ps=20.0), 64, 256, seed=12)
    power_in = np.sum(np.abs(out.transmitted) ** 2, axis=0)
    power_out = np.sum(np.abs(out.clean) ** 2, axis=0)
    assert abs(np.mean(power_out) - np.mean(power_in)) < 1e-9
    rotation = out.jones["rotation"]
    angle = np.unwrap(np.arctan2(rotation[1, 0], rotation[0, 0]))
    slope = (angle[-1] - angle[0]) / (angle.size - 1) * FS
    assert abs(slope / (50e3 * 1e4) - 1.0) < 1e-9
    for matrix in (out.jones["in"], out.jones["out"]):
        assert np.allclose(matrix @ matrix.conj().T, np.eye(2))


# lasers


def test_frequency_offset():
    out = ch.generate(periodic(freq_offset_hz=3e9), 16, 256, seed=13)
    phase = np.unwrap(np.angle(out.clean[0] * np.conj(out.transmitted[0])))
    slope = np.polyfit(np.arange(phase.size), phase, 1)[0]
    assert abs(slope * FS / (2 * np.pi) - 3e9) < 1e3


def test_phase_step():
    out = ch.generate(periodic(phase_steps=((1000, np.pi / 2), (3001, -np.pi / 4))), 16, 256, seed=16)
    phase = np.angle(out.clean[0] * np.conj(out.transmitted[0]))
    expected = np.where(np.arange(phase.size) >= 1000, np.pi / 2, 0.0)
    expected -= np.where(np.arange(phase.size) >= 3001, np.pi / 4, 0.0)
    assert np.max(np.abs(np.angle(np.exp(1j * (phase - expected))))) < 1e-9


def test_phase_noise_variance_growth():
    linewidth = 100e3
    out = ch.generate(periodic(linewidth_hz=linewidth), 4096, 256, seed=14)
    combined = np.unwrap(np.angle(out.clean[0] * np.conj(out.transmitted[0])))
    for lag in (1, 16, 256):
        for phase, lasers in ((out.phase_tx, 1), (out.phase_lo, 1), (combined, 2)):
            steps = phase[lag:] - phase[:-lag]
            expected = 2 * np.pi * linewidth * lasers * lag / FS

            # about samples/lag independent increments, 5 sigma of the variance estimate
            tolerance = 5 * np.sqrt(2.0 * lag / steps.size)
            assert abs(np.var(steps) / expected - 1.0) < tolerance, (lag, lasers, np.var(steps) / expected)


# front end and adc


def impaired_frontend(**extra):
    return ch.ChannelConfig(
        dc_offset_lsb=(6.0, -4.0, 3.0, -5.0),
        skew_samples=(0.3, -0.2, 0.1, -0.25),
        iq_gain=(1.12, 0.9),
        iq_phase_deg=(6.0, -5.0),
        **extra,
    )


def test_frontend_impairments_undone_by_gram_schmidt():
    config = impaired_frontend(quantize=False, esn0_db=20.0)
    out = ch.generate(config, 256, 256, seed=15)
    lanes = ch.adc_to_lanes(out.adc)
    ideal = (out.lanes_ideal[0::2] + 1j * out.lanes_ideal[1::2]) * out.lsb_per_unit
    inner = slice(1024, -1024)

    corrected = fc.frontend(lanes, skew=config.skew_samples)
    corrected_db = fc.error_db(corrected[:, inner], ideal[:, inner])
    raw = lanes[0::2] + 1j * lanes[1::2]
    raw_db = fc.error_db(raw[:, inner], ideal[:, inner])
    assert corrected_db < -35.0, corrected_db
    assert raw_db > -20.0, raw_db

    # firmware coefficients from the moments agree with the direct projection
    i, q = fc.deskew(fc.remove_dc(lanes), config.skew_samples)[2:]
    a, b, c = fc.gram_schmidt_coefficients(*fc.iq_statistics(i, q))
    q_out = b * q + c * i
    assert abs(np.mean(a * i * q_out)) < 1e-9 * np.mean(i * i)
    assert abs(np.mean(q_out * q_out) / np.mean((a * i) ** 2) - 1.0) < 1e-12


def test_adc_format_and_clipping():
    words, per_word = 8, 16
    out = ch.generate(ch.ChannelConfig(esn0_db=15.0, adc_clip_rms=1.5), words, per_word, seed=16)
    assert out.adc.shape == (words, 4, per_word) and out.adc.dtype == np.int8
    lanes = ch.adc_to_lanes(out.adc).astype(float)
    scaled = out.lanes * out.lsb_per_unit
    inside = np.abs(scaled) < 127
    assert np.all(np.abs(lanes[inside] - scaled[inside]) <= 0.5 + 1e-9)
    assert np.all(lanes[scaled >= 127.5] == 127) and np.all(lanes[scaled < -128.5] == -128)
    assert np.any(lanes == 127) and np.any(lanes == -128)
    assert np.allclose(out.lanes_ideal[0], out.received[0].real)
    assert np.allclose(out.lanes_ideal[3], out.received[1].imag)

    word = out.adc[2]
    packed = ch.pack_adc_word(word)
    for lane in range(4):
        for sample in (0, 5, per_word - 1):
            value = (packed >> ((lane * per_word + sample) * 8)) & 0xFF
            assert value == (int(word[lane, sample]) & 0xFF)


def test_reference_channel_fields():
    config = ch.reference_channel("16qam", esn0_db=16.0)
    assert config.cd_ps_nm == 25_000.0 and config.dgd_ps == 20.0
    assert config.rotation_rad_s == 50e3 and config.freq_offset_hz == 150e6
    assert config.linewidth_hz == 100e3 and config.sampling_phase is None
    out = ch.generate(config, 20, 160, seed=17)
    assert 0.0 <= out.sampling_phase < 2.0
    assert round(ch.max_cd_for_overlap(96)) == 5317
    assert round(ch.max_cd_for_overlap(448)) == 24815
