import os
import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model import fft

N = int(os.environ.get("BQK_N", "64"))
IN_W = int(os.environ.get("BQK_IN_W", "10"))
GUARD = int(os.environ.get("BQK_GUARD", "2"))
SHIFT = int(os.environ.get("BQK_SHIFT", "0"))
INVERSE = int(os.environ.get("BQK_INVERSE", "0"))
SEED = int(os.environ.get("BQK_SEED", "1"))

MODEL = fft.Fft(N, IN_W, GUARD, SHIFT, INVERSE)
OUT_W = MODEL.out_w
LATENCY = MODEL.latency
HIGH = (1 << (IN_W - 1)) - 1
LOW = -(1 << (IN_W - 1))
SHORT = N > 64  # the larger transforms get fewer random vectors
PERIOD_PS = 2500
FIELD_SIGMA = 128 * np.sqrt(1.0 / 22.0)  # one component of the 3.7 field at 10 dB CSPR
RESET_CYCLES = 3


# BUS PACKING
def pack(values, width):
    """Element 0 in the least significant bits."""
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).ravel()
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack(word, lanes, width):
    raw = np.frombuffer(int(word).to_bytes(-(-lanes * width // 8), "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: lanes * width].reshape(lanes, width).astype(np.int64)
    values = bits @ (np.int64(1) << np.arange(width, dtype=np.int64))
    return values - (bits[:, -1] << width)


# STIMULUS
class Entry:
    def __init__(self, i=None, q=None, valid=1, rst_n=1, label=""):
        self.i = np.zeros(N, dtype=np.int64) if i is None else np.asarray(i, dtype=np.int64)
        self.q = np.zeros(N, dtype=np.int64) if q is None else np.asarray(q, dtype=np.int64)
        self.valid = valid
        self.rst_n = rst_n
        self.label = label


def clip(values):
    return np.clip(np.round(values), LOW, HIGH).astype(np.int64)


def uniform(rng, label="uniform full scale"):
    return Entry(rng.integers(LOW, HIGH + 1, N), rng.integers(LOW, HIGH + 1, N), label=label)


def gaussian(rng):
    """The field at its usual level, or for the inverse instance the forward
    transform of that field, as the compensator presents it."""
    field = FIELD_SIGMA * (rng.standard_normal(N) + 1j * rng.standard_normal(N))
    if not INVERSE:
        return Entry(clip(field.real), clip(field.imag), label="gaussian field")
    forward = fft.forward_model(N)
    real = np.clip(np.round(field.real), -512, 511).astype(np.int64)
    imag = np.clip(np.round(field.imag), -512, 511).astype(np.int64)
    spectrum_i, spectrum_q = forward(real, imag)
    return Entry(np.clip(spectrum_i, LOW, HIGH), np.clip(spectrum_q, LOW, HIGH),
                 label="forward spectrum of the gaussian field")


def tone(frequency, amplitude=HIGH, real_only=False):
    phase = 2 * np.pi * frequency * np.arange(N) / N
    i = clip(amplitude * np.cos(phase))
    q = np.zeros(N, dtype=np.int64) if real_only else clip(amplitude * np.sin(phase))
    kind = "cosine" if real_only else "tone"
    return Entry(i, q, label=f"{kind} at bin {frequency:g}, amplitude {amplitude}")


def reset_entries(cycles=RESET_CYCLES):
    return [Entry(valid=0, rst_n=0, label="reset") for _ in range(cycles)]


# BENCH
class FftBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.mismatches = []
        self.compared = 0
        self.valid_checked = 0
        self.start = time.monotonic()

    async def run(self, entries):
        """Drive one entry a cycle, then LATENCY + 2 idle cycles, and compare
        o_valid in every cycle and o_i and o_q in every valid cycle."""
        entries = entries + [Entry(valid=0, label="idle") for _ in range(LATENCY + 2)]
        count = len(entries)
        valid = np.array([entry.valid for entry in entries], dtype=bool)
        rst_n = np.array([entry.rst_n for entry in entries], dtype=bool)
        first_reset = int(np.argmin(rst_n))
        assert not rst_n[first_reset], "a run needs a reset before its checks"

        # o_valid(c + LATENCY) = i_valid(c) and i_rst_n from c to c + LATENCY - 1
        expected_valid = np.zeros(count, dtype=bool)
        for cycle in range(LATENCY, count):
            source = cycle - LATENCY
            expected_valid[cycle] = valid[source] and rst_n[source:cycle].all()

        sources = [cycle - LATENCY for cycle in range(count) if expected_valid[cycle]]
        expected = {}
        if sources:
            out_i, out_q = MODEL(np.array([entries[s].i for s in sources]),
                                 np.array([entries[s].q for s in sources]))
            expected = {source: (out_i[row], out_q[row]) for row, source in enumerate(sources)}

        # Hold reset from time zero, so that the first edge already sees it
        self.dut.i_rst_n.value = 0
        self.dut.i_valid.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start())
        for cycle, entry in enumerate(entries):
            self.dut.i_rst_n.value = entry.rst_n
            self.dut.i_valid.value = entry.valid
            self.dut.i_i.value = pack(entry.i, IN_W)
            self.dut.i_q.value = pack(entry.q, IN_W)
            await ReadOnly()
            if cycle > first_reset:
                self.compare(cycle, bool(expected_valid[cycle]), entries, expected)
            await RisingEdge(self.dut.i_clk)

    def compare(self, cycle, want_valid, entries, expected):
        self.valid_checked += 1
        seen_valid = self.dut.o_valid.value
        if not seen_valid.is_resolvable or int(seen_valid) != want_valid:
            self.mismatch(cycle, f"o_valid {seen_valid} expected {int(want_valid)}")
            return
        if not want_valid:
            return
        source = cycle - LATENCY
        want_i, want_q = expected[source]
        self.compared += 1
        for port, want in (("o_i", want_i), ("o_q", want_q)):
            value = getattr(self.dut, port).value
            if not value.is_resolvable:
                self.mismatch(cycle, f"{port} has unknown bits", entries[source])
                continue
            seen = unpack(value.to_unsigned(), N, OUT_W)
            wrong = np.nonzero(seen != want)[0]
            if wrong.size:
                bins = ", ".join(f"[{k}] {seen[k]} expected {want[k]}" for k in wrong[:4])
                self.mismatch(cycle, f"{port} differs in {wrong.size} elements: {bins}", entries[source])

    def mismatch(self, cycle, text, entry=None):
        if entry is not None:
            text += f" (input of cycle {cycle - LATENCY}: {entry.label})"
        self.mismatches.append((cycle, text))
        if len(self.mismatches) <= 10:
            self.dut._log.error(f"{self.name}: cycle {cycle}: {text}")

    def finish(self, minimum_compared):
        seconds = time.monotonic() - self.start
        self.dut._log.info(f"{self.name}: {self.compared} vectors compared, {self.valid_checked} cycles of "
                           f"o_valid checked, {len(self.mismatches)} mismatches, {seconds:.1f} s wall")
        assert not self.mismatches, (f"{len(self.mismatches)} mismatches, first at cycle "
                                     f"{self.mismatches[0][0]}: {self.mismatches[0][1]}")
        assert self.compared >= minimum_compared, f"only {self.compared} vectors were compared"


# TESTS
@cocotb.test()
async def test_port_widths(dut):
    """Port widths against N, IN_W and the OUT_W of the notes."""
    widths = {"i_i": N * IN_W, "i_q": N * IN_W, "o_i": N * OUT_W, "o_q": N * OUT_W}
    seen = {port: len(getattr(dut, port)) for port in widths}
    dut._log.info(f"N {N}, IN_W {IN_W}, GUARD {GUARD}, SHIFT {SHIFT}, INVERSE {INVERSE}: OUT_W {OUT_W}, "
                  f"latency {LATENCY}, port widths {seen}")
    assert seen == widths, f"port widths {seen}, expected {widths}"


@cocotb.test()
async def test_reset_from_power_up(dut):
    """From the power-up state, a reset with i_valid high leaves o_valid low."""
    rng = np.random.default_rng(SEED + 5)
    entries = [uniform(rng, label="data under reset") for _ in range(RESET_CYCLES)]
    for entry in entries:
        entry.rst_n = 0
    entries += [Entry(valid=0, label="idle") for _ in range(LATENCY)]
    bench = FftBench(dut, "reset from power-up")
    await bench.run(entries)
    bench.finish(0)


@cocotb.test()
async def test_impulses(dut):
    """Single points at both rails and at one LSB, on I, on Q and on both."""
    rng = np.random.default_rng(SEED)
    positions = sorted({0, 1, N // 2 - 1, N // 2, N - 1, *rng.integers(2, N - 2, 2).tolist()})
    entries = reset_entries()
    for position in positions:
        for amplitude in (HIGH, LOW, 1, -1):
            for part in ("I", "Q", "I and Q"):
                i = np.zeros(N, dtype=np.int64)
                q = np.zeros(N, dtype=np.int64)
                if "I" in part:
                    i[position] = amplitude
                if "Q" in part:
                    q[position] = amplitude
                entries.append(Entry(i, q, label=f"impulse {amplitude} on {part} at point {position}"))
    bench = FftBench(dut, "impulses")
    await bench.run(entries)
    bench.finish(len(entries) - RESET_CYCLES)


@cocotb.test()
async def test_full_scale(dut):
    """Full-scale tones at and between bins, rails, and the inputs that drive
    each step of the transform to the edge of its width."""
    rng = np.random.default_rng(SEED + 1)
    entries = reset_entries()
    bins = sorted({0, 1, 3, N // 4, N // 2, N - 1, int(rng.integers(0, N))})
    for frequency in bins:
        entries.append(tone(frequency))
        entries.append(tone(frequency, real_only=True))
    for frequency in (0.5, 2.5, N / 3 + 0.37, N - 1.5, N / 2 + 0.25):
        entries.append(tone(frequency))
        entries.append(tone(frequency, real_only=True))
    entries.append(tone(-2, amplitude=LOW))
    entries.append(tone(N / 8 + 0.5, amplitude=LOW))

    # rails and alternating rails
    alternate = np.where(np.arange(N) % 2, HIGH, LOW)
    for i, q, label in ((LOW, LOW, "both rails low"), (HIGH, HIGH, "both rails high"),
                        (HIGH, LOW, "I high, Q low"), (alternate, alternate, "alternating rails"),
                        (alternate, -alternate - 1, "alternating rails, Q inverted")):
        entries.append(Entry(np.broadcast_to(i, N), np.broadcast_to(q, N), label=label))

    # largest component of each step, and of several output bins
    for name, gains in MODEL.linear_steps():
        for part in ("real", "imag"):
            this = gains.real if part == "real" else gains.imag
            other = gains.imag if part == "real" else gains.real
            point = int(np.argmax(np.sum(np.abs(this) + np.abs(other), axis=1)))
            for sign in (1, -1):
                i, q = MODEL.extreme_input(gains[point], part, sign)
                entries.append(Entry(i, q, label=f"extreme {'+' if sign > 0 else '-'}{part} of "
                                                 f"point {point} after {name}"))
    output_gains = MODEL.linear_steps()[-1][1]
    for position in sorted({1, N // 8, N // 4 + 1, N - 1, *rng.integers(0, N, 3).tolist()}):
        for part in ("real", "imag"):
            for sign in (1, -1):
                i, q = MODEL.extreme_input(output_gains[position], part, sign)
                entries.append(Entry(i, q, label=f"extreme {'+' if sign > 0 else '-'}{part} at "
                                                 f"internal point {position} of the last step"))
    bench = FftBench(dut, "full scale")
    await bench.run(entries)
    bench.finish(len(entries) - RESET_CYCLES)


@cocotb.test()
async def test_random_vectors(dut):
    """Uniform full-scale vectors and Gaussian vectors at the usual level."""
    rng = np.random.default_rng(SEED + 2)
    count = 120 if SHORT else 300
    entries = reset_entries()
    for _ in range(count):
        entries.append(uniform(rng))
        entries.append(gaussian(rng))
    bench = FftBench(dut, "random vectors")
    await bench.run(entries)
    bench.finish(2 * count)


@cocotb.test()
async def test_valid_gaps(dut):
    """Gaps of one cycle, of the latency and random gaps, with data changing
    under the gaps."""
    rng = np.random.default_rng(SEED + 3)
    entries = reset_entries()
    for gap in (1, 2, LATENCY - 1, LATENCY, LATENCY + 1):
        entries += [uniform(rng) for _ in range(3)]
        for _ in range(gap):
            entry = uniform(rng, label="data under a gap")
            entry.valid = 0
            entries.append(entry)
    for _ in range(150 if SHORT else 400):
        entry = uniform(rng) if rng.random() < 0.5 else gaussian(rng)
        entry.valid = int(rng.random() > 0.35)
        entries.append(entry)
    bench = FftBench(dut, "valid gaps")
    await bench.run(entries)
    bench.finish(100)


@cocotb.test()
async def test_reset_mid_stream(dut):
    """i_rst_n pulses in continuous traffic clear the vectors in flight and
    nothing else; the vector after the reset comes out on time."""
    rng = np.random.default_rng(SEED + 4)
    entries = reset_entries()
    for length in (1, 2, LATENCY - 1, LATENCY, LATENCY + 2, 1):
        entries += [uniform(rng) for _ in range(2 * LATENCY)]
        for _ in range(length):
            entry = uniform(rng, label="data under reset")
            entry.rst_n = 0
            entry.valid = int(rng.random() < 0.5)
            entries.append(entry)
    entries += [uniform(rng) for _ in range(LATENCY // 2)]
    entries += [Entry(valid=0, rst_n=0, label="reset with valid low")]
    entries += [gaussian(rng) for _ in range(LATENCY + 3)]
    for _ in range(200 if SHORT else 500):
        entry = uniform(rng) if rng.random() < 0.5 else gaussian(rng)
        entry.valid = int(rng.random() > 0.15)
        entry.rst_n = int(rng.random() > 0.04)
        entries.append(entry)
    bench = FftBench(dut, "reset mid-stream")
    await bench.run(entries)
    bench.finish(50)
