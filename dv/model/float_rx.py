import numpy as np
from scipy.signal import hilbert

FFE_TAPS = 25


def log_amplitude(intensity, floor=1e-6):
    """0.5 ln I, with every intensity at or below ``floor`` clamped to it."""
    clamped = np.maximum(np.asarray(intensity, dtype=float), floor)
    return 0.5 * np.log(clamped)


def kk_phase(log_amp, fir=None):
    """Phase in radians, the Hilbert transform of the log amplitude, from
    scipy.signal.hilbert or from a FIR with the hardware's tap count."""
    if fir is None:
        return np.imag(hilbert(log_amp))
    half = (len(fir) - 1) // 2
    padded = np.concatenate([log_amp[-half:], log_amp, log_amp[:half]])
    return np.convolve(padded, fir, mode="valid")


def ideal_hilbert_fir(taps=63):
    """Truncated ideal Hilbert FIR, h[m] = 2 / (pi m) for odd m."""
    half = (taps - 1) // 2
    offset = np.arange(-half, half + 1)
    response = np.zeros(taps)
    odd = offset % 2 != 0
    response[odd] = 2.0 / (np.pi * offset[odd])
    return response


def field_from_intensity(intensity, floor=1e-6, fir=None):
    """Reconstructed field sqrt(I) exp(j phase). The intensity is normalized
    to a mean of one, as the AGC target."""
    log_amp = log_amplitude(intensity, floor)
    phase = kk_phase(log_amp, fir)
    return np.exp(log_amp + 1j * phase)


def remove_carrier(field, level=None):
    """Subtract the carrier from the real part; the mean by default."""
    if level is None:
        level = np.mean(np.real(field))
    return field - level, level


def frequency_shift(field, word, start_phase=0):
    """Rotate sample n by exp(j 2 pi (start + n word) / 2^32)."""
    index = np.arange(field.size, dtype=np.float64)
    turns = (start_phase + index * (word / 2 ** 32)) % 1.0
    return field * np.exp(2j * np.pi * turns)


def receive(intensity, word=0, floor=1e-6, fir=None, carrier=None):
    """Intensity to baseband: log, Hilbert, exp, carrier removal, shift."""
    field = field_from_intensity(intensity, floor, fir)
    stripped, level = remove_carrier(field, carrier)
    return {
        "field": field,
        "carrier": level,
        "stripped": stripped,
        "baseband": frequency_shift(stripped, word),
    }


def error_db(measured, reference, signal=None):
    """Mean-square error of ``measured`` in dB relative to the power of ``signal``."""
    measured = np.asarray(measured)
    reference = np.asarray(reference)
    if signal is None:
        signal = reference - np.mean(reference)
    error = np.mean(np.abs(measured - reference) ** 2)
    power = np.mean(np.abs(signal) ** 2)
    return 10 * np.log10(error / power)
