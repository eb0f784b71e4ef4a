"""Reference channel: transmitter, fibre, lasers, receiver front end and ADC."""

import bisect
import itertools
from dataclasses import dataclass, field, replace

import numpy as np

SPEED_OF_LIGHT = 299_792_458.0
LANES = ("XI", "XQ", "YI", "YQ")


@dataclass
class ChannelConfig:
    """Every impairment is off at its zero value."""

    modulation: str = "qpsk"
    symbol_rate: float = 32e9
    samples_per_symbol: int = 2
    rolloff: float = 0.1

    # fibre
    cd_ps_nm: float = 0.0
    wavelength: float = 1550e-9
    dgd_ps: float = 0.0
    rotation_rad_s: float = 0.0
    random_polarization: bool = False

    # lasers
    freq_offset_hz: float = 0.0
    linewidth_hz: float = 0.0
    # (record sample, radians): the received phase steps by that much from
    # that sample on, as a cycle slip of the carrier would
    phase_steps: tuple = ()

    # noise, None for a noiseless channel
    esn0_db: float = None

    # receiver timing in samples, None draws it uniformly over one symbol
    sampling_phase: float = 0.0

    # receiver front end
    dc_offset_lsb: tuple = (0.0, 0.0, 0.0, 0.0)
    skew_samples: tuple = (0.0, 0.0, 0.0, 0.0)
    iq_gain: tuple = (1.0, 1.0)
    iq_phase_deg: tuple = (0.0, 0.0)

    # adc, clipping level as a multiple of the nominal rms of one lane
    adc_bits: int = 8
    adc_clip_rms: float = 4.0
    quantize: bool = True

    # symbols generated beyond each end of the record and cut away, so the
    # record is a linear segment; zero keeps the record exactly periodic
    guard_symbols: int = 1024

    @property
    def sample_rate(self):
        return self.symbol_rate * self.samples_per_symbol

    @property
    def bits_per_symbol(self):
        return {"qpsk": 2, "16qam": 4}[self.modulation]


def reference_channel(modulation="qpsk", esn0_db=None, **changes):
    """The reference channel of the targets; keyword arguments override fields."""
    config = ChannelConfig(
        modulation=modulation,
        cd_ps_nm=25_000.0,
        dgd_ps=20.0,
        rotation_rad_s=50e3,
        random_polarization=True,
        freq_offset_hz=150e6,
        linewidth_hz=100e3,
        esn0_db=esn0_db,
        sampling_phase=None,
    )
    return replace(config, **changes)


@dataclass
class ChannelOutput:
    config: ChannelConfig
    adc: np.ndarray
    symbols: np.ndarray
    bits: np.ndarray
    transmitted: np.ndarray
    clean: np.ndarray
    undispersed: np.ndarray
    received: np.ndarray
    lanes: np.ndarray
    lanes_ideal: np.ndarray
    phase_tx: np.ndarray
    phase_lo: np.ndarray
    sampling_phase: float
    lsb_per_unit: float
    jones: dict = field(default_factory=dict)


# constellations


def map_bits(bits, modulation):
    """Gray map bits (..., 4) in LLR word order to unit-energy symbols.

    Bit 0 and 1 are the in-phase and quadrature sign bits (0 for a positive
    component), bit 2 and 3 the amplitude bits of 16QAM (0 for the inner level).
    """
    sign_i = 1.0 - 2.0 * bits[..., 0]
    sign_q = 1.0 - 2.0 * bits[..., 1]
    if modulation == "qpsk":
        return (sign_i + 1j * sign_q) / np.sqrt(2.0)
    level_i = sign_i * (1.0 + 2.0 * bits[..., 2])
    level_q = sign_q * (1.0 + 2.0 * bits[..., 3])
    return (level_i + 1j * level_q) / np.sqrt(10.0)


def hard_decision(symbols, modulation):
    """Nearest-point Gray bits (..., 4) of unit-energy symbols."""
    bits = np.zeros(symbols.shape + (4,), dtype=np.uint8)
    bits[..., 0] = symbols.real < 0
    bits[..., 1] = symbols.imag < 0
    if modulation == "16qam":
        threshold = 2.0 / np.sqrt(10.0)
        bits[..., 2] = np.abs(symbols.real) > threshold
        bits[..., 3] = np.abs(symbols.imag) > threshold
    return bits


def llr_word_bits(bits, symbols_per_word):
    """Arrange bits (2, K, 4) as LLR words (W, 2 * symbols_per_word, 4), X then Y."""
    words = bits.shape[1] // symbols_per_word
    trimmed = bits[:, : words * symbols_per_word]
    shaped = trimmed.reshape(2, words, symbols_per_word, 4)
    return np.concatenate([shaped[0], shaped[1]], axis=1)


# pulse shaping


def raised_cosine(freqs, symbol_rate, rolloff):
    """Raised-cosine spectrum, 1 in the passband."""
    f = np.abs(freqs)
    low = (1.0 - rolloff) * symbol_rate / 2.0
    high = (1.0 + rolloff) * symbol_rate / 2.0
    response = np.zeros_like(f)
    response[f <= low] = 1.0
    edge = (f > low) & (f < high)
    response[edge] = 0.5 * (1.0 + np.cos(np.pi / (rolloff * symbol_rate) * (f[edge] - low)))
    return response


def rrc_response(freqs, symbol_rate, rolloff, samples_per_symbol=2):
    """Transmit RRC filter, scaled so unit-energy symbols give unit sample power."""
    return samples_per_symbol * np.sqrt(raised_cosine(freqs, symbol_rate, rolloff))


def rrc_impulse(t, rolloff):
    """Closed-form RRC pulse of unit energy per symbol period, t in symbol periods."""
    t = np.asarray(t, dtype=float)
    b = rolloff
    h = np.empty_like(t)
    zero = np.isclose(t, 0.0)
    special = np.isclose(np.abs(4.0 * b * t), 1.0)
    rest = ~(zero | special)
    tr = t[rest]
    h[rest] = (np.sin(np.pi * tr * (1 - b)) + 4 * b * tr * np.cos(np.pi * tr * (1 + b))) / (
        np.pi * tr * (1 - (4 * b * tr) ** 2)
    )
    h[zero] = 1 - b + 4 * b / np.pi
    h[special] = (b / np.sqrt(2)) * (
        (1 + 2 / np.pi) * np.sin(np.pi / (4 * b)) + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b))
    )
    return h


# fibre and lasers


def cd_response(freqs, cd_ps_nm, wavelength=1550e-9):
    """Fibre dispersion in numpy.fft's sign convention, exp(+j pi D L lambda^2 f^2 / c)."""
    dl = cd_ps_nm * 1e-3
    return np.exp(1j * np.pi * dl * wavelength**2 * freqs**2 / SPEED_OF_LIGHT)


def cd_spread_samples(cd_ps_nm, symbol_rate=32e9, rolloff=0.1, sample_rate=64e9, wavelength=1550e-9):
    """Delay spread of the occupied band (1 + rolloff) Rs, in samples."""
    bandwidth = (1.0 + rolloff) * symbol_rate
    return abs(cd_ps_nm) * 1e-3 * wavelength**2 * bandwidth / SPEED_OF_LIGHT * sample_rate


def max_cd_for_overlap(overlap, **kwargs):
    """Largest |D L| in ps/nm whose delay spread fits in the overlap."""
    return overlap / cd_spread_samples(1.0, **kwargs)


def random_unitary(rng):
    """Haar-distributed 2x2 unitary."""
    z = (rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2))) / np.sqrt(2.0)
    q, r = np.linalg.qr(z)
    d = np.diag(r)
    return q * (d / np.abs(d))


def wiener_phase(rng, samples, linewidth_hz, sample_rate):
    """Laser phase, a random walk with increment variance 2 pi dv / fs."""
    if linewidth_hz == 0.0:
        return np.zeros(samples)
    steps = rng.standard_normal(samples) * np.sqrt(2.0 * np.pi * linewidth_hz / sample_rate)
    return np.cumsum(steps) + rng.uniform(-np.pi, np.pi)


def rotation_matrix(theta):
    """Rotating Jones matrices (2, 2, M) for angles theta (M)."""
    c, s = np.cos(theta), np.sin(theta)
    return np.array([[c, -s], [s, c]])


def apply_jones(matrix, signal):
    """Apply a fixed (2, 2) or per-sample (2, 2, M) Jones matrix to (2, M)."""
    if matrix.ndim == 2:
        return matrix @ signal
    return np.einsum("ijm,jm->im", matrix, signal)


def fractional_delay_real(lanes, delays):
    """Delay each real row of lanes (L, M) by delays[l] samples, periodically."""
    freqs = np.fft.rfftfreq(lanes.shape[-1])
    spectrum = np.fft.rfft(lanes, axis=-1)
    spectrum *= np.exp(-2j * np.pi * freqs[None, :] * np.asarray(delays, dtype=float)[:, None])
    return np.fft.irfft(spectrum, n=lanes.shape[-1], axis=-1)


def iq_imbalance(field_pol, gain, phase_deg):
    """Hybrid imbalance: I kept, Q scaled by gain with its axis turned by phase."""
    phi = np.deg2rad(phase_deg)
    i = field_pol.real
    q = gain * (field_pol.imag * np.cos(phi) - field_pol.real * np.sin(phi))
    return i, q


# channel


# transforms longer than this are split into rows, so a long record needs
# no Bluestein plan of its own length (several times the record in memory)
LONG_FFT = 1 << 23
CHUNK = 1 << 20


def _transform(x, inverse=False, out=None):
    """numpy.fft.fft or ifft of a 1-D array, which may be overwritten.

    Up to LONG_FFT points this is numpy.fft itself. A longer one is done in
    four steps over its power-of-two factor, which agrees with numpy.fft to
    rounding and holds little more than the input and the output.
    """
    n = x.size
    out = np.empty(n, dtype=complex) if out is None else out
    rows = min(n & -n, 1 << 10)
    if n <= LONG_FFT or rows < 16:
        out[:] = np.fft.ifft(x) if inverse else np.fft.fft(x)
        return out
    target = out
    if np.shares_memory(x, out):
        out = np.empty(n, dtype=complex)
    columns = n // rows
    grid = x.reshape(rows, columns)
    sign = 1.0 if inverse else -1.0
    step = 1 << 14
    # unscaled inner transforms, one division by n at the end
    transform = (lambda a, axis=-1: np.fft.ifft(a, axis=axis, norm="forward")) if inverse else np.fft.fft

    # length-rows transforms down the columns
    for begin in range(0, columns, step):
        part = grid[:, begin : begin + step]
        part[:] = transform(part, axis=0)

    # twiddles and length-columns transforms along the rows
    index = np.arange(columns)
    for row in range(rows):
        grid[row] *= np.exp(sign * 2j * np.pi * (row * index) / n)
        grid[row] = transform(grid[row])

    # output k = row + rows * column
    view = out.reshape(columns, rows)
    for begin in range(0, columns, step):
        view[begin : begin + step] = grid[:, begin : begin + step].T
    if inverse:
        out /= n
    if out is not target:
        target[:] = out
    return target


def _fibre(spectrum_in, freqs, config, cd_ps_nm, delay_samples, jones_in, jones_out, out=None):
    """Fibre response applied to the spectra (2, M), then both rows back to time.

    The response is applied in chunks of frequency. ``out`` may be
    ``spectrum_in`` itself.
    """
    out = np.empty_like(spectrum_in) if out is None else out
    for begin in range(0, freqs.size, CHUNK):
        band = slice(begin, begin + CHUNK)
        f = freqs[band]
        spectrum = spectrum_in[:, band] * cd_response(f, cd_ps_nm, config.wavelength)[None, :]
        spectrum *= np.exp(-2j * np.pi * f * delay_samples / config.sample_rate)[None, :]
        spectrum = jones_in @ spectrum
        half = np.pi * f * config.dgd_ps * 1e-12
        spectrum = np.array([spectrum[0] * np.exp(-1j * half), spectrum[1] * np.exp(1j * half)])
        out[:, band] = jones_out @ spectrum
    for pol in range(2):
        _transform(out[pol], inverse=True, out=out[pol])
    return out


class _NormalRows:
    """rng.standard_normal((rows, length)) handed out in column chunks.

    The generator is first run past the whole draw, saving its state at the
    start of every row, so each row can be drawn in step with the others and
    the caller's generator ends where one whole draw would leave it.
    """

    def __init__(self, rng, rows, length):
        self.generators = []
        for _ in range(rows):
            state = rng.bit_generator.state
            bits = type(rng.bit_generator)()
            bits.state = state
            self.generators.append(np.random.Generator(bits))
            for begin in range(0, length, CHUNK):
                rng.standard_normal(min(CHUNK, length - begin))

    def take(self, count):
        return np.array([generator.standard_normal(count) for generator in self.generators])


def generate(config, words, samples_per_word, seed=0, lanes_only=False):
    """Run the channel for words ADC words of samples_per_word samples per lane.

    Sample n of the record is sample n % samples_per_word of word
    n // samples_per_word, and symbol k sits at sample 2k + sampling_phase.

    With ``lanes_only`` the output holds the ADC codes, the sampling phase
    and the scale alone, and every other array is None. The codes are the
    same, and a record of 200,000 full-size words fits in about 3 GB.
    """
    rng = np.random.default_rng(seed)
    sps = config.samples_per_symbol
    fs = config.sample_rate
    samples = words * samples_per_word
    if samples % sps:
        raise ValueError("record must hold a whole number of symbols")
    guard = config.guard_symbols
    kept_symbols = samples // sps
    total_symbols = kept_symbols + 2 * guard
    total = total_symbols * sps
    keep = slice(guard * sps, guard * sps + samples)
    kept_sym = slice(guard, guard + kept_symbols)

    # symbols
    bits = np.zeros((2, total_symbols, 4), dtype=np.uint8)
    bits[..., : config.bits_per_symbol] = rng.integers(
        0, 2, (2, total_symbols, config.bits_per_symbol), dtype=np.uint8
    )
    symbols = map_bits(bits, config.modulation)
    if lanes_only:
        bits = None

    # transmitter
    freqs = np.fft.fftfreq(total, 1.0 / fs)
    shaping = rrc_response(freqs, config.symbol_rate, config.rolloff, sps)
    shaped = np.empty((2, total), dtype=complex)
    for pol in range(2):
        upsampled = np.zeros(total, dtype=complex)
        upsampled[::sps] = symbols[pol]
        _transform(upsampled, out=shaped[pol])
        shaped[pol] *= shaping
    del upsampled, shaping
    if lanes_only:
        symbols = None
    phase_tx = wiener_phase(rng, total, config.linewidth_hz, fs)
    tx_spectrum = shaped if lanes_only else np.empty_like(shaped)
    for pol in range(2):
        wave = _transform(shaped[pol] if lanes_only else shaped[pol].copy(), inverse=True)
        for begin in range(0, total, CHUNK):
            wave[begin : begin + CHUNK] *= np.exp(1j * phase_tx[begin : begin + CHUNK])
        _transform(wave, out=tx_spectrum[pol])
    del wave
    if lanes_only:
        phase_tx = None

    # fibre
    if config.sampling_phase is None:
        sampling_phase = float(rng.uniform(0.0, sps))
    else:
        sampling_phase = float(config.sampling_phase)
    delay = sampling_phase
    if config.random_polarization:
        jones_in, jones_out = random_unitary(rng), random_unitary(rng)
    else:
        jones_in, jones_out = np.eye(2, dtype=complex), np.eye(2, dtype=complex)
    fibre_flat = None
    if not lanes_only:
        fibre_flat = _fibre(tx_spectrum, freqs, config, 0.0, delay, jones_in, jones_out)
        # reference transmit waveform at the receiver's sampling instants
        transmitted = np.fft.ifft(shaped * np.exp(-2j * np.pi * freqs * delay / fs)[None, :], axis=-1)
    fibre_out = _fibre(tx_spectrum, freqs, config, config.cd_ps_nm, delay, jones_in, jones_out, out=tx_spectrum)
    del freqs, shaped, tx_spectrum

    # polarization rotation, local oscillator and noise
    start = rng.uniform(0.0, 2.0 * np.pi) if config.random_polarization else 0.0
    phase_lo = wiener_phase(rng, total, config.linewidth_hz, fs)
    for sample, radians in config.phase_steps:
        phase_lo[guard * sps + int(sample) :] -= radians
    noise = None
    if config.esn0_db is not None:
        sigma2 = sps / 10.0 ** (config.esn0_db / 10.0)
        noise = _NormalRows(rng, 4, total)

    # receiver front end, chunk by chunk
    skewed = any(config.skew_samples)
    span = slice(0, total) if skewed or not lanes_only else keep
    lanes = np.empty((4, span.stop - span.start))
    if not lanes_only:
        clean = np.empty((2, total), dtype=complex)
        undispersed = np.empty((2, total), dtype=complex)
        received = np.empty((2, total), dtype=complex)
        lanes_ideal = np.empty((4, total))
        rotation_kept = np.empty((2, 2, samples))
    for begin in range(0, total, CHUNK):
        end = min(begin + CHUNK, total)
        if lanes_only and (end <= span.start or begin >= span.stop):
            if noise is not None:
                noise.take(end - begin)
            continue
        t = np.arange(begin, end) / fs
        rotation = rotation_matrix(start + config.rotation_rad_s * t)
        mixer = np.exp(1j * (2.0 * np.pi * config.freq_offset_hz * t - phase_lo[begin:end]))[None, :]
        clean_part = apply_jones(rotation, fibre_out[:, begin:end]) * mixer
        received_part = clean_part.copy()
        if noise is not None:
            normals = noise.take(end - begin)
            received_part += (normals[:2] + 1j * normals[2:]) * np.sqrt(sigma2 / 2.0)
        low, high = max(begin, span.start), min(end, span.stop)
        for pol in range(2):
            i, q = iq_imbalance(received_part[pol], config.iq_gain[pol], config.iq_phase_deg[pol])
            lanes[2 * pol, low - span.start : high - span.start] = i[low - begin : high - begin]
            lanes[2 * pol + 1, low - span.start : high - span.start] = q[low - begin : high - begin]
        if not lanes_only:
            clean[:, begin:end] = clean_part
            undispersed[:, begin:end] = apply_jones(rotation, fibre_flat[:, begin:end]) * mixer
            received[:, begin:end] = received_part
            lanes_ideal[:, begin:end] = [received_part[0].real, received_part[0].imag,
                                         received_part[1].real, received_part[1].imag]
            low, high = max(begin, keep.start), min(end, keep.stop)
            if high > low:
                rotation_kept[:, :, low - keep.start : high - keep.start] = rotation[:, :, low - begin : high - begin]
    del fibre_out, fibre_flat
    if skewed:
        lanes = fractional_delay_real(lanes, config.skew_samples)
    if span != keep:
        lanes = lanes[:, keep.start - span.start : keep.stop - span.start]

    # adc
    lsb_per_unit = 2 ** (config.adc_bits - 1) / (config.adc_clip_rms / np.sqrt(2.0))
    codes = lanes * lsb_per_unit + np.asarray(config.dc_offset_lsb, dtype=float)[:, None]
    if lanes_only:
        lanes = None
    top = 2 ** (config.adc_bits - 1)
    if config.quantize:
        codes = np.clip(np.floor(codes + 0.5), -top, top - 1)
        adc = codes.astype(np.int8).reshape(4, words, samples_per_word).transpose(1, 0, 2)
    else:
        adc = codes.reshape(4, words, samples_per_word).transpose(1, 0, 2)

    if lanes_only:
        # the codes stay in lane order, so adc_to_lanes gives them back without a copy
        return ChannelOutput(
            config=config, adc=adc, symbols=None, bits=None, transmitted=None, clean=None, undispersed=None,
            received=None, lanes=None, lanes_ideal=None, phase_tx=None, phase_lo=None,
            sampling_phase=sampling_phase, lsb_per_unit=lsb_per_unit,
        )
    return ChannelOutput(
        config=config,
        adc=np.ascontiguousarray(adc),
        symbols=symbols[:, kept_sym],
        bits=bits[:, kept_sym],
        transmitted=transmitted[:, keep],
        clean=clean[:, keep],
        undispersed=undispersed[:, keep],
        received=received[:, keep],
        lanes=lanes,
        lanes_ideal=lanes_ideal[:, keep],
        phase_tx=phase_tx[keep],
        phase_lo=phase_lo[keep],
        sampling_phase=sampling_phase,
        lsb_per_unit=lsb_per_unit,
        jones={"in": jones_in, "out": jones_out, "rotation": rotation_kept},
    )


def adc_to_lanes(adc):
    """ADC words (W, 4, P) to lanes (4, W * P) in time order."""
    words, lanes, per_word = adc.shape
    return adc.transpose(1, 0, 2).reshape(lanes, words * per_word)


def pack_adc_word(word):
    """One ADC word (4, P) of int8 as the integer on s_adc_data."""
    flat = np.asarray(word, dtype=np.int64).reshape(-1) & 0xFF
    return int.from_bytes(bytes(flat.astype(np.uint8)), "little")


# adc clock


class AdcClock:
    """ADC words sampled at the instants of a free-running clock moved by phase steps.

    The channel record is generated at two samples per symbol without
    quantization and resampled with a windowed-sinc fractional delay. Sample i
    of word w is taken at record time

        t = (w·P + i)·(1 + ppm·1e-6) + phase − s(w)/(step_div/2),

    in samples, where s(w) is the number of advances less the number of delays
    that apply to word w. A step that belongs to word a applies to words
    a + step_latency and later, so word w depends only on steps up to
    w − step_latency.
    """

    def __init__(self, config, words, samples_per_word, seed=0, ppm=0.0, phase=None,
                 step_div=128, step_latency=8, taps=48, max_steps=2048):
        rng = np.random.default_rng(seed + 7919)
        self.P = samples_per_word
        self.words = words
        self.ppm = ppm
        self.phase = float(rng.uniform(0.0, 2.0)) if phase is None else float(phase)
        self.samples_per_step = 2.0 / step_div
        self.step_latency = step_latency
        self.taps = taps
        drift = abs(ppm) * 1e-6 * words * samples_per_word
        self.lead = taps + int(np.ceil(max_steps * self.samples_per_step)) + 4
        extra = self.lead + int(np.ceil(drift)) + 2 + taps
        extra_words = -(-(2 * extra) // samples_per_word)
        record = replace(config, sampling_phase=0.0, quantize=False)
        self.out = generate(record, words + extra_words, samples_per_word, seed=seed, lanes_only=True)
        self.codes = adc_to_lanes(self.out.adc)
        self.offset = extra_words * samples_per_word // 2
        self.top = 2 ** (config.adc_bits - 1)
        self.quantize = config.quantize
        self.applied = {}
        self.steps = []
        self.net = [0]

    def step(self, word, advance):
        """A step that belongs to ADC word `word`; 1 advances the sampling instant."""
        self.steps.append((int(word), 1 if advance else -1))
        if len(self.steps) > 1 and self.steps[-1][0] < self.steps[-2][0]:
            self.steps.sort(key=lambda entry: entry[0])
            self.net = list(itertools.accumulate((sign for _, sign in self.steps), initial=0))
        else:
            self.net.append(self.net[-1] + self.steps[-1][1])

    def net_steps(self, word):
        # running sums over the steps in word order keep long runs linear
        taken = bisect.bisect_right(self.steps, (word - self.step_latency, 1))
        return self.net[taken]

    def instants(self, word):
        n = word * self.P + np.arange(self.P)
        shift = self.net_steps(word) * self.samples_per_step
        return n * (1.0 + self.ppm * 1e-6) + self.phase - shift

    def word(self, w):
        """ADC word w (4, P); every step that applies to it must have been given."""
        t = self.instants(w) + self.offset
        base = np.floor(t).astype(np.int64)
        frac = t - base
        k = np.arange(-self.taps // 2 + 1, self.taps // 2 + 1)
        index = base[:, None] + k[None, :]
        x = k[None, :] - frac[:, None]
        kernel = np.sinc(x) * np.i0(8.0 * np.sqrt(np.clip(1.0 - (2.0 * x / self.taps) ** 2, 0.0, None))) / np.i0(8.0)
        if index.min() < 0 or index.max() >= self.codes.shape[1]:
            raise ValueError(f"word {w} runs past the generated record")
        values = np.einsum("lpk,pk->lp", self.codes[:, index], kernel)
        self.applied[w] = self.net_steps(w)
        if not self.quantize:
            return values
        return np.clip(np.floor(values + 0.5), -self.top, self.top - 1).astype(np.int8)

    def timing_error(self, word):
        """Sampling instant of sample 0 of a word against the nearest symbol instant, in symbols."""
        t = self.instants(word)[0]
        return ((t / 2.0 + 0.5) % 1.0) - 0.5


def field_jump(clock, word, jones):
    """Apply the 2x2 matrix ``jones`` to the received field of ADC words ``word`` and later.

    The matrix acts on the unquantized samples of an ``AdcClock`` ahead of the
    ADC, as a sudden change of the polarization state at the receiver would. A
    scalar matrix exp(j·θ)·I is a phase jump of θ of the local oscillator.
    """
    matrix = np.asarray(jones, dtype=complex)
    sample = clock.word

    def jumped(w):
        if w < word:
            return sample(w)
        quantize = clock.quantize
        clock.quantize = False
        try:
            values = sample(w)
        finally:
            clock.quantize = quantize
        turned = matrix @ np.array([values[0] + 1j * values[1], values[2] + 1j * values[3]])
        lanes = np.array([turned[0].real, turned[0].imag, turned[1].real, turned[1].imag])
        if not quantize:
            return lanes
        return np.clip(np.floor(lanes + 0.5), -clock.top, clock.top - 1).astype(np.int8)

    clock.word = jumped
    return clock
