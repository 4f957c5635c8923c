#!/usr/bin/env python3
"""Accuracy budget of the dispersion compensator's FFT pair.

Runs a unit-coefficient bank (forward FFT, H = 1, inverse FFT) through a
fixed-point sketch of the radix-2^2 pipeline and prints the loss of output
SNR against the 3.7 input, with the stage widths that the sketch needs.
This is a design aid, not the bit-exact model.
"""

import argparse
import math

import numpy as np

FIELD_W = 10
FIELD_FRAC = 7
SIGNAL_POWER = 1.0 / 11.0  # baseband field power at 10 dB CSPR
SNR_DB = 20.0
BUDGET_DB = 0.05


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def twiddle(size, exponent, frac):
    angle = 2.0 * math.pi * exponent / size
    return (round_half_away(math.cos(angle) * 2**frac),
            round_half_away(-math.sin(angle) * 2**frac))


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


QUARTER_ORDER = (0, 2, 1, 3)  # twiddle exponent factor of quarter q


def stage_plan(size):
    """Block sizes of the radix-2^2 pairs and whether a radix-2 stage ends."""
    bits = size.bit_length() - 1
    sizes = [size >> (2 * pair) for pair in range(bits // 2)]
    return sizes, bits % 2 == 1


def twiddle_tables(size, frac):
    tables = []
    sizes, _ = stage_plan(size)
    for length in sizes:
        if length == 4:
            continue
        real = np.zeros(length, dtype=np.int64)
        imag = np.zeros(length, dtype=np.int64)
        for quarter in range(4):
            for n3 in range(length // 4):
                exponent = n3 * QUARTER_ORDER[quarter]
                real[quarter * length // 4 + n3], imag[quarter * length // 4 + n3] = \
                    twiddle(length, exponent, frac)
        tables.append((length, real, imag))
    return tables


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


class Fft:
    """Fixed-point sketch: exact butterflies, one rounding per twiddle stage."""

    def __init__(self, size, frac, shift):
        self.size = size
        self.bits = size.bit_length() - 1
        self.frac = frac
        self.shift = shift
        self.tables = {length: (real, imag) for length, real, imag in twiddle_tables(size, frac)}
        self.peak = []

    def __call__(self, real, imag):
        real = real.astype(np.int64).copy()
        imag = imag.astype(np.int64).copy()
        rows = real.shape[0]
        self.peak = []
        sizes, radix2 = stage_plan(self.size)
        for length in sizes:
            half = length // 2
            quarter = length // 4
            real = real.reshape(rows, -1, 2, half)
            imag = imag.reshape(rows, -1, 2, half)
            real = np.stack((real[:, :, 0] + real[:, :, 1], real[:, :, 0] - real[:, :, 1]), axis=2)
            imag = np.stack((imag[:, :, 0] + imag[:, :, 1], imag[:, :, 0] - imag[:, :, 1]), axis=2)
            self.peak.append(max(np.abs(real).max(), np.abs(imag).max()))
            # -j on the last quarter
            swap = real[:, :, 1, quarter:].copy()
            real[:, :, 1, quarter:] = imag[:, :, 1, quarter:]
            imag[:, :, 1, quarter:] = -swap
            real = real.reshape(rows, -1, 2, quarter)
            imag = imag.reshape(rows, -1, 2, quarter)
            real = np.stack((real[:, :, 0] + real[:, :, 1], real[:, :, 0] - real[:, :, 1]), axis=2)
            imag = np.stack((imag[:, :, 0] + imag[:, :, 1], imag[:, :, 0] - imag[:, :, 1]), axis=2)
            real = real.reshape(rows, -1, length)
            imag = imag.reshape(rows, -1, length)
            self.peak.append(max(np.abs(real).max(), np.abs(imag).max()))
            if length in self.tables:
                table_real, table_imag = self.tables[length]
                product_real = table_real * real - table_imag * imag
                product_imag = table_imag * real + table_real * imag
                real = round_shift(product_real, self.frac + self.shift)
                imag = round_shift(product_imag, self.frac + self.shift)
                self.peak.append(max(np.abs(real).max(), np.abs(imag).max()))
            real = real.reshape(rows, self.size)
            imag = imag.reshape(rows, self.size)
        if radix2:
            real = real.reshape(rows, -1, 2, 1)
            imag = imag.reshape(rows, -1, 2, 1)
            real = np.stack((real[:, :, 0] + real[:, :, 1], real[:, :, 0] - real[:, :, 1]), axis=2)
            imag = np.stack((imag[:, :, 0] + imag[:, :, 1], imag[:, :, 0] - imag[:, :, 1]), axis=2)
            real = real.reshape(rows, self.size)
            imag = imag.reshape(rows, self.size)
            self.peak.append(max(np.abs(real).max(), np.abs(imag).max()))
        order = np.array([bit_reverse(k, self.bits) for k in range(self.size)])
        return real[:, order], imag[:, order]

    @property
    def twiddle_stages(self):
        return len(self.tables)


def check_float(size, frac):
    rng = np.random.default_rng(1)
    real = rng.integers(-512, 512, (4, size))
    imag = rng.integers(-512, 512, (4, size))
    fft = Fft(size, 20, 0)
    out_real, out_imag = fft(real << 16, imag << 16)
    reference = np.fft.fft(real + 1j * imag, axis=1)
    error = np.abs((out_real + 1j * out_imag) / 2**16 - reference).max()
    return error


def saturate(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def chain(real, imag, size, guard, frac, forward_shift, inverse_shift):
    forward = Fft(size, frac, forward_shift)
    inverse = Fft(size, frac, inverse_shift)
    spectrum_real, spectrum_imag = forward(real << guard, imag << guard)
    # unit bank: H = 1 + 0j is exact in any product format at the FFT's own scale
    back_imag, back_real = inverse(spectrum_imag, spectrum_real)
    final_shift = forward.bits + guard - (forward_shift + inverse_shift) * forward.twiddle_stages
    unrounded = (back_real + 1j * back_imag) * 2.0**-final_shift
    if final_shift > 0:
        back_real = round_shift(back_real, final_shift)
        back_imag = round_shift(back_imag, final_shift)
    else:
        back_real = back_real << -final_shift
        back_imag = back_imag << -final_shift
    return (saturate(back_real, FIELD_W), saturate(back_imag, FIELD_W),
            forward.peak, inverse.peak, final_shift, unrounded)


def snr_db(reference, measured):
    error = measured - reference
    return 10 * math.log10(np.mean(np.abs(reference) ** 2) / np.mean(np.abs(error) ** 2))


def quantize(signal):
    scale = 2**FIELD_FRAC
    real = saturate(np.round(signal.real * scale).astype(np.int64), FIELD_W)
    imag = saturate(np.round(signal.imag * scale).astype(np.int64), FIELD_W)
    return real, imag


def budget(size, guard, frac, forward_shift, inverse_shift, blocks, seed):
    rng = np.random.default_rng(seed)
    shape = (blocks, size)
    clean = np.sqrt(SIGNAL_POWER / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    noise_power = SIGNAL_POWER * 10 ** (-SNR_DB / 10)
    noise = np.sqrt(noise_power / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    real, imag = quantize(clean + noise)
    out_real, out_imag, forward_peak, inverse_peak, final_shift, unrounded = chain(
        real, imag, size, guard, frac, forward_shift, inverse_shift)
    internal = unrounded - (real + 1j * imag)
    internal_rms = math.sqrt(np.mean(internal.real**2 + internal.imag**2) / 2)
    scale = 2.0**-FIELD_FRAC
    snr_in = snr_db(clean, (real + 1j * imag) * scale)
    snr_out = snr_db(clean, (out_real + 1j * out_imag) * scale)
    exact = np.mean((out_real == real) & (out_imag == imag))
    return snr_in, snr_out, exact, forward_peak, inverse_peak, final_shift, internal_rms


def full_scale_roundtrip(size, guard, frac, forward_shift, inverse_shift, seed):
    """Worst-case inputs: rails, a full-scale tone and random full-scale noise."""
    rng = np.random.default_rng(seed)
    rows = [np.full(size, 511), np.full(size, -512), rng.integers(-512, 512, size)]
    tone = np.exp(2j * np.pi * 5 * np.arange(size) / size) * 511
    real = np.array(rows + [np.round(tone.real).astype(np.int64)])
    imag = np.array(rows[::-1] + [np.round(tone.imag).astype(np.int64)])
    out_real, out_imag, forward_peak, inverse_peak, _, _ = chain(
        real, imag, size, guard, frac, forward_shift, inverse_shift)
    error = max(np.abs(out_real - real).max(), np.abs(out_imag - imag).max())
    return error, forward_peak, inverse_peak


def width_of(peak):
    return int(peak).bit_length() + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--size", type=int, nargs="+", default=[32, 64, 256])
    parser.add_argument("--guard", type=int, default=2, help="fraction bits added at the forward input")
    parser.add_argument("--frac", type=int, default=12, help="twiddle fraction bits")
    parser.add_argument("--forward-shift", type=int, default=0)
    parser.add_argument("--inverse-shift", type=int, default=2)
    parser.add_argument("--blocks", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--sweep", action="store_true", help="also sweep guard bits and twiddle bits")
    args = parser.parse_args()

    print(f"signal power {SIGNAL_POWER:.4f}, SNR {SNR_DB} dB, budget {BUDGET_DB} dB")
    failed = False
    for size in args.size:
        error = check_float(size, args.frac)
        print(f"N = {size}: float check of the sketch against numpy.fft, max error {error:.2e}")
        snr_in, snr_out, exact, forward_peak, inverse_peak, final_shift, internal_rms = budget(
            size, args.guard, args.frac, args.forward_shift, args.inverse_shift, args.blocks, args.seed)
        loss = snr_in - snr_out
        worst, worst_forward, worst_inverse = full_scale_roundtrip(
            size, args.guard, args.frac, args.forward_shift, args.inverse_shift, args.seed)
        print(f"  guard {args.guard}, twiddle fraction {args.frac}, shifts {args.forward_shift}/"
              f"{args.inverse_shift}, final shift {final_shift}")
        print(f"  SNR in {snr_in:.3f} dB, out {snr_out:.3f} dB, loss {loss:.4f} dB, "
              f"samples returned exactly {100 * exact:.2f} %")
        print(f"  error ahead of the output rounding {internal_rms:.4f} LSB rms per component")
        print(f"  full-scale round trip, largest error {worst} LSB")
        print("  forward peak width per step (noise, full scale): "
              + " ".join(f"{width_of(a)}/{width_of(b)}" for a, b in zip(forward_peak, worst_forward)))
        print("  inverse peak width per step (noise, full scale): "
              + " ".join(f"{width_of(a)}/{width_of(b)}" for a, b in zip(inverse_peak, worst_inverse)))
        if loss > BUDGET_DB:
            failed = True
        if args.sweep:
            for guard in range(0, 6):
                for frac in (8, 10, 11, 12, 14):
                    snr_in, snr_out, exact, _, _, _, _ = budget(
                        size, guard, frac, args.forward_shift, args.inverse_shift, args.blocks // 4, args.seed)
                    print(f"    guard {guard} frac {frac}: loss {snr_in - snr_out:.4f} dB, "
                          f"exact {100 * exact:.2f} %")
    print("budget met" if not failed else "budget missed")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
