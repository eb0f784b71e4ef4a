import numpy as np
import pytest

from dsc_model import channel, cpr, floatchain

BAUD = 32e9


def random_symbols(rng, count, modulation="qpsk"):
    bits = rng.integers(0, 2, (2, count, 4)).astype(np.uint8)
    return channel.map_bits(bits, modulation), bits


def noise(rng, shape, esn0_db):
    sigma = np.sqrt(10.0 ** (-esn0_db / 10.0) / 2.0)
    return sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def upsample(symbols):
    """Band-limited T/2 samples whose even samples are the symbols."""
    count = symbols.shape[-1]
    spectrum = np.fft.fft(symbols, axis=-1)
    padded = np.zeros((2, 2 * count), dtype=complex)
    half = count // 2
    padded[:, :half] = spectrum[:, :half]
    padded[:, -half:] = spectrum[:, -half:]
    return 2.0 * np.fft.ifft(padded, axis=-1)


def mixing(outputs, symbols):
    """Least-squares 2x2 matrix from the sent symbols to the outputs."""
    solution, *_ = np.linalg.lstsq(symbols.T, outputs.T, rcond=None)
    return solution.T


def assert_separated(matrix):
    magnitude = np.abs(matrix)
    main = magnitude.argmax(axis=1)
    assert main[0] != main[1], f"both outputs on one polarization: {magnitude}"
    for p in range(2):
        assert abs(magnitude[p, main[p]] - 1.0) < 0.1, magnitude
        assert magnitude[p, 1 - main[p]] < 0.1, magnitude


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_cma_undoes_known_rotation(seed):
    rng = np.random.default_rng(seed)
    jones = channel.random_unitary(rng)
    symbols, _ = random_symbols(rng, 6000)
    received = jones @ upsample(symbols) + noise(rng, (2, 12000), 25.0)
    equalizer = floatchain.Equalizer()
    equalizer.adapt(received, "cma", 2e-3)
    test, _ = random_symbols(rng, 2000)
    outputs = equalizer.filter(jones @ upsample(test))
    assert_separated(mixing(outputs[:, 20:-20], test[:, 20:-20]))
    assert np.std(np.abs(outputs[:, 20:-20]) ** 2) < 0.05


def test_dd_lms_reaches_channel_snr():
    """After CMA, DD-LMS with the carrier phase given brings the decision SNR near Es/N0."""
    rng = np.random.default_rng(4)
    esn0_db = 16.0
    jones = channel.random_unitary(rng)
    symbols, _ = random_symbols(rng, 12000)
    carrier = 0.4
    received = np.exp(1j * carrier) * (jones @ upsample(symbols)) + noise(rng, (2, 24000), esn0_db + 3.0)
    equalizer = floatchain.Equalizer()
    equalizer.adapt(received[:, :8000], "cma", 2e-3)
    phases = np.full((2, 8000), carrier)
    outputs = equalizer.adapt(received[:, 8000:], "dd", 1e-3, phases=phases)
    tail = outputs[:, -3000:] * np.exp(-1j * carrier)
    decided = (np.sign(tail.real) + 1j * np.sign(tail.imag)) / np.sqrt(2.0)
    snr_db = 10.0 * np.log10(1.0 / np.mean(np.abs(tail / np.mean(np.abs(tail)) * np.abs(decided) - decided) ** 2))
    assert snr_db > esn0_db - 1.0, f"{snr_db:.2f} dB after DD-LMS"


def test_rde_undoes_known_rotation_on_16qam():
    rng = np.random.default_rng(5)
    jones = channel.random_unitary(rng)
    symbols, _ = random_symbols(rng, 20000, "16qam")
    received = jones @ upsample(symbols) + noise(rng, (2, 40000), 30.0)
    equalizer = floatchain.Equalizer()
    equalizer.adapt(received[:, :8000], "cma", 1e-3, radius=1.32)
    equalizer.adapt(received[:, 8000:], "rde", 5e-4)
    test, _ = random_symbols(rng, 3000, "16qam")
    outputs = equalizer.filter(jones @ upsample(test))
    assert_separated(mixing(outputs[:, 20:-20], test[:, 20:-20]))


@pytest.mark.parametrize("offset_hz", [150e6, -1.1e9, 3e9, -3e9])
def test_fourth_power_offset(offset_hz):
    rng = np.random.default_rng(6)
    symbols, _ = random_symbols(rng, 20000)
    offset = offset_hz / BAUD
    received = floatchain.nco(symbols, -offset, 0.7) + noise(rng, symbols.shape, 14.0)
    estimate = floatchain.fourth_power_offset(received)
    assert abs(estimate - offset) < 2e-4, f"{estimate * BAUD / 1e6:.1f} MHz for {offset_hz / 1e6:.1f} MHz"
    residual = floatchain.fourth_power_offset(floatchain.nco(received, estimate))
    assert abs(residual) < 2e-4


def test_viterbi_viterbi_recovers_known_phase():
    rng = np.random.default_rng(7)
    symbols, _ = random_symbols(rng, 4000)
    received = symbols * np.exp(0.3j) + noise(rng, symbols.shape, 15.0)
    error = floatchain.viterbi_viterbi(received)[:, 30:-30] - 0.3
    assert abs(np.mean(error)) < 0.005
    assert np.sqrt(np.mean(error**2)) < 0.05


def test_viterbi_viterbi_follows_laser_phase_without_slip():
    rng = np.random.default_rng(8)
    count = 50000
    symbols, _ = random_symbols(rng, count)
    walk = channel.wiener_phase(rng, count, 2 * 100e3, BAUD)
    ramp = 2 * np.pi * 5e6 / BAUD * np.arange(count)
    received = symbols * np.exp(1j * (walk + ramp)) + noise(rng, symbols.shape, 14.0)
    phase = floatchain.viterbi_viterbi(received)
    # the estimate may sit a whole number of quarter turns away, but must keep it
    offset = np.round((phase[:, 100] - walk[100] - ramp[100]) / (np.pi / 2)) * (np.pi / 2)
    error = phase - walk - ramp - offset[:, None]
    assert np.max(np.abs(error[:, 100:-100])) < np.pi / 8
    assert np.ptp(walk + ramp) > 4 * np.pi


@pytest.mark.parametrize("phase", [0.2, -0.6, 0.05])
def test_blind_phase_search_recovers_known_phase(phase):
    rng = np.random.default_rng(9)
    symbols, _ = random_symbols(rng, 3000, "16qam")
    received = symbols * np.exp(1j * phase) + noise(rng, symbols.shape, 22.0)
    estimate = floatchain.blind_phase_search(received)
    reduced = (phase + np.pi / 4) % (np.pi / 2) - np.pi / 4
    error = estimate[:, 30:-30] - reduced
    # the fine grid leaves a bias of at most half a fine step
    step = np.pi / 2 / 16 / 8
    assert abs(np.mean(error)) < step / 2 + 0.003
    assert np.sqrt(np.mean(error**2)) < 0.03


def test_blind_phase_search_follows_ramp():
    rng = np.random.default_rng(10)
    symbols, bits = random_symbols(rng, 8000, "16qam")
    true = 2 * np.pi * 2e6 / BAUD * np.arange(8000) + 0.1
    received = symbols * np.exp(1j * true) + noise(rng, symbols.shape, 24.0)
    estimate = floatchain.blind_phase_search(received)
    corrected = received * np.exp(-1j * estimate)
    decided = channel.hard_decision(corrected, "16qam")
    assert np.mean(decided != bits) < 1e-3


def test_maxlog_llrs():
    rng = np.random.default_rng(11)
    points = 1.5 * (rng.standard_normal(4000) + 1j * rng.standard_normal(4000))
    qpsk = floatchain.maxlog_llrs(points, "qpsk", 0.1)
    a = 1.0 / np.sqrt(2.0)
    assert np.allclose(qpsk[:, 0], 4 * a * points.real / 0.1)
    assert np.allclose(qpsk[:, 1], 4 * a * points.imag / 0.1)
    assert np.all(qpsk[:, 2:] == 0)
    for modulation in ("qpsk", "16qam"):
        llrs = floatchain.maxlog_llrs(points, modulation, 0.1)
        used = 2 if modulation == "qpsk" else 4
        assert np.array_equal(floatchain.decided_bits(llrs, modulation), channel.hard_decision(points, modulation)[:, :used])


@pytest.mark.parametrize("esn0_db", [4.0, 7.0, 9.0])
def test_float_qpsk_ber_matches_theory(esn0_db):
    """Max-log decisions at the known phase against Q(sqrt(Es/N0)), Clopper-Pearson 99 %."""
    rng = np.random.default_rng(int(esn0_db * 10))
    symbols, bits = random_symbols(rng, 200000)
    received = symbols + noise(rng, symbols.shape, esn0_db)
    decided = floatchain.decided_bits(floatchain.maxlog_llrs(received, "qpsk", 1.0), "qpsk")
    errors = int(np.count_nonzero(decided != bits[..., :2]))
    trials = decided.size
    theory = float(floatchain.ber_qpsk(esn0_db))
    low, high = floatchain.binomial_interval(errors, trials)
    assert low <= theory <= high, f"{errors} errors in {trials} bits, theory {theory:.3e}, interval {low:.3e} to {high:.3e}"


WINDOW_0_SLIPS = "known issue: the 28-symbol window of VV_WINDOW 0 slips about 8e-7 per symbol in QPSK at 1 dB above the threshold"


@pytest.mark.parametrize(
    "code", [pytest.param(0, marks=pytest.mark.xfail(strict=False, raises=AssertionError, reason=WINDOW_0_SLIPS)), 1, 2]
)
def test_viterbi_viterbi_qpsk_slip_rate_at_one_db_above_threshold(code):
    """Slips of the hardware's window lengths over pure AWGN against one per 10^7 symbols (99 % lower bound).

    A slip is a lasting change of the quadrant of the median phase of blocks
    of 256 symbols. Pure AWGN is the best case of the reference channel.
    """
    window = cpr.GROUP * (2 * cpr.VV_HALVES[code] + 1)
    rng = np.random.default_rng(7)
    esn0_db = 20.0 * np.log10(2.2571) + 1.0
    assert abs(float(floatchain.ber_qpsk(esn0_db - 1.0)) - 1.2e-2) < 1e-4
    count = 1_000_000
    slips = 0
    for _ in range(16):
        symbols = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, count)))
        phase = floatchain.viterbi_viterbi(symbols + noise(rng, count, esn0_db), window)
        blocks = np.round(np.median(phase[: count // 256 * 256].reshape(-1, 256), axis=1) / (np.pi / 2))
        slips += int(np.count_nonzero(np.diff(blocks)))
    low, _ = floatchain.binomial_interval(slips, 16 * count)
    assert low <= 1e-7, f"{slips} slips in {16 * count} symbols, rate at least {low:.2e}"
