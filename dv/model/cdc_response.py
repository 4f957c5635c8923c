import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import cdc, stimulus  # noqa: E402
from model.fixed import saturate  # noqa: E402

SAMPLE_RATE = stimulus.BAUD * stimulus.SAMPLES_PER_SYMBOL
DENSE = 64  # grid points per bin for the impulse response
FIT_POINTS = 16  # grid points per bin for the band fit
SIGNAL_EDGE = 0.275  # band edge of the signal, cycles per sample ((1 + roll-off)/4)
STOP_WEIGHT = 0.1


def beta2():
    return -stimulus.DISPERSION * stimulus.WAVELENGTH ** 2 / (2 * np.pi * stimulus.LIGHT_SPEED)


def compensator_response(frequency_hz, length_km):
    """Inverse of the fibre's phase exp(j beta2/2 w^2 L), centred on zero."""
    omega = 2 * np.pi * np.asarray(frequency_hz, dtype=float)
    return np.exp(-1j * beta2() / 2 * omega ** 2 * length_km * 1e3)


def impulse_response(lanes, length_km, overlap=cdc.OVERLAP, delay=0.0):
    """Taps h[m] of the compensator on the span a bank can describe, from a
    dense frequency grid, with everything outside the span dropped; returns
    (offsets, taps). ``delay`` adds a linear phase of that many samples."""
    size = cdc.cdc_n(lanes, overlap)
    first, last = cdc.span(lanes, overlap)
    count = size * DENSE
    frequency = np.fft.fftfreq(count, 1.0 / SAMPLE_RATE)
    dense = np.fft.ifft(compensator_response(frequency, length_km) * shift(frequency, delay))
    offsets = np.arange(first, last + 1)
    return offsets, dense[offsets % count]


def shift(frequency_hz, delay):
    return np.exp(-2j * np.pi * np.asarray(frequency_hz) * delay / SAMPLE_RATE)


def band_fitted_response(lanes, length_km, overlap=cdc.OVERLAP, delay=0.0, edge=SIGNAL_EDGE,
                         stop_weight=STOP_WEIGHT):
    """Taps on the span fitted by weighted least squares to the inverse
    dispersion over the signal band and to zero above it; returns (offsets,
    taps)."""
    size = cdc.cdc_n(lanes, overlap)
    first, last = cdc.span(lanes, overlap)
    count = size * FIT_POINTS
    frequency = np.fft.fftfreq(count, 1.0 / SAMPLE_RATE)
    inside = np.abs(frequency) <= edge * SAMPLE_RATE
    target = np.where(inside, compensator_response(frequency, length_km) * shift(frequency, delay), 0)
    weight = np.where(inside, 1.0, stop_weight)
    offsets = np.arange(first, last + 1)
    basis = np.exp(-2j * np.pi * np.outer(frequency / SAMPLE_RATE, offsets))
    taps, *_ = np.linalg.lstsq(basis * weight[:, None], target * weight, rcond=None)
    return offsets, taps


def bank_bins(lanes, length_km, overlap=cdc.OVERLAP, gain=1.0, delay=0.0, fit="span"):
    """H[k] of the limited response in bin order, before quantization. With
    ``fit="band"`` the response is fitted to the signal band, otherwise it is
    cut to the span."""
    size = cdc.cdc_n(lanes, overlap)
    if fit == "band":
        offsets, taps = band_fitted_response(lanes, length_km, overlap, delay)
    else:
        offsets, taps = impulse_response(lanes, length_km, overlap, delay)
    response = np.zeros(size, dtype=complex)
    response[offsets % size] = taps
    return gain * np.fft.fft(response)


def quantize(bins):
    """Signed 2.10 coefficients, rounded and saturated: (I, Q) arrays."""
    bins = np.asarray(bins)
    coef_i = saturate(np.round(bins.real * cdc.COEF_ONE).astype(np.int64), cdc.COEF_W)
    coef_q = saturate(np.round(bins.imag * cdc.COEF_ONE).astype(np.int64), cdc.COEF_W)
    return coef_i, coef_q


def bank(lanes, length_km, overlap=cdc.OVERLAP, gain=1.0, delay=0.0, fit="span"):
    """Coefficients that firmware loads for ``length_km`` of fibre."""
    return quantize(bank_bins(lanes, length_km, overlap, gain, delay, fit))


def words(coef_i, coef_q):
    """CDC_DATA words of a bank, bin 0 first."""
    return [cdc.coefficient_word(value_i, value_q) for value_i, value_q in zip(coef_i, coef_q)]


def mean_power(coef_i, coef_q):
    """Mean |H|^2 of a quantized bank."""
    return float(np.mean((np.asarray(coef_i) ** 2 + np.asarray(coef_q) ** 2)) / cdc.COEF_ONE ** 2)


def kept_energy(lanes, length_km, overlap=cdc.OVERLAP):
    """Share of the ideal response's energy that lies inside the span."""
    size = cdc.cdc_n(lanes, overlap)
    count = size * DENSE
    frequency = np.fft.fftfreq(count, 1.0 / SAMPLE_RATE)
    dense = np.fft.ifft(compensator_response(frequency, length_km))
    _, taps = impulse_response(lanes, length_km, overlap)
    return float(np.sum(np.abs(taps) ** 2) / np.sum(np.abs(dense) ** 2))


def link_check(lanes, length_km, seed, symbols, snr_db, fit="span"):
    """Float receiver on a link of ``length_km``: SNR of the best 25-tap
    float FFE behind no compensator, the quantized bank in overlap-save, and
    the ideal compensator over the whole sequence."""
    from model import float_rx, targets

    config = stimulus.LinkConfig(length_km=length_km, snr_db=snr_db)
    link = stimulus.make_link(np.random.default_rng(seed), symbols, config)
    word = stimulus.offset_word(link.offset_hz)
    coef_i, coef_q = bank(lanes, length_km, fit=fit)
    compensator = float_rx.Compensator((coef_i + 1j * coef_q) / cdc.COEF_ONE, lanes,
                                       cdc.cdc_delay(lanes))
    received = float_rx.receive(targets.float_intensity(link.codes), word, compensator=compensator)
    plain = received["uncompensated"]
    frequency = np.fft.fftfreq(plain.size, 1.0 / SAMPLE_RATE)
    ideal = np.fft.ifft(np.fft.fft(plain) * compensator_response(frequency, length_km))
    reference = link.symbols * np.sqrt(10.0)
    result = {}
    for name, baseband in (("none", plain), ("bank", received["baseband"]), ("ideal", ideal)):
        snr, delay, _ = targets.best_float_ffe(baseband, reference, 100, symbols // 2,
                                               delays=range(-10, 100))
        result[name] = (snr, delay)
    return result


def main():
    parser = argparse.ArgumentParser(description="Print the compensator bank for a fibre length.")
    parser.add_argument("--lanes", type=int, default=140)
    parser.add_argument("--km", type=float, default=80.0)
    parser.add_argument("--words", action="store_true", help="print the CDC_DATA words")
    parser.add_argument("--link", action="store_true",
                        help="compare the bank with the ideal compensator on a float link")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--symbols", type=int, default=30_000)
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--fit", choices=("span", "band"), default="span",
                        help="cut the response to the span or fit it to the signal band")
    args = parser.parse_args()
    coef_i, coef_q = bank(args.lanes, args.km, fit=args.fit)
    first, last = cdc.span(args.lanes)
    print(f"{args.lanes} lanes, {args.km:g} km: CDC_N {coef_i.size}, span {first} to {last}, "
          f"energy kept {100 * kept_energy(args.lanes, args.km):.3f} %, mean |H|^2 "
          f"{mean_power(coef_i, coef_q):.4f}")
    if args.words:
        for index, word in enumerate(words(coef_i, coef_q)):
            print(f"{index:3d} 0x{word:08x}")
    if args.link:
        result = link_check(args.lanes, args.km, args.seed, args.symbols, args.snr, args.fit)
        for name, (snr, delay) in result.items():
            print(f"float FFE behind {name:5s}: {snr:6.2f} dB at decision delay {delay}")
        # The bank must come within 0.1 dB of the ideal compensator, and its
        # delay must be the ideal one plus CDC_DELAY.
        good = (result["bank"][0] > result["ideal"][0] - 0.1
                and result["bank"][1] == result["ideal"][1] + cdc.cdc_delay(args.lanes))
        print("bank matches the ideal compensator" if good else "FAIL: bank differs from the ideal")
        return 0 if good else 1
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
