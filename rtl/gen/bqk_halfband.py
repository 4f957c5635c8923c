#!/usr/bin/env python3
"""Design and accuracy analysis of the half-band filters of the low-CSPR build.

Designs the odd phase of the 2x interpolator (bqk_interp) and the odd taps of
the 2x decimator (bqk_decim), rounds them to the constants typed into
rtl/bqk_halfband_lane.sv, and measures what they cost on a floating-point
Kramers-Kronig link at 4 samples per symbol. Also measures the 63-tap Hilbert
constants of the 2-sps build on the same link.

Run from the repository root: python3 rtl/gen/bqk_halfband.py
"""

import os
import re
import sys

import numpy as np
from scipy.signal import hilbert, remez

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv"))

from model import stimulus  # noqa: E402

SEEDS = (41, 7)
SYMBOLS = 1 << 15
CSPR_DB = (6.0, 10.0)
SNR_DB = 20.0
FFE_TAPS = 25
GRID_POINTS = 4000

# interpolator: odd-phase pairs per side and constant fraction bits
INTERP_PAIRS = 3
INTERP_FRAC = 10
# decimator: odd-offset pairs per side and constant fraction bits
DECIM_PAIRS = 2
DECIM_FRAC = 10

PAIR_GRID = (1, 2, 3, 4, 5, 6)
PAIR_TABLE_EDGES = {"interp": (0.05, 0.15, 0.25, 0.35, 0.44), "decim": (0.1375, 0.175, 0.22)}
INTERP_EDGE_GRID = (0.05, 0.10, 0.15, 0.20, 0.25, 0.30, 0.35, 0.40, 0.44)  # cycles per 2-sps sample
DECIM_EDGE_GRID = (0.1375, 0.15, 0.16, 0.175, 0.19, 0.20, 0.22)  # cycles per 4-sps sample
FRAC_GRID = (7, 8, 9, 10, 11, 12)

INT_W = 12
IREF = 256
FIELD_W = 10
FIELD_FRAC = 7

HILBERT_FRAC = 12
HILBERT_CONSTANTS = (415, 138, 83, 59, 46, 37, 32, 27, 24, 21, 19, 17, 16, 15, 14, 13)


# RTL CONSTANTS
LANE_FILE = os.path.join("rtl", "bqk_halfband_lane.sv")


def rtl_constants():
    """The interpolator and decimator constants typed into the lane module's coef_of()."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "bqk_halfband_lane.sv")
    with open(path) as source:
        text = source.read()
    start = text.index("function automatic int coef_of")
    body = text[start:text.index("endfunction", start)]
    decim_part, interp_part = body.split("end else begin")
    pattern = re.compile(r"^\s*\d+:\s*value\s*=\s*(-?\d+);", re.M)
    return (tuple(int(v) for v in pattern.findall(interp_part)),
            tuple(int(v) for v in pattern.findall(decim_part)))


# DESIGN
def half_phase_ls(pairs, edge):
    """Least-squares h_m with sum 2 h_m cos(2 pi f (m + 1/2)) = 1 on [0, edge],
    constrained to unit gain at DC so that the odd phase keeps the mean of the
    even phase and no image of the carrier appears at the output Nyquist."""
    frequency = np.linspace(0.0, edge, GRID_POINTS)
    basis = 2.0 * np.cos(2.0 * np.pi * np.outer(frequency, np.arange(pairs) + 0.5))
    system = np.zeros((pairs + 1, pairs + 1))
    system[:pairs, :pairs] = 2.0 * basis.T @ basis
    system[:pairs, pairs] = 2.0
    system[pairs, :pairs] = 2.0
    target = np.concatenate([2.0 * basis.T @ np.ones_like(frequency), [1.0]])
    return np.linalg.solve(system, target)[:pairs]


def half_phase_remez(pairs, edge):
    """Equiripple h_m over the same band, from a one-band type-II design."""
    taps = remez(2 * pairs, [0.0, edge], [1.0], fs=1.0)
    return taps[pairs:]


def interp_design(pairs, edge, method="ls"):
    """Interpolator odd phase, edge in cycles per input sample. None where
    the equiripple design does not converge."""
    if method == "ls":
        return half_phase_ls(pairs, edge)
    try:
        return half_phase_remez(pairs, edge)
    except ValueError:
        return None


def decim_design(pairs, edge, method="ls"):
    """Decimator odd taps g_k on offsets 2k+1, edge in cycles per 4-sps sample.
    H(f) = 1/2 + sum 2 g_k cos(2 pi f (2k+1)) is the interpolator's odd phase
    at twice the frequency, halved."""
    coef = interp_design(pairs, 2.0 * edge, method)
    return None if coef is None else coef / 2.0


def quantize(coef, frac, total):
    """Round to frac bits, then put the rounding residue of the sum on the
    first constant so that the DC gain is exact."""
    constants = np.round(coef * 2 ** frac).astype(np.int64)
    constants[0] += total - int(constants.sum())
    return constants


def interp_constants(coef, frac=INTERP_FRAC):
    return quantize(coef, frac, 1 << (frac - 1))


def decim_constants(coef, frac=DECIM_FRAC):
    return quantize(coef, frac, 1 << (frac - 2))


def recode(value):
    """Offset radix-4 digits {-2, -1, 0, 1}, least significant first."""
    digits = []
    value = int(value)
    while value != 0:
        residue = value & 3
        digit = residue if residue < 2 else residue - 4
        digits.append(digit)
        value = (value - digit) >> 2
    return digits


def product_count(constants):
    return sum(sum(1 for digit in recode(value) if digit) for value in constants)


def signed_width(constants):
    width = 1
    while not all(-(1 << (width - 1)) <= value < (1 << (width - 1)) for value in constants):
        width += 1
    return width


# FILTERS, CIRCULAR
def interp_float(samples, coef):
    odd = np.zeros(samples.size)
    for m, value in enumerate(coef):
        odd += value * (np.roll(samples, m) + np.roll(samples, -(m + 1)))
    out = np.empty(2 * samples.size)
    out[0::2] = samples
    out[1::2] = odd
    return out


def interp_ideal(samples):
    count = samples.size
    spectrum = np.fft.fft(samples)
    wide = np.zeros(2 * count, dtype=complex)
    half = count // 2
    wide[:half] = spectrum[:half]
    wide[-half + 1:] = spectrum[-half + 1:]
    wide[half] = spectrum[half] / 2
    wide[-half] = spectrum[half] / 2
    return 2.0 * np.real(np.fft.ifft(wide))


def decim_float(samples, coef):
    out = 0.5 * samples
    for k, value in enumerate(coef):
        out = out + value * (np.roll(samples, 2 * k + 1) + np.roll(samples, -(2 * k + 1)))
    return out[0::2]


def decim_ideal(samples):
    spectrum = np.fft.fft(samples)
    frequency = np.fft.fftfreq(samples.size)
    spectrum[np.abs(frequency) >= 0.25] = 0
    return np.fft.ifft(spectrum)[0::2]


def interp_fixed(codes, constants, frac=INTERP_FRAC):
    """Bit-exact interpolator on s12 intensity codes."""
    total = np.zeros(codes.size, dtype=np.int64)
    for m, value in enumerate(constants):
        total += int(value) * (np.roll(codes, m) + np.roll(codes, -(m + 1)))
    odd = np.clip((total + (1 << (frac - 1))) >> frac, -(1 << (INT_W - 1)), (1 << (INT_W - 1)) - 1)
    out = np.empty(2 * codes.size, dtype=np.int64)
    out[0::2] = codes
    out[1::2] = odd
    return out


def decim_fixed(codes, constants, frac=DECIM_FRAC):
    """Bit-exact decimator on s3.7 codes of one of I or Q."""
    total = codes.astype(np.int64) << (frac - 1)
    for k, value in enumerate(constants):
        total = total + int(value) * (np.roll(codes, 2 * k + 1) + np.roll(codes, -(2 * k + 1)))
    out = np.clip((total + (1 << (frac - 1))) >> frac, -(1 << (FIELD_W - 1)), (1 << (FIELD_W - 1)) - 1)
    return out[0::2]


def hilbert_fir(log_amp, constants):
    """63-tap Hilbert FIR with the 2-sps constants, phase in radians."""
    phase = np.zeros(log_amp.size)
    for index, value in enumerate(constants):
        m = 2 * index + 1
        phase += value * (np.roll(log_amp, m) - np.roll(log_amp, -m))
    return phase * 2.0 * np.pi / 2 ** HILBERT_FRAC


def to_field_codes(values):
    scaled = np.floor(values * (1 << FIELD_FRAC) + 0.5)
    return np.clip(scaled, -(1 << (FIELD_W - 1)), (1 << (FIELD_W - 1)) - 1).astype(np.int64)


# LINK AND RECEIVER
class Link:
    def __init__(self, cspr_db, seed):
        rng = np.random.default_rng(seed)
        config = stimulus.LinkConfig(cspr_db=cspr_db, snr_db=SNR_DB)
        self.signal = stimulus.make_link(rng, SYMBOLS, config)
        self.intensity = self.signal.intensity
        self.symbols = self.signal.symbols
        self.offset = self.signal.offset_hz


def kk_baseband(intensity, samples_per_symbol, offset_hz, phase_filter=None):
    """Log, Hilbert, exponential, carrier removal and shift to baseband."""
    log_amp = 0.5 * np.log(np.maximum(intensity, 1e-6))
    if phase_filter is None:
        phase = np.imag(hilbert(log_amp))
    else:
        phase = phase_filter(log_amp)
    field = np.exp(log_amp + 1j * phase)
    stripped = field - np.mean(np.real(field))
    index = np.arange(field.size)
    turns = offset_hz / (stimulus.BAUD * samples_per_symbol)
    return stripped * np.exp(-2j * np.pi * turns * index)


def ffe_snr(baseband, symbols):
    """Output SNR in dB of a least-squares 25-tap T/2 equalizer."""
    count = symbols.size
    centre = FFE_TAPS // 2
    rows = np.stack([np.roll(baseband, t - centre)[0:2 * count:2] for t in range(FFE_TAPS)], axis=1)
    weights, *_ = np.linalg.lstsq(rows, symbols, rcond=None)
    error = rows @ weights - symbols
    return 10.0 * np.log10(np.mean(np.abs(symbols) ** 2) / np.mean(np.abs(error) ** 2))


def link_snr(link, interp=None, decim=None, phase_filter=None):
    upsampled = interp_ideal(link.intensity) if interp is None else interp(link.intensity)
    baseband = kk_baseband(upsampled, 4, link.offset, phase_filter)
    down = decim_ideal(baseband) if decim is None else decim(baseband)
    return ffe_snr(down, link.symbols)


def receiver_snr(links, **kwargs):
    """Output SNR in dB at 4 samples per symbol, averaged over the seeds."""
    return float(np.mean([link_snr(link, **kwargs) for link in links]))


def fixed_interp(constants):
    def run(intensity):
        codes = np.clip(np.floor(intensity * IREF + 0.5), -(1 << (INT_W - 1)), (1 << (INT_W - 1)) - 1)
        return interp_fixed(codes.astype(np.int64), constants) / IREF
    return run


def fixed_decim(constants):
    def run(baseband):
        real = decim_fixed(to_field_codes(np.real(baseband)), constants)
        imag = decim_fixed(to_field_codes(np.imag(baseband)), constants)
        return (real + 1j * imag) / (1 << FIELD_FRAC)
    return run


def quantized_input_decim(baseband):
    """The ideal decimator fed with s3.7 codes, the reference for the bit-exact one."""
    codes = to_field_codes(np.real(baseband)) + 1j * to_field_codes(np.imag(baseband))
    return decim_ideal(codes / (1 << FIELD_FRAC))


def quantized_input_interp(intensity):
    codes = np.clip(np.floor(intensity * IREF + 0.5), -(1 << (INT_W - 1)), (1 << (INT_W - 1)) - 1)
    return interp_ideal(codes / IREF)


# REPORT
def main():
    links = {cspr: [Link(cspr, seed) for seed in SEEDS] for cspr in CSPR_DB}

    print("reference output SNR, ideal filters (dB)")
    print("  CSPR   2 sps   4 sps")
    for cspr, link in links.items():
        two = np.mean([ffe_snr(kk_baseband(one.intensity, 2, one.offset), one.symbols) for one in link])
        four = receiver_snr(link)
        print(f"  {cspr:4.0f}  {two:6.2f}  {four:6.2f}")
    ideal = {cspr: receiver_snr(link) for cspr, link in links.items()}

    print("\ntap count, float filters, the other filter ideal: SNR loss (dB) at the best edge of each design")
    print("  filter  pairs  taps  method  edge    loss 6 dB  loss 10 dB")
    for unit in ("interp", "decim"):
        for pairs in PAIR_GRID:
            for method in ("ls", "remez"):
                best = None
                for edge in PAIR_TABLE_EDGES[unit]:
                    if unit == "interp":
                        coef = interp_design(pairs, edge, method)
                        run = dict(interp=lambda x, h=coef: interp_float(x, h))
                    else:
                        coef = decim_design(pairs, edge, method)
                        run = dict(decim=lambda z, g=coef: decim_float(z, g))
                    if coef is None:
                        continue
                    loss = [ideal[c] - receiver_snr(links[c], **run) for c in CSPR_DB]
                    if best is None or sum(loss) < sum(best[1]):
                        best = (edge, loss)
                if best is None:
                    print(f"  {unit:6s}  {pairs:5d}  {4 * pairs - 1:4d}  {method:6s}  no convergence")
                    continue
                print(f"  {unit:6s}  {pairs:5d}  {4 * pairs - 1:4d}  {method:6s}  {best[0]:6.4f}"
                      f"  {best[1][0]:9.3f}  {best[1][1]:10.3f}")

    print(f"\ninterpolator edge sweep at {INTERP_PAIRS} pairs, least squares")
    print("  edge   loss 6 dB  loss 10 dB")
    sweep = []
    for edge in INTERP_EDGE_GRID:
        coef = interp_design(INTERP_PAIRS, edge)
        loss = [ideal[c] - receiver_snr(links[c], interp=lambda x, h=coef: interp_float(x, h)) for c in CSPR_DB]
        sweep.append((sum(loss), edge))
        print(f"  {edge:4.2f}  {loss[0]:9.3f}  {loss[1]:10.3f}")
    interp_edge = min(sweep)[1]
    interp_coef = interp_design(INTERP_PAIRS, interp_edge)
    print(f"  chosen edge {interp_edge}, the smallest summed loss")

    print(f"\ndecimator edge sweep at {DECIM_PAIRS} pairs, least squares")
    print("  edge    loss 6 dB  loss 10 dB")
    sweep = []
    for edge in DECIM_EDGE_GRID:
        coef = decim_design(DECIM_PAIRS, edge)
        loss = [ideal[c] - receiver_snr(links[c], decim=lambda z, g=coef: decim_float(z, g)) for c in CSPR_DB]
        sweep.append((sum(loss), edge))
        print(f"  {edge:6.4f}  {loss[0]:9.3f}  {loss[1]:10.3f}")
    decim_edge = min(sweep)[1]
    decim_coef = decim_design(DECIM_PAIRS, decim_edge)
    print(f"  chosen edge {decim_edge}, the smallest summed loss")

    print("\nconstant word length: fraction bits, partial products per lane, SNR loss of rounded against float (dB)")
    print("  filter  frac  products  loss 6 dB  loss 10 dB")
    for frac in FRAC_GRID:
        constants = interp_constants(interp_coef, frac)
        float_run = [receiver_snr(links[c], interp=lambda x: interp_float(x, interp_coef)) for c in CSPR_DB]
        rounded = [receiver_snr(links[c], interp=lambda x: interp_float(x, constants / 2 ** frac)) for c in CSPR_DB]
        print(f"  interp  {frac:4d}  {product_count(constants):8d}  {float_run[0] - rounded[0]:9.3f}"
              f"  {float_run[1] - rounded[1]:10.3f}")
    for frac in FRAC_GRID:
        constants = decim_constants(decim_coef, frac)
        float_run = [receiver_snr(links[c], decim=lambda z: decim_float(z, decim_coef)) for c in CSPR_DB]
        rounded = [receiver_snr(links[c], decim=lambda z: decim_float(z, constants / 2 ** frac)) for c in CSPR_DB]
        print(f"  decim   {frac:4d}  {product_count(constants) + 1:8d}  {float_run[0] - rounded[0]:9.3f}"
              f"  {float_run[1] - rounded[1]:10.3f}")

    interp_int = interp_constants(interp_coef)
    decim_int = decim_constants(decim_coef)
    print(f"\ninterpolator: {INTERP_PAIRS} pairs, edge {interp_edge}, INTERP_FRAC {INTERP_FRAC}, "
          f"constant width {signed_width(interp_int)}, sum {int(interp_int.sum())}")
    print("  m   h_m (float)    C_m  digits (LSD first)")
    for m, (value, constant) in enumerate(zip(interp_coef, interp_int)):
        print(f"  {m}  {value:11.8f}  {constant:5d}  {recode(constant)}")
    print(f"  partial products per lane: {product_count(interp_int)}")
    centre = 1 << (DECIM_FRAC - 1)
    print(f"decimator: {DECIM_PAIRS} pairs, edge {decim_edge}, DECIM_FRAC {DECIM_FRAC}, "
          f"constant width {signed_width(list(decim_int) + [centre])} with the centre tap, "
          f"sum {int(decim_int.sum())}, centre {centre}")
    print("  k   g_k (float)    G_k  digits (LSD first)")
    for k, (value, constant) in enumerate(zip(decim_coef, decim_int)):
        print(f"  {k}  {value:11.8f}  {constant:5d}  {recode(constant)}")
    print(f"  partial products per lane: {product_count(decim_int) + 1} (centre included)")

    print("\nchosen filters, output SNR (dB) and loss against ideal filters (dB)")
    print("  case                                       6 dB SNR   loss  10 dB SNR   loss")
    cases = (
        ("float interpolator, ideal decimator", dict(interp=lambda x: interp_float(x, interp_coef))),
        ("ideal interpolator, float decimator", dict(decim=lambda z: decim_float(z, decim_coef))),
        ("float, both", dict(interp=lambda x: interp_float(x, interp_coef),
                             decim=lambda z: decim_float(z, decim_coef))),
        ("rounded constants, both", dict(interp=lambda x: interp_float(x, interp_int / 2 ** INTERP_FRAC),
                                         decim=lambda z: decim_float(z, decim_int / 2 ** DECIM_FRAC))),
        ("ideal filters, s12 and s3.7 codes", dict(interp=quantized_input_interp, decim=quantized_input_decim)),
        ("bit-exact filters, s12 and s3.7 codes", dict(interp=fixed_interp(interp_int),
                                                       decim=fixed_decim(decim_int))),
    )
    for name, kwargs in cases:
        row = [receiver_snr(links[c], **kwargs) for c in CSPR_DB]
        print(f"  {name:41s}  {row[0]:8.2f}  {ideal[6.0] - row[0]:5.2f}  {row[1]:9.2f}  {ideal[10.0] - row[1]:5.2f}")

    print("\n63-tap Hilbert constants of the 2-sps build at 4 samples per symbol, ideal half-band filters")
    print("  CSPR  ideal transform  63 taps  loss   field error of 63 taps vs ideal (dB)")
    for cspr, link in links.items():
        fir = lambda log_amp: hilbert_fir(log_amp, HILBERT_CONSTANTS)  # noqa: E731
        fir_snr = receiver_snr(link, phase_filter=fir)
        error = 0.0
        for one in link:
            log_amp = 0.5 * np.log(np.maximum(interp_ideal(one.intensity), 1e-6))
            reference = np.exp(log_amp + 1j * np.imag(hilbert(log_amp)))
            measured = np.exp(log_amp + 1j * fir(log_amp))
            error += np.mean(np.abs(measured - reference) ** 2) / np.var(reference) / len(link)
        print(f"  {cspr:4.0f}  {ideal[cspr]:15.2f}  {fir_snr:7.2f}  {ideal[cspr] - fir_snr:4.2f}"
              f"   {10 * np.log10(error):6.2f}")
    for cspr, link in links.items():
        fir = lambda log_amp: hilbert_fir(log_amp, HILBERT_CONSTANTS)  # noqa: E731
        both = receiver_snr(link, interp=lambda x: interp_float(x, interp_coef),
                            decim=lambda z: decim_float(z, decim_coef), phase_filter=fir)
        print(f"  {cspr:4.0f} dB CSPR, 63 taps with the chosen float half-band filters: {both:.2f} dB,"
              f" loss {ideal[cspr] - both:.2f} dB")

    print("\nconstants for the RTL")
    print("  interpolator:", ", ".join(str(int(value)) for value in interp_int))
    print("  decimator:   ", ", ".join(str(int(value)) for value in decim_int))
    typed = rtl_constants()
    same = typed == (tuple(int(v) for v in interp_int), tuple(int(v) for v in decim_int))
    print(f"  {'match' if same else 'DO NOT MATCH'} the constants typed into {LANE_FILE}: {typed}")
    return 0 if same else 1


if __name__ == "__main__":
    sys.exit(main())
