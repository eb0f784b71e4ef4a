"""Floating-point receive chain in double precision, without hardware decimations."""

import numpy as np
from scipy import special, stats

from dsc_model.channel import SPEED_OF_LIGHT, map_bits, raised_cosine

SAMPLE_RATE = 64e9
SYMBOL_RATE = 32e9
WAVELENGTH = 1550e-9


# front end


def remove_dc(lanes):
    """Subtract the mean of each real lane (L, M)."""
    return lanes - lanes.mean(axis=-1, keepdims=True)


def deskew(lanes, delays):
    """Advance each real lane by its delay in samples, periodically over the record."""
    freqs = np.fft.rfftfreq(lanes.shape[-1])
    spectrum = np.fft.rfft(lanes, axis=-1)
    spectrum *= np.exp(2j * np.pi * freqs[None, :] * np.asarray(delays, dtype=float)[:, None])
    return np.fft.irfft(spectrum, n=lanes.shape[-1], axis=-1)


def iq_statistics(i, q):
    """Second moments (E[I^2], E[Q^2], E[I Q]) of one polarization."""
    return float(np.mean(i * i)), float(np.mean(q * q)), float(np.mean(i * q))


def gram_schmidt_coefficients(power_i, power_q, cross, target_rms=None):
    """Coefficients (a, b, c) of I' = a I and Q' = b Q + c I.

    The outputs are orthogonal and each has rms target_rms, which defaults to
    the rms of the in-phase input, so a balanced input passes unchanged.
    """
    if target_rms is None:
        target_rms = np.sqrt(power_i)
    residual = power_q - cross * cross / power_i
    a = target_rms / np.sqrt(power_i)
    b = target_rms / np.sqrt(residual)
    c = -b * cross / power_i
    return a, b, c


def gram_schmidt(i, q, target_rms=None):
    """Orthogonalize one polarization from its own statistics."""
    a, b, c = gram_schmidt_coefficients(*iq_statistics(i, q), target_rms=target_rms)
    return a * i, b * q + c * i


def frontend(lanes, skew=None, dc=True, iq=True, target_rms=None):
    """Correct real lanes (4, M) and return the two polarizations (2, M) complex."""
    lanes = np.asarray(lanes, dtype=float)
    if dc:
        lanes = remove_dc(lanes)
    if skew is not None:
        lanes = deskew(lanes, skew)
    out = np.empty((2, lanes.shape[-1]), dtype=complex)
    for pol in range(2):
        i, q = lanes[2 * pol], lanes[2 * pol + 1]
        if iq:
            i, q = gram_schmidt(i, q, target_rms)
        elif target_rms is not None:
            scale = target_rms / np.sqrt(np.mean(i * i + q * q) / 2.0)
            i, q = i * scale, q * scale
        out[pol] = i + 1j * q
    return out


# chromatic dispersion


def centred_bins(n):
    """Bin k as a signed frequency index, with bin n/2 taken as -n/2."""
    return np.fft.fftfreq(n, 1.0 / n)


def cd_beta(cd_ps_nm, n, sample_rate=SAMPLE_RATE, wavelength=WAVELENGTH):
    """Dispersion in turns per bin squared for an n-point transform."""
    return cd_ps_nm * 1e-3 * wavelength**2 * sample_rate**2 / (2.0 * SPEED_OF_LIGHT * n * n)


def rrc_magnitude(u, rolloff=0.1):
    """Root-raised-cosine magnitude at |f| = u symbol rates: 1 in the passband, 0 beyond the roll-off band."""
    u = np.abs(np.asarray(u, dtype=float))
    low = (1.0 - rolloff) / 2.0
    high = (1.0 + rolloff) / 2.0
    taper = np.cos(np.pi / (2.0 * rolloff) * np.clip(u - low, 0.0, rolloff))
    return np.where(u <= low, 1.0, np.where(u >= high, 0.0, taper))


def cd_compensator(n, cd_ps_nm=None, beta=None, delta_bins=0.0, matched=False, sample_rate=SAMPLE_RATE, **kwargs):
    """Receiver response A(k - delta) exp(-j 2 pi beta (k - delta)^2) over the n bins.

    With matched set, A is the receive matched filter centred on delta like
    the phase, as the coefficient row carries it; otherwise A is 1.
    """
    if beta is None:
        beta = cd_beta(cd_ps_nm, n, sample_rate=sample_rate, **kwargs)
    offset = centred_bins(n) - delta_bins
    response = np.exp(-2j * np.pi * beta * offset * offset)
    if matched:
        response = response * rrc_magnitude(offset * sample_rate / (n * SYMBOL_RATE))
    return response


def overlap_save(signal, response, overlap):
    """Overlap-save filter of one polarization with framing of the hardware.

    Block b holds input samples hop*b - overlap to hop*b + hop - 1, where
    hop = n - overlap and samples before 0 are zero. The middle hop samples of
    each filtered block are kept, so output sample m corresponds to input
    sample m - overlap/2. Only whole blocks are returned.
    """
    n = response.size
    hop = n - overlap
    blocks = signal.size // hop
    padded = np.concatenate([np.zeros(overlap, dtype=complex), np.asarray(signal, dtype=complex)])
    index = np.arange(blocks)[:, None] * hop + np.arange(n)[None, :]
    frames = padded[index]
    filtered = np.fft.ifft(np.fft.fft(frames, axis=-1) * response[None, :], axis=-1)
    kept = filtered[:, overlap // 2 : overlap // 2 + hop]
    return kept.reshape(-1)


def cd_compensate(pols, n, overlap, cd_ps_nm=None, beta=None, delta_bins=0.0, matched=False):
    """Overlap-save CD compensation of (2, M) with the receiver's sign, and the matched filter when matched is set."""
    response = cd_compensator(n, cd_ps_nm=cd_ps_nm, beta=beta, delta_bins=delta_bins, matched=matched)
    return np.array([overlap_save(pol, response, overlap) for pol in pols])


# matched filter and symbols


def matched_filter(pols, symbol_rate=SYMBOL_RATE, rolloff=0.1, sample_rate=SAMPLE_RATE):
    """Receive RRC filter, periodic over the record, unit gain at the symbol instants."""
    freqs = np.fft.fftfreq(pols.shape[-1], 1.0 / sample_rate)
    response = np.sqrt(raised_cosine(freqs, symbol_rate, rolloff))
    return np.fft.ifft(np.fft.fft(pols, axis=-1) * response, axis=-1)


def fractional_advance(pols, samples):
    """Advance complex signals (2, M) by a fractional number of samples, periodically."""
    freqs = np.fft.fftfreq(pols.shape[-1])
    return np.fft.ifft(np.fft.fft(pols, axis=-1) * np.exp(2j * np.pi * freqs * samples), axis=-1)


def measured_esn0_db(received_symbols, sent_symbols):
    """Es/N0 from the error against the sent unit-energy symbols."""
    error = received_symbols - sent_symbols
    return 10.0 * np.log10(np.mean(np.abs(sent_symbols) ** 2) / np.mean(np.abs(error) ** 2))


# adaptive equalizer


def qam16_radii():
    """Squared ring radii of unit-energy 16QAM."""
    levels = np.array([1.0, 3.0]) / np.sqrt(10.0)
    return np.unique(np.round((levels[:, None] ** 2 + levels[None, :] ** 2).ravel(), 12))


class Equalizer:
    """2x2 butterfly of T/2 FIRs decimating 2:1, adapted once per symbol.

    Tap h[p, q, j] takes input polarization q to output p. With the centre
    spike, output symbol n is input sample 2n.
    """

    def __init__(self, taps=15):
        self.taps = taps
        self.centre = taps // 2
        self.h = np.zeros((2, 2, taps), dtype=complex)
        self.h[0, 0, self.centre] = 1.0
        self.h[1, 1, self.centre] = 1.0

    def windows(self, pols):
        """Input windows (symbols, 2, taps), newest sample first."""
        pols = np.asarray(pols, dtype=complex)
        symbols = pols.shape[-1] // 2
        padded = np.concatenate([np.zeros((2, self.taps), dtype=complex), pols, np.zeros((2, self.taps), dtype=complex)], axis=1)
        index = self.taps + 2 * np.arange(symbols)[:, None] + self.centre - np.arange(self.taps)[None, :]
        return np.transpose(padded[:, index], (1, 0, 2))

    def filter(self, pols):
        return np.einsum("pqj,nqj->pn", self.h, self.windows(pols))

    def adapt(self, pols, mode, mu, radius=1.0, phases=None):
        """Run the update over a record and return the outputs (2, symbols) before each update.

        mode is "cma", "rde" (16QAM rings), "dd" (QPSK decisions taken after
        removing phases (2, symbols), in radians, when given) or "dd16" (the
        same on the unit-energy 16QAM grid).
        """
        windows = self.windows(pols)
        outputs = np.empty((2, windows.shape[0]), dtype=complex)
        radii = qam16_radii()
        for n, window in enumerate(windows):
            y = np.einsum("pqj,qj->p", self.h, window)
            outputs[:, n] = y
            power = np.abs(y) ** 2
            if mode == "cma":
                error = y * (radius - power)
            elif mode == "rde":
                ring = radii[np.argmin(np.abs(power[:, None] - radii[None, :]), axis=1)]
                error = y * (ring - power)
            elif mode == "dd":
                rotation = np.exp(1j * phases[:, n]) if phases is not None else np.ones(2)
                derotated = y / rotation
                decided = (np.sign(derotated.real) + 1j * np.sign(derotated.imag)) / np.sqrt(2.0)
                error = decided * rotation - y
            elif mode == "dd16":
                rotation = np.exp(1j * phases[:, n]) if phases is not None else np.ones(2)
                error = nearest_16qam(y / rotation) * rotation - y
            else:
                raise ValueError(f"unknown mode {mode}")
            self.h += mu * error[:, None, None] * np.conj(window)[None, :, :]
        return outputs

    def response(self, channel):
        """Combined 2x2 response of a memoryless channel matrix and the taps, summed over taps."""
        return self.h.sum(axis=2) @ channel


# carrier recovery


def fourth_power_offset(symbols):
    """Frequency offset in turns per symbol from the fourth power of symbol differences."""
    symbols = np.atleast_2d(symbols)
    differences = symbols[:, 1:] * np.conj(symbols[:, :-1])
    return float(np.angle(np.sum(differences**4)) / (8.0 * np.pi))


def nco(symbols, offset, phase=0.0):
    """Counter-rotate by a phase that advances offset turns per symbol."""
    n = np.arange(np.shape(symbols)[-1])
    return symbols * np.exp(-2j * np.pi * (phase + offset * n))


def unwrap_quarter(estimates):
    """Continuous phase from estimates known modulo a quarter turn."""
    return np.unwrap(4.0 * np.asarray(estimates), axis=-1) / 4.0


def sliding_sum(values, window):
    """Sum over a window centred on every element, zero beyond the ends."""
    kernel = np.ones(window)
    return np.apply_along_axis(lambda v: np.convolve(v, kernel, mode="same"), -1, values)


def viterbi_viterbi(symbols, window=28):
    """Carrier phase (radians) of QPSK on pi/4, per symbol, unwrapped."""
    total = sliding_sum(-(np.asarray(symbols) ** 4), window)
    return unwrap_quarter(np.angle(total) / 4.0)


def nearest_16qam(symbols):
    scale = np.sqrt(10.0)

    def level(v):
        return np.clip(2.0 * np.floor(v * scale / 2.0) + 1.0, -3.0, 3.0) / scale

    return level(symbols.real) + 1j * level(symbols.imag)


def blind_phase_search(symbols, window=28, coarse=16, fine=8):
    """Two-stage blind phase search for 16QAM, per symbol, unwrapped.

    The coarse stage tries ``coarse`` phases over a quarter turn, the fine
    stage ``fine`` phases spread over one coarse step around the coarse winner.
    """
    symbols = np.asarray(symbols, dtype=complex)
    step = np.pi / 2.0 / coarse

    def costs(trials):
        rotated = symbols[..., None, :] * np.exp(-1j * trials)
        return sliding_sum(np.abs(rotated - nearest_16qam(rotated)) ** 2, window)

    coarse_trials = (np.arange(coarse) - coarse / 2.0) * step
    winner = np.argmin(costs(coarse_trials[:, None]), axis=-2)

    # every fine trial is scored over the whole window at the same phase
    offsets = (np.arange(fine) - (fine - 1) / 2.0) * step / fine
    fine_trials = (coarse_trials[:, None] + offsets[None, :]).ravel()
    fine_costs = costs(fine_trials[:, None])
    candidates = winner[..., None, :] * fine + np.arange(fine)[:, None]
    pick = np.argmin(np.take_along_axis(fine_costs, candidates, axis=-2), axis=-2)
    chosen = fine_trials[np.take_along_axis(candidates, pick[..., None, :], axis=-2)]
    return unwrap_quarter(chosen[..., 0, :])


# demapper


def constellation(modulation):
    """Every point of the constellation with its bits (points, 4) in LLR word order."""
    count = 4 if modulation == "qpsk" else 16
    bits = ((np.arange(count)[:, None] >> np.arange(4)[None, :]) & 1).astype(np.uint8)
    return map_bits(bits, modulation), bits


def maxlog_llrs(symbols, modulation, noise_var):
    """Max-log LLRs (..., 4), positive when the bit is more likely 0, zero for unused bits."""
    points, bits = constellation(modulation)
    distance = np.abs(np.asarray(symbols)[..., None] - points) ** 2
    llrs = np.zeros(np.shape(symbols) + (4,))
    used = 2 if modulation == "qpsk" else 4
    for bit in range(used):
        ones = distance[..., bits[:, bit] == 1].min(axis=-1)
        zeros = distance[..., bits[:, bit] == 0].min(axis=-1)
        llrs[..., bit] = (ones - zeros) / noise_var
    return llrs


def decided_bits(llrs, modulation):
    """Hard decisions from LLR signs, 1 for a negative LLR."""
    used = 2 if modulation == "qpsk" else 4
    return (np.asarray(llrs)[..., :used] < 0).astype(np.uint8)


# theory


def qfunc(x):
    return 0.5 * special.erfc(np.asarray(x) / np.sqrt(2.0))


def ber_qpsk(esn0_db):
    """Gray QPSK over AWGN at Es/N0 per polarization."""
    esn0 = 10.0 ** (np.asarray(esn0_db) / 10.0)
    return qfunc(np.sqrt(esn0))


def ber_16qam(esn0_db):
    """Gray 16QAM over AWGN, exact for the square constellation."""
    esn0 = 10.0 ** (np.asarray(esn0_db) / 10.0)
    sigma = np.sqrt(5.0 / esn0)
    return (3.0 * qfunc(1.0 / sigma) + 2.0 * qfunc(3.0 / sigma) - qfunc(5.0 / sigma)) / 4.0


def binomial_interval(errors, trials, confidence=0.99):
    """Two-sided Clopper-Pearson interval of an error rate."""
    alpha = 1.0 - confidence
    low = 0.0 if errors == 0 else stats.beta.ppf(alpha / 2.0, errors, trials - errors + 1)
    high = 1.0 if errors == trials else stats.beta.ppf(1.0 - alpha / 2.0, errors + 1, trials - errors)
    return float(low), float(high)


def ber_consistent(errors, trials, theory, confidence=0.99):
    """True when theory lies in the interval of the measured error rate."""
    low, high = binomial_interval(errors, trials, confidence)
    return low <= theory <= high


def band_limit(signal, edge=18e9, sample_rate=SAMPLE_RATE):
    """Keep |f| <= edge, periodically over the record."""
    freqs = np.fft.fftfreq(signal.shape[-1], 1.0 / sample_rate)
    return np.fft.ifft(np.fft.fft(signal, axis=-1) * (np.abs(freqs) <= edge), axis=-1)


def in_band_error_db(measured, reference, edge=18e9):
    """Error within the occupied band, where the later filters do not remove it."""
    return error_db(band_limit(measured, edge), band_limit(reference, edge))


def error_db(measured, reference):
    """Error power relative to reference power, in dB."""
    return 10.0 * np.log10(np.mean(np.abs(measured - reference) ** 2) / np.mean(np.abs(reference) ** 2))
