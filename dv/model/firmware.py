import numpy as np

from model import cdc_response, stimulus

TAPS = 25
CENTRE = 12
TAP_REG_SCALE = 1024  # signed 6.10
GRID = 8192  # frequency points over one sample rate


def inverse_dispersion_taps(length_km, gain, taps=TAPS):
    """Taps for ``length_km`` of fibre dispersion alone, as firmware computes them.

    The inverse of the fibre's dispersion phase, exp(-j beta2/2 w^2 L), is
    sampled at T/2 over the whole band and its impulse response is truncated
    to the taps around the centre tap. Tap t multiplies sample n - t, so the
    response at lag t - CENTRE lands on tap t. ``gain`` scales the taps into
    field units of the FFE.
    """
    sample_rate = stimulus.BAUD * stimulus.SAMPLES_PER_SYMBOL
    inverse = np.conj(stimulus.dispersion_response(GRID, sample_rate, length_km))
    response = np.fft.ifft(inverse)
    lags = np.arange(taps) - CENTRE
    return gain * response[lags % GRID]


def preload_gain(cspr_db):
    """Tap gain that maps the signal of a link at ``cspr_db`` onto the 16-QAM grid.

    The AGC holds the mean intensity at one, so the signal power is
    1 / (1 + CSPR) and the grid RMS is sqrt(10).
    """
    return np.sqrt(10.0 * (1.0 + 10 ** (cspr_db / 10)))


def tap_words(taps):
    """Complex taps in field units as TAP_WDATA words (signed 6.10, I low)."""
    words = []
    for tap in taps:
        real = int(np.clip(np.round(tap.real * TAP_REG_SCALE), -32768, 32767))
        imag = int(np.clip(np.round(tap.imag * TAP_REG_SCALE), -32768, 32767))
        words.append((real & 0xFFFF) | (imag & 0xFFFF) << 16)
    return words


# PRELOAD SEARCH
SIGNAL_EDGE = 0.275  # band edge of the signal, cycles per sample ((1 + roll-off)/4)
STOP_WEIGHT = 0.1
DELAYS = (0.0, 0.25, 0.5, 0.75)  # fractional delays in samples, T/8 apart


def band_limited_taps(length_km, gain, delay=0.0, taps=TAPS, edge=SIGNAL_EDGE):
    """Inverse dispersion of ``length_km``, delayed by ``delay`` samples,
    fitted over the signal band and to zero above it with a low weight, so
    that the taps do not raise the noise outside the band."""
    sample_rate = stimulus.BAUD * stimulus.SAMPLES_PER_SYMBOL
    frequency = np.linspace(-0.5, 0.5, GRID, endpoint=False)
    inverse = np.conj(stimulus.dispersion_response(GRID, sample_rate, length_km))
    inverse = np.fft.fftshift(inverse) * np.exp(-2j * np.pi * frequency * (CENTRE + delay))
    inside = np.abs(frequency) <= edge
    weight = np.where(inside, 1.0, STOP_WEIGHT)
    basis = np.exp(-2j * np.pi * np.outer(frequency, np.arange(taps)))
    fitted, *_ = np.linalg.lstsq(basis * weight[:, None], np.where(inside, inverse, 0) * weight,
                                 rcond=None)
    return gain * fitted


def preload_candidates(length_km, gain, delays=DELAYS):
    """Candidates to try with the LMS frozen: (label, taps, p) for each window
    phase p and fractional delay, together spanning one symbol in T/8 steps."""
    candidates = []
    for p in (0, 1):
        for delay in delays:
            taps = band_limited_taps(length_km, gain, delay)
            candidates.append((f"p={p} delay {delay:.2f}", taps, p))
    return candidates


def k_reading(z2, z4):
    """K from the LMS_Z2 and LMS_Z4 readings."""
    return z4 * 2 ** 16 / z2 ** 2 if z2 else float("inf")


def rank_candidates(readings):
    """Indices of the candidates, best first, from their readings
    (LMS_Z2, LMS_Z4, MSE register): lowest K, then lowest MSE."""
    keys = [(k_reading(z2, z4), mse) for z2, z4, mse in readings]
    return sorted(range(len(keys)), key=lambda index: keys[index])


# PRELOAD BEHIND THE COMPENSATOR
BANK_FIT = "span"  # a band fit lets the least-squares taps saturate at 6 dB CSPR
PLACEMENTS = ("taps", "bank")


def spike_taps(gain, taps=TAPS):
    spike = np.zeros(taps, dtype=complex)
    spike[CENTRE] = gain
    return spike


def compensated_candidates(lanes, length_km, gain, placement, delays=DELAYS, fit=BANK_FIT):
    """Candidates behind a compensator bank for ``length_km``: (label,
    (CDC I, CDC Q), taps, p) for each window phase p and fractional delay.
    The delay sits in the FFE taps (``placement="taps"``, one bank for all)
    or in the bank as a linear phase behind a centre spike (``"bank"``)."""
    plain = cdc_response.bank(lanes, length_km, fit=fit)
    candidates = []
    for p in (0, 1):
        for delay in delays:
            label = f"p={p} delay {delay:.2f} in the {placement}"
            if placement == "taps":
                candidates.append((label, plain, band_limited_taps(0.0, gain, delay), p))
            else:
                coefficients = cdc_response.bank(lanes, length_km, delay=delay, fit=fit)
                candidates.append((label, coefficients, spike_taps(gain), p))
    return candidates
