from dataclasses import dataclass

import numpy as np
from scipy.signal import hilbert, lfilter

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


# VOLTERRA KERNEL
V_MEMORY = 5
MEAN_SHIFT = 6  # running means of the lag products over 2^6 blocks
MEAN_LANES = (4, 7, 10, 13)  # lanes of the later sample of each pair in a block mean
MEAN_LAG = 3  # blocks from the last block in a mean to the block that uses it
CENTRE_TAP = FFE_TAPS // 2


def kernel_pairs(memory=V_MEMORY):
    """Offsets (a, b), a <= b, of the kernel terms from the centre sample, in
    bank order: lag d = b - a from 0 up, then a from the earliest sample."""
    half = memory // 2
    return [(a, a + lag) for lag in range(memory) for a in range(-half, half + 1 - lag)]


def sample_phase(count, word, start_phase=0):
    """Angle in radians by which the receiver rotated each of ``count``
    baseband samples at NCO word ``word`` (turns per sample times 2^32),
    sample 0 at ``start_phase``. Also right for the low-CSPR receiver, whose
    decimator keeps the even samples of its 4-sps grid."""
    index = np.arange(count, dtype=np.int64)
    turns = (int(start_phase) + index * (int(word) % (1 << 32))) % (1 << 32)
    return 2 * np.pi * turns / 2 ** 32


def ffe_window(x, first, count, delay, taps=FFE_TAPS):
    """Rows x[2k + delay - t], t = 0..taps-1, for symbols k = first..first+count-1."""
    symbols = np.arange(first, first + count)
    return x[2 * symbols[:, None] + delay - np.arange(taps)[None, :]]


def running_lag_means(x, memory=V_MEMORY, lanes=140, shift=MEAN_SHIFT, block_start=0,
                      lag=MEAN_LAG, mean_lanes=MEAN_LANES):
    """Running means of the lag products x[m - d] conj(x[m]), d = 0..memory-1,
    in use by every block of ``lanes`` samples from ``block_start``.

    Each block contributes the mean of its products at ``mean_lanes`` (m of
    the later sample), and mu <- mu + 2^-shift (block mean - mu) after the
    block, the first block loading mu with its own mean. Row u of the result
    is the state after block u - lag, and zero for the first ``lag`` blocks.
    """
    x = np.asarray(x, dtype=complex)
    count = (x.size - block_start) // lanes
    later = block_start + np.arange(count)[:, None] * lanes + np.asarray(mean_lanes)[None, :]
    sums = np.empty((count, memory), dtype=complex)
    for offset in range(memory):
        sums[:, offset] = np.mean(x[later - offset] * np.conj(x[later]), axis=1)
    alpha = 2.0 ** -shift
    state = lfilter([alpha], [1.0, alpha - 1.0], sums, axis=0, zi=(1 - alpha) * sums[:1])[0]
    return np.concatenate([np.zeros((lag, memory), dtype=complex), state[:count - lag]])


@dataclass
class FloatKernel:
    """Second-order Volterra kernel of a VOLTERRA build in floating point.

    Symbol k of the float FFE (``ffe_window``) has its centre tap on sample
    c = 2k + delay - 12 of the baseband x. Its kernel output is

        v_k = R_c sum_i h_i (x[c + a_i] conj(x[c + b_i]) - mu_{b_i - a_i})

    over the pairs of ``kernel_pairs(memory)``, with R_c = exp(j(phi_c + psi))
    and phi_c the rotation that the receiver applied to sample c at NCO word
    ``word`` (``sample_phase``). ``rotate`` False leaves R_c out, and
    ``subtract`` False leaves the means out. The means are the running means
    of ``running_lag_means`` in blocks of ``lanes`` samples from
    ``block_start`` with ``mean_lag``, and a symbol uses the means of the
    block that holds the newest sample of its window, 2k + delay. Symbols
    whose window starts before ``block_start`` use the means of block 0.

    ``train`` fits the 25 taps and the coefficients jointly by least squares
    to the known symbols, ``output`` gives y_k + v_k for given taps and
    coefficients, and ``best`` does both at every decision delay, like
    ``targets.best_float_ffe``. ``terms`` gives the rows of centred,
    rotated terms in bank order, and the coefficients are in the units of
    the symbols per field unit squared (constellation units when the symbols
    are in constellation units, as the kernel bank holds them).

    ``psi`` and ``start_phase`` are in the float receiver's sense, which is
    opposite to the NCO's: a bank's kernel phase of P units of 2^-32 turn is
    psi = -2 pi P / 2^32, and a block phase of T units is start_phase = -T.
    """

    word: int = 0
    memory: int = V_MEMORY
    psi: float = 0.0
    rotate: bool = True
    subtract: bool = True
    lanes: int = 140
    mean_shift: int = MEAN_SHIFT
    mean_lag: int = MEAN_LAG
    block_start: int = 0
    start_phase: int = 0

    @property
    def pairs(self):
        return kernel_pairs(self.memory)

    def terms(self, x, first, count, delay):
        """Kernel terms of symbols first..first+count-1, one row per symbol."""
        x = np.asarray(x, dtype=complex)
        centre = 2 * np.arange(first, first + count) + delay - CENTRE_TAP
        pairs = np.array(self.pairs)
        early = x[centre[:, None] + pairs[None, :, 0]]
        rows = early * np.conj(x[centre[:, None] + pairs[None, :, 1]])
        if self.subtract:
            means = running_lag_means(x, self.memory, self.lanes, self.mean_shift,
                                      self.block_start, self.mean_lag)
            block = (centre + CENTRE_TAP - self.block_start) // self.lanes
            block = np.clip(block, 0, means.shape[0] - 1)
            rows = rows - means[block][:, pairs[:, 1] - pairs[:, 0]]
        if self.rotate:
            phase = sample_phase(x.size, self.word, self.start_phase)[centre] + self.psi
            rows = rows * np.exp(1j * phase)[:, None]
        return rows

    def train(self, x, symbols, delay, first, count):
        """Least-squares taps and coefficients for symbols[first:first+count]."""
        matrix = np.hstack([ffe_window(x, first, count, delay), self.terms(x, first, count, delay)])
        solution, *_ = np.linalg.lstsq(matrix, symbols[first:first + count], rcond=None)
        return solution[:FFE_TAPS], solution[FFE_TAPS:]

    def output(self, x, first, count, delay, taps, coefficients):
        """Soft symbols y_k + v_k; the FFE alone when ``coefficients`` is None."""
        z = ffe_window(x, first, count, delay) @ taps
        if coefficients is not None:
            z = z + self.terms(x, first, count, delay) @ coefficients
        return z

    def best(self, x, symbols, first, count, delays=range(8, 18)):
        """(snr, delay, taps, coefficients) of the best decision delay by SNR
        after the best complex gain on the training symbols."""
        best = None
        reference = symbols[first:first + count]
        for delay in delays:
            taps, coefficients = self.train(x, symbols, delay, first, count)
            z = self.output(x, first, count, delay, taps, coefficients)
            gain = np.vdot(reference, z) / np.vdot(reference, reference)
            error = z - gain * reference
            signal = np.mean(np.abs(gain * reference) ** 2)
            snr = 10 * np.log10(signal / np.mean(np.abs(error) ** 2))
            if best is None or snr > best[0]:
                best = (snr, delay, taps, coefficients)
        return best
