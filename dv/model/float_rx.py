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


def receive(intensity, word=0, floor=1e-6, fir=None, carrier=None, compensator=None):
    """Intensity to baseband: log, Hilbert, exp, carrier removal, shift, and
    the dispersion compensator when one is given."""
    field = field_from_intensity(intensity, floor, fir)
    stripped, level = remove_carrier(field, carrier)
    received = {
        "field": field,
        "carrier": level,
        "stripped": stripped,
        "baseband": frequency_shift(stripped, word),
    }
    return compensate(received, compensator)


# DISPERSION COMPENSATION
def overlap_save(signal, bins, lanes, delay):
    """Ideal overlap-save filter: every block of ``lanes`` samples with the
    samples before it in a window of len(bins), product with H in floating
    point, and the ``lanes`` outputs that end ``delay`` samples before the end
    of the window. The sequence is taken as periodic, so the first windows
    reach into its end."""
    signal = np.asarray(signal, dtype=complex)
    bins = np.asarray(bins, dtype=complex)
    size = bins.size
    count = -(-signal.size // lanes)
    padded = np.resize(signal, count * lanes)
    history = padded[padded.size - (size - lanes):] if size > lanes else padded[:0]
    padded = np.concatenate([history, padded])
    index = (np.arange(count) * lanes)[:, None] + np.arange(size)[None, :]
    result = np.fft.ifft(np.fft.fft(padded[index], axis=-1) * bins, axis=-1)
    first = size - lanes - delay
    return result[:, first:first + lanes].ravel()[:signal.size]


class Compensator:
    """The compensator of a CDC build in floating point: H in bin order (bin
    k at k fs/CDC_N), blocks of ``lanes`` samples and the output delay."""

    def __init__(self, bins, lanes, delay):
        self.bins = np.asarray(bins, dtype=complex)
        self.lanes = lanes
        self.delay = delay

    def __call__(self, baseband):
        return overlap_save(baseband, self.bins, self.lanes, self.delay)


def compensate(received, compensator):
    if compensator is not None:
        received["uncompensated"] = received["baseband"]
        received["baseband"] = compensator(received["baseband"])
    return received


def error_db(measured, reference, signal=None):
    """Mean-square error of ``measured`` in dB relative to the power of ``signal``."""
    measured = np.asarray(measured)
    reference = np.asarray(reference)
    if signal is None:
        signal = reference - np.mean(reference)
    error = np.mean(np.abs(measured - reference) ** 2)
    power = np.mean(np.abs(signal) ** 2)
    return 10 * np.log10(error / power)


# IDEAL RESAMPLING
def ideal_interpolate(signal, factor=2):
    """Band-limited interpolation of a periodic sequence by zero-padding its
    spectrum; sample factor*n of the result is sample n of the input."""
    signal = np.asarray(signal)
    count = signal.size
    spectrum = np.fft.fft(signal)
    padded = np.zeros(count * factor, dtype=complex)
    half = count // 2
    padded[:half] = spectrum[:half]
    padded[-half:] = spectrum[-half:]
    if count % 2 == 0:
        padded[half] = spectrum[half] / 2
        padded[-half] = spectrum[half] / 2
    else:
        padded[half] = spectrum[half]
    result = np.fft.ifft(padded) * factor
    return result.real if np.isrealobj(signal) else result


def ideal_decimate(signal, factor=2):
    """Keep the band below the new Nyquist frequency, then every factor-th
    sample, starting with the first."""
    signal = np.asarray(signal)
    spectrum = np.fft.fft(signal)
    frequency = np.fft.fftfreq(signal.size)
    spectrum[np.abs(frequency) >= 0.5 / factor] = 0
    filtered = np.fft.ifft(spectrum)
    if np.isrealobj(signal):
        filtered = filtered.real
    return filtered[::factor]


# HALF-BAND FILTERS
def halfband(taps, passband):
    """Half-band lowpass of ``taps`` taps (4j + 3) with a gain of exactly
    one at DC.

    The centre tap is one half and the odd offsets m = +-1, +-3, ... are a
    least-squares fit of a flat passband over [0, passband] cycles per
    sample, constrained to unit gain at DC. The response is then one minus
    its mirror about a quarter of the sample rate, so the stopband starts at
    0.5 - passband.
    """
    if taps % 4 != 3:
        raise ValueError("a half-band filter has 4j + 3 taps")
    offsets = np.arange(1, taps // 2 + 1, 2)
    frequency = np.linspace(0.0, passband, 4000)
    basis = 2.0 * np.cos(2.0 * np.pi * np.outer(frequency, offsets))

    # The weights are a particular solution of 2 sum(weights) = 1/2 plus a
    # least-squares part in the null space of that constraint. Without it the
    # odd phase of the interpolator has another gain at DC than the even
    # phase, which puts an image of the carrier at the output Nyquist
    # frequency.
    particular = np.full(offsets.size, 0.25 / offsets.size)
    null_space = np.linalg.svd(np.ones((1, offsets.size)))[2][1:].T
    free, *_ = np.linalg.lstsq(basis @ null_space, 0.5 - basis @ particular, rcond=None)
    weights = particular + null_space @ free
    response = np.zeros(taps)
    response[taps // 2] = 0.5
    response[taps // 2 + offsets] = weights
    response[taps // 2 - offsets] = weights
    return response


def polyphase_interpolate(signal, response):
    """2x interpolation with a half-band filter of gain two, circular and
    centred, so even output samples are the input samples."""
    signal = np.asarray(signal, dtype=float)
    stuffed = np.zeros(2 * signal.size)
    stuffed[::2] = signal
    return circular_filter(stuffed, 2 * response)


def halfband_decimate(signal, response):
    """2x decimation after a circular, centred half-band filter, keeping the
    even samples."""
    return circular_filter(np.asarray(signal), response)[::2]


def circular_filter(signal, response):
    half = (len(response) - 1) // 2
    padded = np.concatenate([signal[-half:], signal, signal[:half]])
    return np.convolve(padded, response, mode="valid")


def receive_upsampled(intensity, word, interpolator=None, decimator=None, floor=1e-6, fir=None,
                      carrier=None, compensator=None):
    """Low-CSPR receiver: 2x interpolation of the intensity, the KK chain at
    4 samples per symbol, 2x decimation of the baseband.

    ``word`` is the shift in turns per ADC sample times 2^32, as for
    ``receive``, so the reconstruction rate takes half of it per sample.
    Without filters, both rate changes are ideal.
    """
    intensity = np.asarray(intensity, dtype=float)
    if interpolator is None:
        fine = ideal_interpolate(intensity)
    else:
        fine = polyphase_interpolate(intensity, interpolator)
    signed = (int(word) + (1 << 31)) % (1 << 32) - (1 << 31)
    received = receive(fine, signed / 2, floor, fir, carrier)
    received["intensity_4sps"] = fine
    received["baseband_4sps"] = received["baseband"]
    if decimator is None:
        received["baseband"] = ideal_decimate(received["baseband"])
    else:
        received["baseband"] = halfband_decimate(received["baseband"], decimator)
    return compensate(received, compensator)
