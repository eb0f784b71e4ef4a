"""Floating-point receive chain in double precision, without hardware decimations."""

import numpy as np
from scipy import special, stats

from dsc_model.channel import SPEED_OF_LIGHT, raised_cosine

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


def cd_compensator(n, cd_ps_nm=None, beta=None, delta_bins=0.0, **kwargs):
    """Receiver response exp(-j 2 pi beta (k - delta)^2) over the n bins."""
    if beta is None:
        beta = cd_beta(cd_ps_nm, n, **kwargs)
    offset = centred_bins(n) - delta_bins
    return np.exp(-2j * np.pi * beta * offset * offset)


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


def cd_compensate(pols, n, overlap, cd_ps_nm=None, beta=None, delta_bins=0.0):
    """Overlap-save CD compensation of (2, M) with the receiver's sign."""
    response = cd_compensator(n, cd_ps_nm=cd_ps_nm, beta=beta, delta_bins=delta_bins)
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
