"""Analysis for the target measurements: float equalizer, alignment and SNR.

Soft symbols are compared with the transmitted symbols in constellation
units, where 16-QAM points sit at odd integer coordinates. Baseband samples
are numbered at 2 samples per symbol, and symbol k of the link sits at
sample 2k.
"""

import numpy as np

from model import float_rx, hilbert_design, stimulus

TAPS = 25
CENTRE = 12
SOFT_SCALE = 128  # soft symbol LSBs per constellation unit
FIELD_SCALE = 128  # field LSBs per unit of field
TAP_REG_SCALE = 1024  # signed 6.10
HILBERT_EDGE = 0.002  # band edge of the shipped Hilbert constants


# PACKED BUSES
def unpack_words(words, count, width, signed=True):
    """Split packed bus words into an array of shape (len(words), count)."""
    if not words:
        return np.zeros((0, count), dtype=np.int64)
    size = (count * width + 7) // 8
    raw = b"".join(int(word).to_bytes(size, "little") for word in words)
    data = np.frombuffer(raw, dtype=np.uint8).reshape(len(words), size)
    bits = np.unpackbits(data, axis=1, bitorder="little")[:, :count * width]
    bits = bits.reshape(len(words), count, width).astype(np.int64)
    values = bits @ (np.int64(1) << np.arange(width, dtype=np.int64))
    if signed:
        values = np.where(values >= 1 << (width - 1), values - (1 << width), values)
    return values


def pack_blocks(codes, lanes):
    """ADC codes as one packed bus word per block."""
    blocks = stimulus.blocks(np.asarray(codes, dtype=np.int64), lanes)
    return [int.from_bytes(block.astype(np.uint8).tobytes(), "little") for block in blocks]


# FLOAT RECEIVER
def hilbert_firs():
    """63-tap Hilbert FIRs for the float receiver, in radians per log unit."""
    return {
        "least-squares 63": hilbert_design.full_response(hilbert_design.least_squares(HILBERT_EDGE)),
        "truncated ideal 63": float_rx.ideal_hilbert_fir(63),
    }


def float_intensity(codes):
    """ADC codes as an intensity of mean one, the float receiver's input."""
    codes = np.asarray(codes, dtype=float)
    return codes / np.mean(codes)


def fractional_delay(signal, delay):
    """Delay a band-limited periodic sequence by ``delay`` samples."""
    frequency = np.fft.fftfreq(signal.size)
    return np.real(np.fft.ifft(np.fft.fft(signal) * np.exp(-2j * np.pi * frequency * delay)))


# FLOAT EQUALIZER
def window_matrix(x, first, count, delay, taps=TAPS):
    """Rows x[2k + delay - t], t = 0..taps-1, for symbols k = first..first+count-1."""
    symbols = np.arange(first, first + count)
    index = 2 * symbols[:, None] + delay - np.arange(taps)[None, :]
    return x[index]


def train_ffe(x, symbols, delay, first, count):
    """Least-squares T/2 taps w with sum w_t x[2k + delay - t] close to s_k."""
    matrix = window_matrix(x, first, count, delay)
    normal = matrix.conj().T @ matrix
    return np.linalg.solve(normal, matrix.conj().T @ symbols[first:first + count])


def gain_snr_db(z, reference):
    """SNR of z against reference after the best complex gain."""
    gain = np.vdot(reference, z) / np.vdot(reference, reference)
    error = z - gain * reference
    return 10 * np.log10(np.mean(np.abs(gain * reference) ** 2) / np.mean(np.abs(error) ** 2))


def best_float_ffe(x, symbols, first, count, delays=range(8, 18)):
    """Train at every decision delay and keep the best by SNR on the same range."""
    best = None
    for delay in delays:
        taps = train_ffe(x, symbols, delay, first, count)
        z = window_matrix(x, first, count, delay) @ taps
        snr = gain_snr_db(z, symbols[first:first + count])
        if best is None or snr > best[0]:
            best = (snr, delay, taps)
    return best


# ALIGNMENT
def find_lag(measured, reference):
    """Offset o with measured[m] ~ g * reference[o + m], by FFT correlation."""
    size = 1
    while size < reference.size + measured.size:
        size *= 2
    spectrum = np.fft.fft(reference, size) * np.conj(np.fft.fft(measured, size))
    correlation = np.abs(np.fft.ifft(spectrum))[:reference.size - measured.size + 1]
    lag = int(np.argmax(correlation))
    gain = np.vdot(reference[lag:lag + measured.size], measured) / \
        np.vdot(reference[lag:lag + measured.size], reference[lag:lag + measured.size])
    return lag, gain


# SOFT SYMBOL ERRORS
def decisions(values, limit=3):
    return np.clip(2 * np.floor(values / 2) + 1, -limit, limit)


def dd_mse(z):
    """Decision-directed MSE per block relative to Es = 10, z in constellation units."""
    error = (z.real - decisions(z.real)) ** 2 + (z.imag - decisions(z.imag)) ** 2
    return np.mean(error, axis=-1) / 10.0


def data_mse(z, reference):
    """MSE per block against the grid points of the transmitted symbols.

    The phase tracker may lock at any multiple of 90 degrees, so every block
    takes the best of the four rotations.
    """
    best = None
    for turn in range(4):
        target = reference * (1j ** turn)
        error = np.mean(np.abs(z - target) ** 2, axis=-1) / 10.0
        best = error if best is None else np.minimum(best, error)
    return best


def db(value):
    return 10 * np.log10(value)


# FIRMWARE TAPS
def dispersion_taps(length_km, delay=0.0, gain=10.5, taps=TAPS, edge=0.25, stop_weight=0.1):
    """Inverse fibre dispersion of the baseband as firmware would compute it.

    The taps are a weighted least-squares fit of exp(-j beta2/2 w^2 L) over
    |f| <= edge (cycles per sample) and of zero above it, centred at the
    middle tap and delayed by ``delay`` samples, in field units. The low
    weight above the band keeps the noise gain there small.
    """
    sample_rate = stimulus.BAUD * stimulus.SAMPLES_PER_SYMBOL
    frequency = np.linspace(-0.5, 0.5, 4097)[:-1]
    omega = 2 * np.pi * frequency * sample_rate
    beta2 = -stimulus.DISPERSION * stimulus.WAVELENGTH ** 2 / (2 * np.pi * stimulus.LIGHT_SPEED)
    target = np.exp(-1j * beta2 / 2 * omega ** 2 * length_km * 1e3)
    target = target * np.exp(-2j * np.pi * frequency * (CENTRE + delay))
    inside = np.abs(frequency) <= edge
    target = np.where(inside, target, 0.0)
    weight = np.where(inside, 1.0, stop_weight)
    basis = np.exp(-2j * np.pi * np.outer(frequency, np.arange(taps)))
    coefficients, *_ = np.linalg.lstsq(basis * weight[:, None], target * weight, rcond=None)
    return gain * coefficients


def tap_words(taps):
    """Complex taps in field units as TAP_WDATA words (signed 6.10, I low)."""
    words = []
    for tap in taps:
        real = int(np.clip(np.round(tap.real * TAP_REG_SCALE), -32768, 32767))
        imag = int(np.clip(np.round(tap.imag * TAP_REG_SCALE), -32768, 32767))
        words.append((real & 0xFFFF) | (imag & 0xFFFF) << 16)
    return words


def shift_taps(taps, places):
    """Move taps ``places`` positions toward higher index, zero filled."""
    moved = np.zeros_like(taps)
    if places >= 0:
        moved[places:] = taps[:taps.size - places]
    else:
        moved[:places] = taps[-places:]
    return moved


# PRELOAD SAMPLING PHASE
def firmware_gain(cspr_db):
    """Tap gain that maps the signal of a link at ``cspr_db`` onto the 16-QAM grid.

    The AGC holds the mean intensity at one, so the signal power is
    1 / (1 + CSPR) and the grid RMS is sqrt(10).
    """
    return np.sqrt(10.0 * (1.0 + 10 ** (cspr_db / 10)))


def preload_mse(x, reference, taps, first, count, delays=range(8, 24)):
    """MSE of fixed taps on a float baseband against the reference, relative
    to Es = 10, after the best common phase and at the best decision delay."""
    target = reference[first:first + count]
    best = None
    for delay in delays:
        z = window_matrix(x, first, count, delay) @ taps
        gain = np.vdot(target, z)
        error = np.mean(np.abs(z - gain / abs(gain) * target) ** 2) / 10.0
        best = error if best is None else min(best, error)
    return best


def worst_grid_delay(x, reference, length_km, gain, first, count, steps=16):
    """Link delay in samples that puts the best preload sampling phase half way
    between two candidates of the T/8 grid.

    The preload delay is scanned over one sample and the minimum is refined
    with a parabola through its neighbours. Delaying the link by D moves the
    best preload delay from b to b - D, so D = (b - 1/8) mod 1/4.
    """
    grid = np.arange(steps) / steps
    mse = np.array([db(preload_mse(x, reference, dispersion_taps(length_km, delay=delay, gain=gain),
                                   first, count)) for delay in grid])
    low = int(np.argmin(mse))
    before, at, after = mse[(low - 1) % steps], mse[low], mse[(low + 1) % steps]
    curvature = before - 2 * at + after
    shift = 0.5 * (before - after) / curvature if curvature > 0 else 0.0
    best = (grid[low] + shift / steps) % 1.0
    return (best - 0.125) % 0.25, best


# LOW-CSPR FLOAT RECEIVER
# Tap counts and design rule are the upsampler's (least squares, unit gain at
# DC, the same pass band edges), with the weights kept in floating point. A
# wider interpolator edge than the design's made the reference differ from
# the fixed-point chain by about 18 dB of field error.
INTERP_TAPS = 11
DECIM_TAPS = 7
INTERP_PASSBAND = 0.025  # cycles per sample at 4 samples per symbol, 2.8 GHz
DECIM_PASSBAND = 0.1375  # signal band edge at roll-off 0.1, 15.4 GHz
LOG_FLOOR_RESET = 1 / 256  # LOG_FLOOR reset value over IREF


def upsampler_filters():
    """Float interpolator and decimator with the upsampler's tap counts."""
    return (float_rx.halfband(INTERP_TAPS, INTERP_PASSBAND),
            float_rx.halfband(DECIM_TAPS, DECIM_PASSBAND))


def band_limit(signal, rate, band):
    """Zero every spectral line at or above ``band`` Hz."""
    spectrum = np.fft.fft(signal)
    spectrum[np.abs(np.fft.fftfreq(signal.size, 1.0 / rate)) >= band] = 0
    filtered = np.fft.ifft(spectrum)
    return filtered.real if np.isrealobj(signal) else filtered


def ffe_figures(baseband, symbols, first=100, count=20_000):
    """SNR of the best float T/2 FFE and the decision-directed MSE of its
    output on the constellation grid, both in dB."""
    snr, delay, taps = best_float_ffe(baseband, symbols, first, count)
    z = window_matrix(baseband, first, count, delay) @ taps
    reference = symbols[first:first + count]
    gain = np.vdot(reference, z) / np.vdot(reference, reference)
    return snr, db(np.mean(dd_mse(np.sqrt(10.0) * z / gain)))


# REFERENCE-LINK FLOOR
FLOOR_ROWS = (
    ("ideal", "detected at 4 sps, band 30.8 GHz, KK at 4 sps"),
    ("linear", "true field, signal cut at 28 GHz, no KK"),
    ("adc_band", "ADC band 28 GHz, ideal 2x interpolation, KK at 4 sps"),
    ("aliased", "no anti-alias cut (band 30.8 GHz) sampled at 2 sps, KK at 2 sps"),
    ("kk_2sps", "ADC band 28 GHz, KK at 2 sps"),
    ("codes", "as above from 8-bit ADC codes (2-sps float receiver)"),
    ("hilbert_63", "as above with the 63-tap least-squares Hilbert FIR"),
    ("floor_2sps", "as above with the log floor at LOG_FLOOR = 1"),
    ("upsampled", f"low-CSPR float receiver, codes, {INTERP_TAPS}/{DECIM_TAPS}-tap half-bands"),
    ("upsampled_63", "as above with the 63-tap least-squares Hilbert FIR"),
    ("floor_upsampled", "as above with the log floor at LOG_FLOOR = 1"),
)


def floor_figures(seed, symbol_count, cspr_db, snr_db):
    """Output SNR and decision-directed MSE of the float receivers on one
    link, by the step that is changed (FLOOR_ROWS), in dB."""
    config = stimulus.LinkConfig(cspr_db=cspr_db, snr_db=snr_db)
    link = stimulus.make_link(np.random.default_rng(seed), symbol_count, config)
    rate = link.extra["fine_rate"]
    oversample = config.oversample
    offset = link.offset_hz
    word = stimulus.offset_word(offset)
    fir = hilbert_firs()["least-squares 63"]
    intensity_band = offset + (1 + config.rolloff) * stimulus.BAUD / 2
    adc_band = stimulus.BAUD * stimulus.SAMPLES_PER_SYMBOL / 2
    fine_word = stimulus.offset_word(offset, samples_per_symbol=2 * oversample)
    interpolator, decimator = upsampler_filters()
    basebands = {}

    # rate and band steps on the float intensity
    fine = band_limit(link.extra["fine_intensity"], rate, intensity_band)
    fine = fine / np.mean(fine)
    fine_baseband = float_rx.receive(fine, fine_word)["baseband"]
    basebands["ideal"] = float_rx.ideal_decimate(fine_baseband, oversample)
    signal = band_limit(link.extra["fine_field"] - link.carrier, rate, adc_band)
    shifted = float_rx.frequency_shift(signal, fine_word)
    basebands["linear"] = float_rx.ideal_decimate(shifted, oversample)
    basebands["adc_band"] = float_rx.receive_upsampled(link.intensity, word)["baseband"]
    aliased = band_limit(link.extra["fine_intensity"], rate, intensity_band)[::oversample]
    basebands["aliased"] = float_rx.receive(aliased / np.mean(aliased), word)["baseband"]
    basebands["kk_2sps"] = float_rx.receive(link.intensity, word)["baseband"]

    # receivers on the ADC codes
    codes = float_intensity(link.codes)
    basebands["codes"] = float_rx.receive(codes, word)["baseband"]
    basebands["hilbert_63"] = float_rx.receive(codes, word, fir=fir)["baseband"]
    basebands["floor_2sps"] = float_rx.receive(codes, word, floor=LOG_FLOOR_RESET,
                                               fir=fir)["baseband"]
    basebands["upsampled"] = float_rx.receive_upsampled(codes, word, interpolator,
                                                        decimator)["baseband"]
    basebands["upsampled_63"] = float_rx.receive_upsampled(codes, word, interpolator, decimator,
                                                           fir=fir)["baseband"]
    basebands["floor_upsampled"] = float_rx.receive_upsampled(
        codes, word, interpolator, decimator, floor=LOG_FLOOR_RESET, fir=fir)["baseband"]
    return {name: ffe_figures(baseband, link.symbols) for name, baseband in basebands.items()}
