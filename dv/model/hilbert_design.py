"""Design of the 16 Hilbert FIR constants of bqk_hilbert.

The filter is a 63-tap type-III Hilbert transformer. Only odd offsets m carry
a tap, h[+m] = c_m on x[n-m] and h[-m] = -c_m on x[n+m]. The constants are a
least-squares fit of -j sgn(w) over the band [EDGE, 0.5 - EDGE] cycles per
sample, and EDGE is the value on a grid that gives the smallest field error
against the ideal transform (scipy.signal.hilbert) on a simulated 16-QAM
Kramers-Kronig link at 2 samples per symbol. The constants carry 1/(2 pi), so
they map log units to turns, and are rounded to COEF_FRAC fraction bits.

Run from the repository root: python3 dv/model/hilbert_design.py
"""

import os
import sys

import numpy as np
from scipy.signal import remez

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import float_rx, stimulus  # noqa: E402

TAPS = 63
HALF = 31
OFFSETS = np.arange(1, HALF + 1, 2)
COEF_FRAC = 12  # constant LSB is 2^-12 turn per log unit
LOG_FRAC = 9
PHASE_W = 12
EDGE_GRID = (0.001, 0.002, 0.005, 0.01, 0.015, 0.02, 0.03, 0.04)
GRID_POINTS = 8000
SYMBOLS = 1 << 15
SEED = 20


def least_squares(edge):
    """Odd-offset constants c_m in radians per log unit."""
    frequency = np.linspace(edge, 0.5 - edge, GRID_POINTS)
    basis = 2.0 * np.sin(2.0 * np.pi * np.outer(frequency, OFFSETS))
    coef, *_ = np.linalg.lstsq(basis, np.ones_like(frequency), rcond=None)
    return coef


def equiripple(edge):
    """Equiripple design over the same band, for comparison."""
    response = remez(TAPS, [edge, 0.5 - edge], [1.0], type="hilbert", fs=1.0)
    coef = response[HALF - OFFSETS]
    return coef if coef[0] > 0 else -coef


def full_response(coef):
    """63-tap impulse response in the float_rx.kk_phase convention."""
    response = np.zeros(TAPS)
    response[HALF + OFFSETS] = coef
    response[HALF - OFFSETS] = -coef
    return response


def recode(value):
    """Offset radix-4 digits {-2, -1, 0, 1}, least significant first."""
    digits = []
    while value != 0:
        residue = value & 3
        digit = residue if residue < 2 else residue - 4
        digits.append(digit)
        value = (value - digit) >> 2
    return digits


def fixed_phase(log_codes, constants):
    """Bit-exact phase codes for a circular stream of 3.9 log codes."""
    count = log_codes.size
    padded = np.concatenate([log_codes[-HALF:], log_codes, log_codes[:HALF]])
    total = np.zeros(count, dtype=np.int64)
    for offset, constant in zip(OFFSETS, constants):
        early = padded[HALF - offset:HALF - offset + count]
        late = padded[HALF + offset:HALF + offset + count]
        total += int(constant) * (early - late)
    shift = COEF_FRAC + LOG_FRAC - PHASE_W
    return ((total + (1 << (shift - 1))) >> shift) & ((1 << PHASE_W) - 1)


def field_error(measured, reference):
    return float_rx.error_db(measured, reference)


def main():
    rng = np.random.default_rng(SEED)
    clean = stimulus.make_link(rng, SYMBOLS, stimulus.LinkConfig(snr_db=200.0))
    intensity = clean.intensity
    ideal = float_rx.field_from_intensity(intensity)

    # band edge sweep
    print("band edge sweep, field error against the ideal transform (dB)")
    print("  edge    least-squares  equiripple")
    best = None
    for edge in EDGE_GRID:
        coef = least_squares(edge)
        error = field_error(float_rx.field_from_intensity(intensity, fir=full_response(coef)), ideal)
        other = field_error(float_rx.field_from_intensity(intensity, fir=full_response(equiripple(edge))),
                            ideal)
        print(f"  {edge:6.3f}  {error:13.2f}  {other:10.2f}")
        if best is None or error < best[0]:
            best = (error, edge, coef)
    float_error, edge, coef = best
    truncated = float_rx.ideal_hilbert_fir(TAPS)
    truncated_error = field_error(float_rx.field_from_intensity(intensity, fir=truncated), ideal)

    # integer constants
    constants = np.round(coef / (2.0 * np.pi) * 2 ** COEF_FRAC).astype(np.int64)
    print(f"\nchosen edge {edge}, COEF_FRAC {COEF_FRAC}")
    print(" m   c_m (turns)     C_m  digits (LSD first)")
    nonzero = 0
    for offset, value, constant in zip(OFFSETS, coef / (2.0 * np.pi), constants):
        digits = recode(int(constant))
        nonzero += sum(1 for digit in digits if digit)
        print(f"{offset:2d}  {value:11.8f}  {constant:6d}  {digits}")
    print(f"nonzero digits (partial products per lane): {nonzero}")
    print("constants:", ", ".join(str(int(value)) for value in constants))

    # error figures
    float_field = float_rx.field_from_intensity(intensity, fir=full_response(coef))
    quantized = full_response(constants * 2.0 * np.pi / 2 ** COEF_FRAC)
    quantized_field = float_rx.field_from_intensity(intensity, fir=quantized)
    log_amp = float_rx.log_amplitude(intensity)
    log_codes = np.clip(np.floor(log_amp * 2 ** LOG_FRAC + 0.5), -2048, 2047).astype(np.int64)
    phase = fixed_phase(log_codes, constants) * (2.0 * np.pi / 2 ** PHASE_W)
    fixed_field = np.exp(log_codes / 2 ** LOG_FRAC + 1j * phase)
    float_phase = float_rx.kk_phase(log_amp, full_response(coef))
    phase_error = np.angle(np.exp(1j * (phase - float_phase)))

    print("\nconstant word length, rounded constants against the float design")
    print("  fraction bits  partial products  field error (dB)")
    for fraction in range(COEF_FRAC - 2, COEF_FRAC + 3):
        trial = np.round(coef / (2.0 * np.pi) * 2 ** fraction).astype(np.int64)
        count = sum(sum(1 for digit in recode(int(value)) if digit) for value in trial)
        trial_field = float_rx.field_from_intensity(
            intensity, fir=full_response(trial * 2.0 * np.pi / 2 ** fraction))
        print(f"  {fraction:13d}  {count:16d}  {field_error(trial_field, float_field):16.2f}")

    noisy = stimulus.make_link(np.random.default_rng(SEED), SYMBOLS, stimulus.LinkConfig(snr_db=20.0))
    noise_error = field_error(float_rx.field_from_intensity(noisy.intensity), ideal)

    print("\nfield error, dB relative to the signal power (CSPR 10 dB, 16-QAM)")
    print(f"  truncated ideal 63 taps vs ideal transform   {truncated_error:7.2f}")
    print(f"  least-squares float vs ideal transform       {float_error:7.2f}")
    print(f"  rounded constants vs float design            {field_error(quantized_field, float_field):7.2f}")
    print(f"  bit-exact fixed point vs float design        {field_error(fixed_field, float_field):7.2f}")
    print(f"  bit-exact fixed point vs ideal transform     {field_error(fixed_field, ideal):7.2f}")
    print(f"  noise at 20 dB electrical SNR (ideal filter) {noise_error:7.2f}")
    print(f"phase error of fixed point vs float design: rms {np.sqrt(np.mean(phase_error ** 2)):.2e} rad,"
          f" max {np.max(np.abs(phase_error)):.2e} rad")


if __name__ == "__main__":
    main()
