from dataclasses import dataclass, field

import numpy as np

BAUD = 28e9
SAMPLES_PER_SYMBOL = 2
LIGHT_SPEED = 299792458.0
WAVELENGTH = 1550e-9
DISPERSION = 17e-6  # s/m^2, 17 ps/nm/km


def qam_points(order):
    """Unnormalized square QAM points at odd integer coordinates."""
    side = int(round(np.sqrt(order)))
    axis = np.arange(-side + 1, side, 2)
    return (axis[:, None] + 1j * axis[None, :]).ravel()


def random_symbols(rng, count, order):
    points = qam_points(order)
    index = rng.integers(0, order, count)
    power = np.mean(np.abs(points) ** 2)
    return points[index] / np.sqrt(power), index


def raised_cosine(beta, samples_per_symbol, span):
    """Raised-cosine impulse response, unit gain at t = 0."""
    t = np.arange(-span * samples_per_symbol, span * samples_per_symbol + 1)
    t = t / samples_per_symbol
    response = np.sinc(t)
    if beta > 0:
        denominator = 1.0 - (2.0 * beta * t) ** 2
        edge = np.isclose(denominator, 0.0)
        safe = np.where(edge, 1.0, denominator)
        response = response * np.where(edge, np.pi / 4 * np.sinc(1 / (2 * beta)),
                                       np.cos(np.pi * beta * t) / safe)
    return response


def dispersion_response(count, sample_rate, length_km):
    """Fibre transfer function exp(j beta2 / 2 w^2 L) on an FFT grid."""
    beta2 = -DISPERSION * WAVELENGTH ** 2 / (2 * np.pi * LIGHT_SPEED)
    omega = 2 * np.pi * np.fft.fftfreq(count, 1.0 / sample_rate)
    return np.exp(1j * beta2 / 2 * omega ** 2 * length_km * 1e3)


LONG_REACH_KM = 80.0  # link of the builds with dispersion compensation


@dataclass
class LinkConfig:
    order: int = 16
    rolloff: float = 0.1
    cspr_db: float = 10.0
    snr_db: float = 20.0  # electrical SNR of the detected intensity
    length_km: float = 0.0
    offset_hz: float = None  # signal offset from the carrier, default (1 + rolloff) * BAUD / 2
    oversample: int = 2  # fine-grid factor over 2 samples per symbol
    adc_scale: float = 64.0  # ADC codes per unit of mean intensity
    dark_level: float = 0.0  # code added by the photodiode dark current
    filter_span: int = 32
    adc_band_hz: float = None  # anti-alias band edge, default the Nyquist frequency BAUD


@dataclass
class LinkSignal:
    config: LinkConfig
    symbols: np.ndarray  # transmitted unit-power symbols
    labels: np.ndarray
    field: np.ndarray  # received optical field at 2 samples per symbol
    carrier: float
    intensity: np.ndarray  # detected, noisy, filtered intensity
    codes: np.ndarray  # 8-bit ADC codes
    baseband: np.ndarray  # noiseless shaped signal at 2 samples per symbol
    offset_hz: float = 0.0
    extra: dict = field(default_factory=dict)


def make_link(rng, symbol_count, config=None):
    """Build the field on a grid of 2 * oversample samples per symbol, detect
    it, filter to the ADC's Nyquist band and keep 2 samples per symbol."""
    config = config or LinkConfig()
    fine = SAMPLES_PER_SYMBOL * config.oversample
    sample_rate = BAUD * fine
    offset = config.offset_hz
    if offset is None:
        offset = (1 + config.rolloff) * BAUD / 2

    # shaped symbols
    symbols, labels = random_symbols(rng, symbol_count, config.order)
    upsampled = np.zeros(symbol_count * fine, dtype=complex)
    upsampled[::fine] = symbols
    pulse = raised_cosine(config.rolloff, fine, config.filter_span)
    shaped = np.convolve(upsampled, pulse, mode="same")
    time = np.arange(shaped.size) / sample_rate
    signal = shaped * np.exp(2j * np.pi * offset * time)

    # carrier at the set CSPR
    signal_power = np.mean(np.abs(signal) ** 2)
    carrier = np.sqrt(signal_power * 10 ** (config.cspr_db / 10))
    optical = carrier + signal

    # fibre
    if config.length_km:
        optical = np.fft.ifft(np.fft.fft(optical) *
                              dispersion_response(optical.size, sample_rate,
                                                  config.length_km))

    # photodiode, noise and ADC front end
    detected = np.abs(optical) ** 2
    ac_power = np.var(detected)
    noise = rng.standard_normal(detected.size) * np.sqrt(ac_power / 10 ** (config.snr_db / 10))
    noisy = detected + noise
    spectrum = np.fft.fft(noisy)
    frequency = np.fft.fftfreq(noisy.size, 1.0 / sample_rate)
    band = BAUD * SAMPLES_PER_SYMBOL / 2 if config.adc_band_hz is None else config.adc_band_hz
    spectrum[np.abs(frequency) >= band] = 0
    filtered = np.real(np.fft.ifft(spectrum))
    intensity = filtered[::config.oversample]
    field_2sps = optical[::config.oversample]
    baseband = shaped[::config.oversample]

    mean_intensity = np.mean(intensity)
    codes = quantize(intensity / mean_intensity, config.adc_scale, config.dark_level)
    return LinkSignal(config=config, symbols=symbols, labels=labels,
                      field=field_2sps / np.sqrt(mean_intensity),
                      carrier=carrier / np.sqrt(mean_intensity),
                      intensity=intensity / mean_intensity, codes=codes,
                      baseband=baseband / np.sqrt(mean_intensity),
                      offset_hz=offset,
                      extra={"fine_rate": sample_rate,
                             "fine_intensity": noisy / mean_intensity,
                             "fine_field": optical / np.sqrt(mean_intensity)})


def long_reach_config(**options):
    """LinkConfig of the 80 km link; other fields as given or at their defaults."""
    options.setdefault("length_km", LONG_REACH_KM)
    return LinkConfig(**options)


def quantize(intensity, scale, dark_level):
    """8-bit ADC: scale, add the dark level, round and clip to the rails."""
    codes = np.floor(intensity * scale + dark_level + 0.5)
    return np.clip(codes, 0, 255).astype(np.int64)


def blocks(codes, lanes):
    """Cut a code stream into whole blocks of ``lanes`` samples."""
    count = codes.size // lanes
    return codes[:count * lanes].reshape(count, lanes)


def offset_word(offset_hz, negate=True, samples_per_symbol=SAMPLES_PER_SYMBOL):
    """NCO word in turns per sample times 2^32 for a shift of -offset_hz."""
    turns = offset_hz / (BAUD * samples_per_symbol)
    if negate:
        turns = -turns
    return int(np.round(turns * 2 ** 32)) % (1 << 32)
