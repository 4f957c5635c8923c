import argparse
import math
import time

import numpy as np

F = 12  # twiddle fraction bits
K = 2896  # 2^F / sqrt(2), rounded
QUARTER_EXPONENT = (0, 2, 1, 3)  # r(c) of quarter c
INT64_BITS = 62  # widest value that stays in int64 arithmetic


# SIZES
def size_bits(size):
    bits = int(size).bit_length() - 1
    if size < 8 or size != 1 << bits:
        raise ValueError(f"N = {size} is not a power of two from 8")
    return bits


def pair_lengths(size):
    """Block sizes of the radix-2^2 pairs, N down to 4 or 8."""
    bits = size_bits(size)
    return [size >> (2 * pair) for pair in range(bits // 2)]


def twiddle_stages(size):
    return (size_bits(size) + 1) // 2 - 1


def latency(size):
    return 3 * twiddle_stages(size) + 1


def bit_reverse(size):
    bits = size_bits(size)
    index = np.arange(size)
    result = np.zeros(size, dtype=np.int64)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result


# TWIDDLES
def round_half_away(value):
    value = np.asarray(value, dtype=np.float64)
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


def twiddle(length, exponent, frac=F):
    """C_r and C_i of exponent e in a block of `length` points."""
    angle = 2.0 * np.pi * np.asarray(exponent, dtype=np.float64) / length
    real = round_half_away(2.0**frac * np.cos(angle)).astype(np.int64)
    imag = round_half_away(-(2.0**frac) * np.sin(angle)).astype(np.int64)
    return real, imag


def exponents(length):
    """Exponent e of every point of a block, by quarter c and offset n3."""
    offset = np.arange(length // 4)
    return np.array([offset * factor for factor in QUARTER_EXPONENT], dtype=np.int64)


# WIDTHS
def floor_log2(value):
    return math.frexp(value)[1] - 1


def step_widths(size, in_w, guard, shift, frac=F):
    """(step name, width) for the input and every step, as the notes derive them."""
    width = in_w + guard
    modulus = math.sqrt(2.0) * 2.0 ** (width - 1)
    steps = [("input", width)]

    def butterfly(name):
        nonlocal width, modulus
        modulus = 2.0 * modulus
        width = min(width + 1, floor_log2(modulus) + 2)
        steps.append((name, width))

    for length in pair_lengths(size):
        butterfly(f"pair {length} layer 1")
        butterfly(f"pair {length} layer 2")
        if length > 4:
            modulus = modulus * (1.0 + 2.0**-frac) / 2.0**shift + 1.0
            width = min(width + 1 - shift, floor_log2(modulus) + 2)
            steps.append((f"pair {length} twiddle", width))
    if size_bits(size) % 2:
        butterfly("radix-2")
    return steps


def out_width(size, in_w, guard, shift, frac=F):
    return step_widths(size, in_w, guard, shift, frac)[-1][1]


# TRANSFORM
class Fft:
    """Bit-exact bqk_fft: exact butterflies, one rounding per twiddle stage."""

    def __init__(self, size, in_w, guard=0, shift=0, inverse=0, frac=F):
        self.size = size
        self.bits = size_bits(size)
        self.in_w = in_w
        self.guard = guard
        self.shift = shift
        self.inverse = int(inverse)
        self.frac = frac
        self.steps = step_widths(size, in_w, guard, shift, frac)
        self.out_w = self.steps[-1][1]
        self.latency = latency(size)
        self.twiddle_stages = twiddle_stages(size)
        self.order = bit_reverse(size)
        self.tables = {length: twiddle(length, exponents(length), frac)
                       for length in pair_lengths(size) if length > 4}
        # The twiddle products need width + frac + 2 bits.
        widest = max(width for _, width in self.steps) + frac + 2
        self.dtype = np.int64 if widest <= INT64_BITS else object

    @property
    def scale(self):
        """Gain of the transform against the plain DFT, 2^(GUARD - T*SHIFT)."""
        return 2.0 ** (self.guard - self.twiddle_stages * self.shift)

    def _run(self, real, imag, rotate, trace):
        size = self.size
        rows = real.shape[0]

        def record(name):
            if trace is not None:
                trace.append((name, real.reshape(rows, size), imag.reshape(rows, size)))

        record("input")
        for length in pair_lengths(size):
            shape = (rows, size // length, 4, length // 4)
            real = real.reshape(shape)
            imag = imag.reshape(shape)
            x0r, x1r, x2r, x3r = (real[:, :, c] for c in range(4))
            x0i, x1i, x2i, x3i = (imag[:, :, c] for c in range(4))

            # first layer, -j(p + jq) = q - jp
            u0r, u0i = x0r + x2r, x0i + x2i
            u1r, u1i = x1r + x3r, x1i + x3i
            u2r, u2i = x0r - x2r, x0i - x2i
            u3r, u3i = x1i - x3i, x3r - x1r
            real = np.stack((u0r, u1r, u2r, u3r), axis=2)
            imag = np.stack((u0i, u1i, u2i, u3i), axis=2)
            record(f"pair {length} layer 1")

            # second layer
            real = np.stack((u0r + u1r, u0r - u1r, u2r + u3r, u2r - u3r), axis=2)
            imag = np.stack((u0i + u1i, u0i - u1i, u2i + u3i, u2i - u3i), axis=2)
            record(f"pair {length} layer 2")

            if length > 4:
                real, imag = rotate(length, real, imag)
                record(f"pair {length} twiddle")
            real = real.reshape(rows, size)
            imag = imag.reshape(rows, size)

        if self.bits % 2:
            real = real.reshape(rows, size // 2, 2)
            imag = imag.reshape(rows, size // 2, 2)
            real = np.stack((real[:, :, 0] + real[:, :, 1], real[:, :, 0] - real[:, :, 1]), axis=2)
            imag = np.stack((imag[:, :, 0] + imag[:, :, 1], imag[:, :, 0] - imag[:, :, 1]), axis=2)
            real = real.reshape(rows, size)
            imag = imag.reshape(rows, size)
            record("radix-2")
        return real[:, self.order], imag[:, self.order]

    def _rotate_exact(self, length, real, imag):
        table_real, table_imag = self.tables[length]
        if self.dtype is object:
            table_real = table_real.astype(object)
            table_imag = table_imag.astype(object)
        total = self.frac + self.shift
        half = 1 << (total - 1)
        rotated_real = (table_real * real - table_imag * imag + half) >> total
        rotated_imag = (table_imag * real + table_real * imag + half) >> total
        return rotated_real, rotated_imag

    def _rotate_linear(self, length, real, imag):
        table_real, table_imag = self.tables[length]
        scale = 2.0 ** -(self.frac + self.shift)
        return ((table_real * real - table_imag * imag) * scale,
                (table_imag * real + table_real * imag) * scale)

    def __call__(self, i, q, trace=None):
        """Port values in, port values out: o_i and o_q of every vector."""
        i = np.asarray(i)
        q = np.asarray(q)
        shape = np.broadcast_shapes(i.shape, q.shape)
        if shape[-1] != self.size:
            raise ValueError(f"vectors of {self.size} points expected, got shape {shape}")
        i = np.broadcast_to(i, shape).reshape(-1, self.size)
        q = np.broadcast_to(q, shape).reshape(-1, self.size)
        low, high = -(1 << (self.in_w - 1)), (1 << (self.in_w - 1)) - 1
        if min(i.min(), q.min()) < low or max(i.max(), q.max()) > high:
            raise ValueError(f"input outside {self.in_w} signed bits")
        real, imag = (q, i) if self.inverse else (i, q)
        real = real.astype(np.int64).astype(self.dtype) << self.guard
        imag = imag.astype(np.int64).astype(self.dtype) << self.guard
        real, imag = self._run(real, imag, self._rotate_exact, trace)
        out_i, out_q = (imag, real) if self.inverse else (real, imag)
        if self.dtype is not object:
            out_i = out_i.astype(np.int64)
            out_q = out_q.astype(np.int64)
        return out_i.reshape(shape), out_q.reshape(shape)

    # WORST CASES
    def linear_steps(self):
        """Complex gain of every point of every step from every internal input x[n],
        with the rounding left out: a list of (name, N x N array [point, n])."""
        trace = []
        identity = np.eye(self.size) * 2.0**self.guard
        self._run(identity, np.zeros_like(identity), self._rotate_linear, trace)
        return [(name, (real + 1j * imag).T) for name, real, imag in trace]

    def extreme_input(self, gains, part="real", sign=1):
        """Port vectors that drive one component of one point to its largest
        value (sign 1) or its most negative value (sign -1), from the gains of
        that point; every input component sits on a rail."""
        gain_a = gains.real if part == "real" else gains.imag
        gain_b = -gains.imag if part == "real" else gains.real
        high, low = (1 << (self.in_w - 1)) - 1, -(1 << (self.in_w - 1))
        a = np.where(sign * gain_a >= 0, high, low).astype(np.int64)
        b = np.where(sign * gain_b >= 0, high, low).astype(np.int64)
        return (b, a) if self.inverse else (a, b)


def check_fits(model, trace):
    """Steps whose values leave the width that the notes give them."""
    problems = []
    for (name, real, imag), (step, width) in zip(trace, model.steps):
        assert name == step, (name, step)
        low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
        smallest = min(int(real.min()), int(imag.min()))
        largest = max(int(real.max()), int(imag.max()))
        if smallest < low or largest > high:
            problems.append(f"{name}: {smallest} .. {largest} outside {width} bits")
    return problems


# SELF-CHECK
NOTES_WIDTHS = {  # forward and inverse widths, step by step, from the notes
    32: ("12, 13 14 15, 16 17 17, 18", "18, 19 20 19, 20 21 19, 20"),
    64: ("12, 13 14 15, 16 17 17, 18 19", "19, 20 21 20, 21 22 20, 21 22"),
    256: ("12, 13 14 15, 16 17 17, 18 19 19, 20 21", "21, 22 23 22, 23 24 22, 23 24 22, 23 24"),
}
NOTES_LATENCY = {32: 7, 64: 7, 256: 10}
NOTES_TWIDDLES_256 = {1: (4095, -101), 2: (4091, -201), 3: (4085, -301), 32: (2896, -2896), 64: (0, -4096)}
FIELD_W = 10
FIELD_GUARD = 2
INVERSE_SHIFT = 2


def forward_model(size, frac=F):
    return Fft(size, FIELD_W, FIELD_GUARD, 0, 0, frac)


def inverse_model(size, frac=F):
    return Fft(size, out_width(size, FIELD_W, FIELD_GUARD, 0), 0, INVERSE_SHIFT, 1, frac)


def reference(model, i, q):
    """Float transform that the notes' Scale section states."""
    values = (np.asarray(i, dtype=np.float64) + 1j * np.asarray(q, dtype=np.float64))
    if model.inverse:
        return model.scale * model.size * np.fft.ifft(values, axis=-1)
    return model.scale * np.fft.fft(values, axis=-1)


def literal(model, i, q):
    """One vector point by point, in the order the notes write the steps."""
    size = model.size
    points = [(int(b), int(a)) if model.inverse else (int(a), int(b)) for a, b in zip(i, q)]
    x = [[a << model.guard, b << model.guard] for a, b in points]
    total = model.frac + model.shift
    for length in pair_lengths(size):
        quarter = length // 4
        for base in range(0, size, length):
            for n3 in range(quarter):
                x0, x1, x2, x3 = (x[base + n3 + c * quarter] for c in range(4))
                u0 = [x0[0] + x2[0], x0[1] + x2[1]]
                u1 = [x1[0] + x3[0], x1[1] + x3[1]]
                u2 = [x0[0] - x2[0], x0[1] - x2[1]]
                u3 = [x1[1] - x3[1], -(x1[0] - x3[0])]
                x[base + n3] = [u0[0] + u1[0], u0[1] + u1[1]]
                x[base + n3 + quarter] = [u0[0] - u1[0], u0[1] - u1[1]]
                x[base + n3 + 2 * quarter] = [u2[0] + u3[0], u2[1] + u3[1]]
                x[base + n3 + 3 * quarter] = [u2[0] - u3[0], u2[1] - u3[1]]
            if length > 4:
                for offset in range(length):
                    exponent = (offset % quarter) * QUARTER_EXPONENT[offset // quarter]
                    angle = 2.0 * math.pi * exponent / length
                    c_r = int(round_half_away(2.0**model.frac * math.cos(angle)))
                    c_i = int(round_half_away(-(2.0**model.frac) * math.sin(angle)))
                    a, b = x[base + offset]
                    x[base + offset] = [(c_r * a - c_i * b + (1 << (total - 1))) >> total,
                                        (c_i * a + c_r * b + (1 << (total - 1))) >> total]
    if model.bits % 2:
        for t in range(size // 2):
            first, second = x[2 * t], x[2 * t + 1]
            x[2 * t] = [first[0] + second[0], first[1] + second[1]]
            x[2 * t + 1] = [first[0] - second[0], first[1] - second[1]]
    result = [x[int(position)] for position in bit_reverse(size)]
    real = np.array([point[0] for point in result], dtype=object)
    imag = np.array([point[1] for point in result], dtype=object)
    return (imag, real) if model.inverse else (real, imag)


def random_ports(rng, model, rows):
    high = 1 << (model.in_w - 1)
    return (rng.integers(-high, high, (rows, model.size)), rng.integers(-high, high, (rows, model.size)))


def self_check(sizes, rows, seed):
    rng = np.random.default_rng(seed)
    failures = []

    def expect(condition, text):
        print(("ok    " if condition else "FAIL  ") + text)
        if not condition:
            failures.append(text)

    # constants
    expect(twiddle(8, 1)[0] == K, f"K = {K}")
    for exponent, values in NOTES_TWIDDLES_256.items():
        seen = tuple(int(value) for value in twiddle(256, exponent))
        expect(seen == values, f"L = 256, e = {exponent}: C = {seen}, notes {values}")
    nearest = 1.0
    for length in (8, 16, 32, 64, 128, 256):
        angle = 2.0 * np.pi * np.arange(3 * length // 4) / length
        for values in (2.0**F * np.cos(angle), 2.0**F * np.sin(angle)):
            nearest = min(nearest, float(np.min(np.abs(np.abs(values - np.floor(values)) - 0.5))))
    expect(nearest > 0.01, f"no twiddle constant within 0.01 of a tie up to L = 256 (nearest {nearest:.4f})")

    # widths and latency against the notes' tables
    for size, (forward_text, inverse_text) in NOTES_WIDTHS.items():
        for model, text in ((forward_model(size), forward_text), (inverse_model(size), inverse_text)):
            seen = ", ".join(" ".join(str(width) for _, width in group) for group in _groups(model))
            kind = "inverse" if model.inverse else "forward"
            expect(seen == text, f"N = {size} {kind} widths {seen}, notes {text}")
        expect(latency(size) == NOTES_LATENCY[size], f"N = {size} latency {latency(size)}")

    for size in sizes:
        # structure, order, signs and the I/Q swap, with near-exact twiddles
        for inverse in (0, 1):
            model = Fft(size, 16, 24, 1, inverse, frac=40)
            i, q = random_ports(rng, model, 8)
            out_i, out_q = model(i, q)
            expected = reference(model, i, q)
            seen = out_i.astype(np.float64) + 1j * out_q.astype(np.float64)
            error = float(np.max(np.abs(seen - expected)) / np.max(np.abs(expected)))
            expect(error < 1e-9, f"N = {size} inverse {inverse}: F = 40 against numpy.fft, "
                                 f"largest error {error:.1e} of the peak")

        # the vectorized steps against the notes' loops, point by point
        for model in (forward_model(size), inverse_model(size), Fft(size, 7, 1, 1, 0), Fft(size, 12, 3, 2, 1)):
            i, q = random_ports(rng, model, 3)
            vector_i, vector_q = model(i, q)
            same = all(np.array_equal(vector_i[row], literal_i) and np.array_equal(vector_q[row], literal_q)
                       for row, (literal_i, literal_q) in enumerate(literal(model, *pair) for pair in zip(i, q)))
            expect(same, f"N = {size} IN_W {model.in_w} GUARD {model.guard} SHIFT {model.shift} "
                         f"INVERSE {model.inverse}: vectorized model equals the point-by-point loops")

        # the compensator's settings with F = 12
        for model in (forward_model(size), inverse_model(size)):
            kind = "inverse" if model.inverse else "forward"
            i, q = random_ports(rng, model, rows)
            start = time.perf_counter()
            out_i, out_q = model(i, q)
            seconds = (time.perf_counter() - start) / rows
            expected = reference(model, i, q)
            error = (out_i + 1j * out_q) - expected
            rms = math.sqrt(float(np.mean(np.abs(error) ** 2)) / 2)
            relative = float(np.max(np.abs(error)) / np.max(np.abs(expected)))
            expect(relative < 2e-3, f"N = {size} {kind}: F = 12 against numpy.fft, {rms:.3f} LSB rms, "
                                    f"largest {relative:.1e} of the peak, {1e3 * seconds:.3f} ms a vector")
            trace = []
            model(i, q, trace)
            problems = check_fits(model, trace)
            expect(not problems, f"N = {size} {kind}: random full-scale vectors within the step widths "
                                 + "; ".join(problems))

            # every component of every step driven to both of its extremes
            worst = []
            for name, gains in model.linear_steps():
                for part in ("real", "imag"):
                    size_of = np.sum(np.abs(gains.real if part == "real" else gains.imag), axis=1) + \
                        np.sum(np.abs(gains.imag if part == "real" else gains.real), axis=1)
                    point = int(np.argmax(size_of))
                    for sign in (1, -1):
                        worst.append(model.extreme_input(gains[point], part, sign))
            i = np.array([pair[0] for pair in worst])
            q = np.array([pair[1] for pair in worst])
            trace = []
            model(i, q, trace)
            problems = check_fits(model, trace)
            expect(not problems, f"N = {size} {kind}: {len(worst)} extreme vectors within the step widths "
                                 + "; ".join(problems))

    # the unit chain of the Accuracy section returns every sample exactly
    for size in sizes:
        forward, inverse = forward_model(size), inverse_model(size)
        scale = 1.0 / 11.0
        shape = (rows, size)
        field = np.sqrt(scale / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
        i = np.clip(np.round(field.real * 128), -512, 511).astype(np.int64)
        q = np.clip(np.round(field.imag * 128), -512, 511).astype(np.int64)
        back_i, back_q = inverse(*forward(i, q))
        final = size_bits(size) + FIELD_GUARD - INVERSE_SHIFT * twiddle_stages(size)
        back_i = (back_i + (1 << (final - 1))) >> final
        back_q = (back_q + (1 << (final - 1))) >> final
        exact = float(np.mean((back_i == i) & (back_q == q)))
        expect(exact == 1.0, f"N = {size}: unit chain returns {100 * exact:.2f} % of the samples exactly "
                             f"(shift {final})")
    return failures


def _groups(model):
    """The notes' grouping of the widths: the input, then one group a pair."""
    steps = model.steps
    groups = [[steps[0]]]
    for step in steps[1:]:
        if step[0].endswith("layer 1") or step[0] == "radix-2":
            groups.append([])
        groups[-1].append(step)
    return groups


def main():
    parser = argparse.ArgumentParser(description="Check the FFT model against the notes and numpy.fft.")
    parser.add_argument("--size", type=int, nargs="+", default=[8, 16, 32, 64, 128, 256])
    parser.add_argument("--rows", type=int, default=500)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    failures = self_check(args.size, args.rows, args.seed)
    print(f"{len(failures)} checks failed" if failures else "all checks passed")
    return 1 if failures else 0


if __name__ == "__main__":
    raise SystemExit(main())
