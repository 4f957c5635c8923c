import numpy as np

from model import stimulus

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
