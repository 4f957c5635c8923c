import argparse
import os
import sys
from collections import deque

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import fft  # noqa: E402
from model.fixed import is_saturated, saturate  # noqa: E402
from model.recon import Delay, Port, TagDelay  # noqa: E402

OVERLAP = 48
FIELD_W = 10
COEF_W = 12
COEF_FRAC = 10
COEF_ONE = 1 << COEF_FRAC  # 1.0 in signed 2.10
COEF_MASK = (1 << COEF_W) - 1
DATA_Q_SHIFT = 16  # CDC_DATA holds I in [11:0] and Q in [27:16]


# SIZES
def cdc_n(lanes, overlap=OVERLAP):
    size = 1
    while size < lanes + overlap:
        size *= 2
    return size


def cdc_delay(lanes, overlap=OVERLAP):
    return 2 * ((cdc_n(lanes, overlap) - lanes) // 4)


def span(lanes, overlap=OVERLAP):
    """First and last offset m of an impulse response h[m] that a bank can
    describe exactly, the centre at m = 0."""
    size = cdc_n(lanes, overlap)
    delay = cdc_delay(lanes, overlap)
    return -delay, size - lanes - delay


def history_blocks(lanes, overlap=OVERLAP):
    """Earlier blocks that the window reaches into."""
    size = cdc_n(lanes, overlap)
    return -(-(size - lanes) // lanes)


def latency(lanes, overlap=OVERLAP):
    """Cycles from the unit's input to its output: the window, two FFTs, the
    pre-add, the multiplies, the product rounding and the output stage."""
    return 2 * fft.latency(cdc_n(lanes, overlap)) + 5


def output_shift(size):
    """Right shift of the inverse output back to the 3.7 field."""
    return fft.size_bits(size) + fft.FIELD_GUARD - fft.INVERSE_SHIFT * fft.twiddle_stages(size)


# COEFFICIENT WORDS
def coefficient_word(value_i, value_q):
    return (int(value_i) & COEF_MASK) | (int(value_q) & COEF_MASK) << DATA_Q_SHIFT


def word_coefficient(word):
    value_i = word & COEF_MASK
    value_q = word >> DATA_Q_SHIFT & COEF_MASK
    half = 1 << (COEF_W - 1)
    return (value_i ^ half) - half, (value_q ^ half) - half


def unit_bank(size):
    return np.full(size, COEF_ONE, dtype=np.int64), np.zeros(size, dtype=np.int64)


# ONE BLOCK
class Transform:
    """The arithmetic of one window: forward FFT, H product, inverse FFT and
    the output rounding, bit for bit."""

    def __init__(self, lanes, overlap=OVERLAP):
        self.lanes = lanes
        self.size = cdc_n(lanes, overlap)
        self.delay = cdc_delay(lanes, overlap)
        self.forward = fft.forward_model(self.size)
        self.inverse = fft.inverse_model(self.size)
        self.product_w = self.inverse.in_w
        self.shift = output_shift(self.size)
        self.first = self.size - lanes - self.delay

    def product(self, bins_i, bins_q, coef_i, coef_q):
        """Per-bin product with H, rounded half up once and saturated to the
        inverse FFT's input; returns (I, Q, saturated count)."""
        real = bins_i * coef_i - bins_q * coef_q
        imag = bins_i * coef_q + bins_q * coef_i
        half = 1 << (COEF_FRAC - 1)
        real = (real + half) >> COEF_FRAC
        imag = (imag + half) >> COEF_FRAC
        clipped = is_saturated(real, self.product_w) | is_saturated(imag, self.product_w)
        return (saturate(real, self.product_w), saturate(imag, self.product_w),
                int(np.count_nonzero(clipped, axis=-1).sum()))

    def __call__(self, window_i, window_q, coef_i, coef_q, trace=None):
        """Window samples (oldest first) to the LANES output samples; returns
        (I, Q, H products saturated, outputs saturated)."""
        bins_i, bins_q = self.forward(window_i, window_q)
        product_i, product_q, product_sat = self.product(bins_i, bins_q, coef_i, coef_q)
        time_i, time_q = self.inverse(product_i, product_q)
        half = 1 << (self.shift - 1)
        rounded_i = (time_i + half) >> self.shift
        rounded_q = (time_q + half) >> self.shift
        keep = slice(self.first, self.first + self.lanes)
        rounded_i, rounded_q = rounded_i[..., keep], rounded_q[..., keep]
        output_sat = int(np.count_nonzero(is_saturated(rounded_i, FIELD_W)
                                          | is_saturated(rounded_q, FIELD_W)))
        if trace is not None:
            trace.update(bins=(bins_i, bins_q), products=(product_i, product_q),
                         inverse=(time_i, time_q))
        return (saturate(rounded_i, FIELD_W), saturate(rounded_q, FIELD_W), product_sat,
                output_sat)


# UNIT
class Cdc:
    """bqk_cdc between the baseband field and the FFE: the window across
    blocks with the valid rule, the two banks and the bank select, the fixed
    latency and the apply tag.

    ``step`` takes the port of the unit ahead in one cycle and returns what
    the unit drives in the next cycle, as the reconstruction units do. The
    result of a block is computed when it enters, with the bank in use from
    that block on, and then delayed.
    """

    def __init__(self, lanes, latency, overlap=OVERLAP):
        self.lanes = lanes
        self.size = cdc_n(lanes, overlap)
        self.delay = cdc_delay(lanes, overlap)
        self.latency = latency
        self.transform = Transform(lanes, overlap)
        self.blocks = history_blocks(lanes, overlap) + 1
        self.window = deque([(None, 0)] * self.blocks, maxlen=self.blocks)
        self.pipe = Delay(latency)
        self.tags = TagDelay(latency)
        self.banks = [unit_bank(self.size), unit_bank(self.size)]
        self.active = 0
        self.product_saturated = 0  # H products clipped, valid blocks only
        self.output_saturated = 0  # output samples clipped, valid blocks only
        self.computed = []  # (block number, bank) of every valid block
        self.entered = 0  # blocks that entered valid

    def reset_banks(self):
        self.banks = [unit_bank(self.size), unit_bank(self.size)]
        self.active = 0

    def coefficient(self, bank, index):
        return int(self.banks[bank][0][index]), int(self.banks[bank][1][index])

    def write(self, bank, index, value_i, value_q):
        self.banks[bank][0][index] = value_i
        self.banks[bank][1][index] = value_q

    def window_samples(self):
        parts_i = [block[0] for block, _ in self.window]
        parts_q = [block[1] for block, _ in self.window]
        samples_i = np.concatenate(parts_i)[-self.size:]
        samples_q = np.concatenate(parts_q)[-self.size:]
        return samples_i, samples_q

    def step(self, port, rst_n, soft_rst, bank_sel, write=None):
        """One edge. ``bank_sel`` is the pending CDC_CTRL.BANK_SEL, taken with
        the tag; ``write`` is (bank, index, I, Q) of a coefficient write."""
        if not rst_n:
            self.reset_banks()
        elif write is not None:
            self.write(*write)

        # bank select with the tag at the input
        if rst_n and port.apply:
            self.active = int(bank_sel) & 1

        # window and valid rule
        good = rst_n and not soft_rst
        if not good:
            self.window = deque([(block, 0) for block, _ in self.window], maxlen=self.blocks)
        data = port.data
        if data is None:
            zeros = np.zeros(self.lanes, dtype=np.int64)
            data = (zeros, zeros)
        data = (np.asarray(data[0], dtype=np.int64), np.asarray(data[1], dtype=np.int64))
        self.window.append((data, int(bool(port.valid) and good)))
        valid = all(flag for _, flag in self.window)

        result = None
        extra = {"sat": 0, "bank": self.active}
        if valid:
            coef_i, coef_q = self.banks[self.active]
            out_i, out_q, product_sat, output_sat = self.transform(
                *self.window_samples(), coef_i, coef_q)
            result = (out_i, out_q)
            extra["sat"] = int(product_sat > 0)
            self.product_saturated += product_sat
            self.output_saturated += output_sat
            self.computed.append((self.entered, self.active))
        if port.valid and good:
            self.entered += 1
        out = self.pipe.step(Port(valid=valid, data=result, extra=extra), rst_n, soft_rst)
        apply = self.tags.step(port.apply, rst_n)
        if not out.valid:
            out.extra = dict(out.extra, sat=0)
        return Port(valid=out.valid, apply=apply, data=out.data, extra=dict(out.extra))


# STREAM FORM
def filter_stream(samples_i, samples_q, lanes, coef_i, coef_q, overlap=OVERLAP):
    """Whole blocks of a valid stream through the transform with one bank:
    output block b is computed from input blocks up to b, and the first
    blocks whose window reaches before the stream are left out."""
    transform = Transform(lanes, overlap)
    samples_i = np.asarray(samples_i, dtype=np.int64)
    samples_q = np.asarray(samples_q, dtype=np.int64)
    count = samples_i.size // lanes
    first_block = history_blocks(lanes, overlap)
    starts = np.arange(first_block, count) * lanes + lanes - transform.size
    index = starts[:, None] + np.arange(transform.size)[None, :]
    out_i, out_q, _, _ = transform(samples_i[index], samples_q[index], coef_i, coef_q)
    return out_i.ravel(), out_q.ravel(), first_block * lanes


# SELF-CHECK
def self_check(lanes_list, seed, blocks):
    rng = np.random.default_rng(seed)
    failures = []

    def expect(condition, text):
        print(("ok    " if condition else "FAIL  ") + text)
        if not condition:
            failures.append(text)

    # sizes against the shared constants
    for lanes, overlap, size, delay, cycles in ((140, 48, 256, 58, 25), (14, 48, 64, 24, 19),
                                                (14, 16, 32, 8, 19)):
        expect((cdc_n(lanes, overlap), cdc_delay(lanes, overlap), latency(lanes, overlap))
               == (size, delay, cycles),
               f"{lanes} lanes, overlap {overlap}: CDC_N {cdc_n(lanes, overlap)}, "
               f"CDC_DELAY {cdc_delay(lanes, overlap)}, latency {latency(lanes, overlap)}")

    for lanes in lanes_list:
        transform = Transform(lanes)
        size, delay = transform.size, transform.delay
        count = blocks + history_blocks(lanes)
        field = rng.normal(0, 0.3, (2, count * lanes))
        samples_i = np.clip(np.round(field[0] * 128), -512, 511).astype(np.int64)
        samples_q = np.clip(np.round(field[1] * 128), -512, 511).astype(np.int64)

        # the reset bank delays the stream by exactly CDC_DELAY
        out_i, out_q, start = filter_stream(samples_i, samples_q, lanes, *unit_bank(size))
        position = np.arange(start, count * lanes) - delay
        same = np.array_equal(out_i, samples_i[position]) and np.array_equal(out_q, samples_q[position])
        expect(same, f"{lanes} lanes: unit bank returns x[n - {delay}] exactly")

        # an impulse response on the whole span against numpy convolution,
        # and the quantized bank against float overlap-save
        first, last = span(lanes)
        offsets = np.arange(first, last + 1)
        spread = 0.5 / np.sqrt(offsets.size)
        taps = rng.normal(0, spread, offsets.size) + 1j * rng.normal(0, spread, offsets.size)
        response = np.zeros(size, dtype=complex)
        response[offsets % size] = taps
        bins = np.fft.fft(response)
        coef_i = np.clip(np.round(bins.real * COEF_ONE), -2048, 2047).astype(np.int64)
        coef_q = np.clip(np.round(bins.imag * COEF_ONE), -2048, 2047).astype(np.int64)
        out_i, out_q, start = filter_stream(samples_i, samples_q, lanes, coef_i, coef_q)
        seen = out_i + 1j * out_q
        x = samples_i + 1j * samples_q
        index = np.arange(start, count * lanes) - delay - first
        convolved = np.convolve(x, taps)[index]
        error = seen - convolved
        rms = float(np.sqrt(np.mean(np.abs(error) ** 2) / 2))
        expect(rms < 1.0, f"{lanes} lanes: response on offsets {first} to {last} against "
                          f"numpy convolution, {rms:.3f} LSB rms with the bank's quantization")
        windows = (np.arange(history_blocks(lanes), count) * lanes + lanes - size)[:, None] \
            + np.arange(size)[None, :]
        ideal = np.fft.ifft(np.fft.fft(x[windows], axis=-1) * (coef_i + 1j * coef_q) / COEF_ONE,
                            axis=-1)[:, transform.first:transform.first + lanes].ravel()
        worst = float(np.max(np.maximum(np.abs((seen - ideal).real), np.abs((seen - ideal).imag))))
        expect(worst < 1.0, f"{lanes} lanes: the same bank against float overlap-save, "
                            f"largest error {worst:.3f} LSB")

        # a response one sample past either end of the span wraps
        for outside in (first - 1, last + 1):
            response = np.zeros(size, dtype=complex)
            response[outside % size] = 1.0
            bins = np.fft.fft(response)
            coef_i = np.round(bins.real * COEF_ONE).astype(np.int64)
            coef_q = np.round(bins.imag * COEF_ONE).astype(np.int64)
            out_i, out_q, start = filter_stream(samples_i, samples_q, lanes, coef_i, coef_q)
            position = np.arange(start, count * lanes) - delay - outside
            inside = (position >= 0) & (position < count * lanes)
            shifted = np.array_equal(out_i[inside], samples_i[position[inside]]) and \
                np.array_equal(out_q[inside], samples_q[position[inside]])
            expect(not shifted, f"{lanes} lanes: a spike at offset {outside} is not a plain shift")

        # the parts against the FFT model and against the notes' literal loops
        window_i = samples_i[:size]
        window_q = samples_q[:size]
        trace = {}
        coef_i = rng.integers(-2048, 2048, size)
        coef_q = rng.integers(-2048, 2048, size)
        transform(window_i, window_q, coef_i, coef_q, trace)
        literal_i, literal_q = fft.literal(transform.forward, window_i, window_q)
        expect(np.array_equal(trace["bins"][0], literal_i.astype(np.int64))
               and np.array_equal(trace["bins"][1], literal_q.astype(np.int64)),
               f"{lanes} lanes: forward bins equal the literal FFT loops")
        literal_i, literal_q = fft.literal(transform.inverse, *trace["products"])
        expect(np.array_equal(trace["inverse"][0], literal_i.astype(np.int64))
               and np.array_equal(trace["inverse"][1], literal_q.astype(np.int64)),
               f"{lanes} lanes: inverse samples equal the literal FFT loops")
        bins = trace["bins"][0] + 1j * trace["bins"][1]
        ideal = bins * (coef_i + 1j * coef_q) / COEF_ONE
        products = trace["products"][0] + 1j * trace["products"][1]
        unsaturated = (np.abs(ideal.real) < 2 ** (transform.product_w - 1) - 1) & \
            (np.abs(ideal.imag) < 2 ** (transform.product_w - 1) - 1)
        worst = float(np.max(np.abs(products - ideal)[unsaturated]))
        expect(worst <= 0.71, f"{lanes} lanes: H products within half an LSB per part "
                              f"({worst:.3f}), {int((~unsaturated).sum())} saturated")

        # unit model: window valid rule, bank select with the tag, latency
        unit = Cdc(lanes, latency=5)
        order = []
        stream = [(samples_i[b * lanes:(b + 1) * lanes], samples_q[b * lanes:(b + 1) * lanes])
                  for b in range(count)]
        outputs = []
        gaps = {3: 0, 9: 0}
        block = 0
        for cycle in range(count + 20):
            valid = int(block < count and cycle not in gaps)
            data = stream[block] if block < count else None
            tag = int(cycle == 12)
            port = Port(valid=valid, apply=tag, data=data)
            out = unit.step(port, 1, 0, 1)
            outputs.append(out)
            if valid:
                order.append(cycle)
                block += 1
        emitted = [cycle for cycle, out in enumerate(outputs) if out.valid]
        history = history_blocks(lanes)
        entered = [int(cycle in order) for cycle in range(len(outputs))]
        expected = [cycle + 4 for cycle in range(history, len(outputs) - 4)
                    if all(entered[cycle - back] for back in range(history + 1))]
        expect(emitted == expected, f"{lanes} lanes: blocks emitted in cycles {emitted[:6]}..., "
                                    f"window rule {expected[:6]}...")
        tags = [cycle for cycle, out in enumerate(outputs) if out.apply]
        expect(tags == [12 + 5 - 1], f"{lanes} lanes: tag out in cycle {tags}")
        banks = {number: bank for number, bank in unit.computed}
        expect(all(bank == (1 if order.index(12) <= number else 0)
                   for number, bank in banks.items() if 12 in order),
               f"{lanes} lanes: the tagged block and later use the new bank")
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check the compensator model against "
                                                 "numpy convolution and the FFT model.")
    parser.add_argument("--lanes", type=int, nargs="+", default=[14, 28, 140])
    parser.add_argument("--blocks", type=int, default=40)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    failures = self_check(args.lanes, args.seed, args.blocks)
    print(f"{len(failures)} checks failed" if failures else "all checks passed")
    return 1 if failures else 0


if __name__ == "__main__":
    raise SystemExit(main())
