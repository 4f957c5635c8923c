import os
import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model.fixed import floor_shift, pack_lanes, saturate, unpack_lanes, wrap
from model.recon import sincos

LANES = int(os.environ.get("BQK_LANES", "14"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SYMBOLS = LANES // 2
HISTORY = 24  # samples of earlier blocks on the span ports
LONG = LANES <= 28  # the 140-lane runs are kept short

# Kernel shape and formats, as the Volterra kernel notes give them
HALF = 2
TERMS = [(a, b) for d in range(5) for a in range(-HALF, HALF + 1 - d) for b in [a + d]]
MEAN_LANES = (4, 7, 10, 13)
MEAN_SHIFT = 6
CENTRE_TAP = 12
DATA_DELAY = 2  # span, p, coefficients and psi arrive two cycles after the block
K_DELAY = 9
MEAN_DELAY = 3
ENABLE_RESET = 1


def lag_product(x, early, late):
    """x[early] times conj(x[late]), exact, as two ints."""
    a_m, b_m = x[early]
    a_n, b_n = x[late]
    return a_m * a_n + b_m * b_n, b_m * a_n - a_m * b_n


def centred(value, mean):
    return saturate(floor_shift(value - mean + 16, 5), 12)


class Block:
    """Everything driven for one block slot, and what the kernel makes of it."""

    def __init__(self, rng, samples, previous, settings):
        self.samples = samples  # (LANES + HISTORY, 2) ints, oldest first
        self.valid = settings["valid"]
        self.apply = settings["apply"]
        self.enable_cfg = settings["enable"]
        self.rst_n = settings["rst_n"]
        self.soft = settings["soft"]
        self.theta = settings["theta"]
        self.freq = settings["freq"]
        self.p = settings["p"]
        self.coef = settings["coef"]  # (15, 2) g and k
        self.psi = settings["psi"]
        self.previous = previous

    def x(self, n):
        return self.samples[n + HISTORY]

    def mean_sums(self):
        sums = np.zeros((5, 2), dtype=np.int64)
        for d in range(5):
            for lane in MEAN_LANES:
                re, im = lag_product(self.samples, lane - d + HISTORY, lane + HISTORY)
                sums[d] += (re, im)
        return sums

    def kernel(self, means, enable):
        out = np.zeros((SYMBOLS, 2), dtype=np.int64)
        if not enable:
            return out
        for j in range(SYMBOLS):
            centre = 2 * j + self.p - CENTRE_TAP
            total_re = 0
            total_im = 0
            for n, (a, b) in enumerate(TERMS):
                d = b - a
                re, im = lag_product(self.samples, centre + a + HISTORY, centre + b + HISTORY)
                w_re = int(centred(re, means[d][0]))
                w_im = int(centred(im, means[d][1])) if d else 0
                g, k = (int(value) for value in self.coef[n])
                total_re += g * w_re - k * w_im
                total_im += g * w_im + k * w_re
            v_re = int(saturate(floor_shift(total_re + 512, 10), 10))
            v_im = int(saturate(floor_shift(total_im + 512, 10), 10))
            if centre >= 0:
                phase = self.theta + centre * self.freq
            else:
                phase = self.previous.theta + (centre + LANES) * self.previous.freq
            index = ((phase + self.psi + (1 << 19)) >> 20) % 4096
            sine, cosine = (int(value) for value in sincos(index, 12, 10))
            out[j] = (v_re * cosine + v_im * sine, v_im * cosine - v_re * sine)
        return out


class KernelBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.blocks = []
        self.mismatches = []
        self.checked_k = 0
        self.checked_mean = 0
        self.nonzero_k = 0
        self.start = time.monotonic()
        # model state
        self.acc = np.zeros((5, 2), dtype=np.int64)
        self.empty = True
        self.acc_after = []  # running means after the edge that ends each cycle
        self.enable_state = ENABLE_RESET
        self.block_enable = []

    async def start_clock(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 2500, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_soft_rst.value = 0
        self.dut.i_valid.value = 0
        self.dut.i_apply.value = 0
        await RisingEdge(self.dut.i_clk)

    def drive(self, cycle):
        dut = self.dut
        block = self.blocks[cycle]
        dut.i_rst_n.value = block.rst_n
        dut.i_soft_rst.value = block.soft
        dut.i_valid.value = block.valid
        dut.i_apply.value = block.apply
        dut.i_cfg.value = (block.enable_cfg << 6) | (int(cycle % 3 == 0) << 5) | (cycle % 32)
        dut.i_theta.value = block.theta
        dut.i_freq.value = block.freq
        late = self.blocks[cycle - DATA_DELAY] if cycle >= DATA_DELAY else block
        span = late.samples
        dut.i_span_i.value = pack_lanes(span[:, 0], 10)
        dut.i_span_q.value = pack_lanes(span[:, 1], 10)
        dut.i_span_sum.value = pack_lanes(span[:, 0] + span[:, 1], 11)
        dut.i_diff.value = pack_lanes(span[HISTORY:, 0] - span[HISTORY:, 1], 11)
        dut.i_p.value = late.p
        dut.i_kcoef_i.value = pack_lanes(late.coef[:, 0], 12)
        dut.i_kcoef_q.value = pack_lanes(late.coef[:, 1], 12)
        dut.i_kcoef_sum.value = pack_lanes(late.coef[:, 0] + late.coef[:, 1], 13)
        dut.i_kcoef_diff.value = pack_lanes(late.coef[:, 1] - late.coef[:, 0], 13)
        dut.i_psi.value = late.psi

    def step_model(self, cycle):
        """Register updates at the edge that ends the cycle."""
        block = self.blocks[cycle]
        enable = block.enable_cfg if block.apply else self.enable_state
        self.block_enable.append(enable)
        self.enable_state = ENABLE_RESET if not block.rst_n else enable
        in_reset = (not block.rst_n) or block.soft
        counted = cycle - 4
        if in_reset:
            self.acc[:] = 0
            self.empty = True
        elif counted >= 0 and self.counts(counted):
            sums = self.blocks[counted].mean_sums()
            if self.empty:
                self.acc = sums << MEAN_SHIFT
            else:
                self.acc = self.acc - floor_shift(self.acc + 32, MEAN_SHIFT) + sums
            self.empty = False
        assert np.all(np.abs(self.acc) < (1 << 28)), "running mean beyond 29 bits"
        self.acc_after.append(self.acc.copy())

    def counts(self, block_cycle):
        if not self.blocks[block_cycle].valid:
            return False
        for cycle in range(block_cycle, block_cycle + 4):
            entry = self.blocks[cycle]
            if not entry.rst_n or entry.soft:
                return False
        return True

    def means_used(self, block_cycle):
        """Means from the accumulator held in cycle u + 2."""
        acc = self.acc_after[block_cycle + 1]
        return wrap(floor_shift(acc + 128, 8), 21)

    def compare(self, cycle):
        dut = self.dut
        problems = []
        block_cycle = cycle - MEAN_DELAY
        if block_cycle >= 0:
            expected = self.means_used(block_cycle)
            seen_i = unpack_lanes(dut.o_mean_i.value.to_unsigned(), 5, 21, signed=True)
            seen_q = unpack_lanes(dut.o_mean_q.value.to_unsigned(), 5, 21, signed=True)
            if np.any(seen_i != expected[:, 0]) or np.any(seen_q != expected[:, 1]):
                problems.append(f"means of block {block_cycle}: seen {seen_i.tolist()} "
                                f"{seen_q.tolist()} expected {expected.T.tolist()}")
            self.checked_mean += 1
        block_cycle = cycle - K_DELAY
        # Blocks 0 to 2 lack product history and their p from the ports.
        if block_cycle >= DATA_DELAY + 1:
            block = self.blocks[block_cycle]
            expected = block.kernel(self.means_used(block_cycle), self.block_enable[block_cycle])
            seen_i = unpack_lanes(dut.o_k_i.value.to_unsigned(), SYMBOLS, 21, signed=True)
            seen_q = unpack_lanes(dut.o_k_q.value.to_unsigned(), SYMBOLS, 21, signed=True)
            wrong = np.nonzero((seen_i != expected[:, 0]) | (seen_q != expected[:, 1]))[0]
            if wrong.size:
                j = int(wrong[0])
                problems.append(f"K of block {block_cycle} differs in {wrong.size} symbols, symbol {j}: "
                                f"seen ({seen_i[j]}, {seen_q[j]}) expected {tuple(expected[j])}")
            self.checked_k += 1
            self.nonzero_k += int(np.count_nonzero(expected))
        if problems:
            self.mismatches.append((cycle, problems))
            if len(self.mismatches) <= 10:
                dut._log.error(f"cycle {cycle}: " + "; ".join(problems))

    async def run(self):
        for cycle in range(len(self.blocks)):
            self.drive(cycle)
            await ReadOnly()
            self.compare(cycle)
            await RisingEdge(self.dut.i_clk)
            self.step_model(cycle)

    def finish(self, minimum_checked):
        seconds = time.monotonic() - self.start
        self.dut._log.info(
            f"{self.name}: {self.checked_k} kernel blocks and {self.checked_mean} mean sets compared, "
            f"{self.nonzero_k} nonzero expected outputs, {len(self.mismatches)} mismatching cycles, "
            f"{seconds:.1f} s wall")
        assert self.checked_k >= minimum_checked, f"only {self.checked_k} blocks were compared"
        assert self.nonzero_k > 0, "every expected kernel output was zero"
        assert not self.mismatches, (
            f"{len(self.mismatches)} cycles differ, first at cycle {self.mismatches[0][0]}: "
            f"{self.mismatches[0][1]}")


def build_blocks(bench, rng, count, amplitude, coef_range, event_rate, reset_rate):
    stream = []
    settings = {"theta": 0, "freq": int(rng.integers(0, 1 << 32)), "p": 0,
                "coef": rng.integers(-coef_range, coef_range + 1, (15, 2)),
                "psi": int(rng.integers(0, 1 << 32)), "enable": 1}
    previous = None
    for cycle in range(count + K_DELAY + 2):
        start = cycle < 3
        block_amplitude = int(rng.choice(amplitude))
        new = rng.integers(-block_amplitude, block_amplitude + 1, (LANES, 2))
        stream.append(new)
        joined = np.concatenate(stream[-3:])
        samples = np.concatenate([np.zeros((max(0, LANES + HISTORY - len(joined)), 2), dtype=np.int64),
                                  joined])[-(LANES + HISTORY):]
        if rng.random() < event_rate:
            settings["freq"] = int(rng.integers(0, 1 << 32))
        if rng.random() < event_rate:
            settings["p"] = 1 - settings["p"]
        if rng.random() < event_rate:
            settings["psi"] = int(rng.integers(0, 1 << 32))
        if rng.random() < event_rate:
            settings["coef"] = rng.integers(-coef_range, coef_range + 1, (15, 2))
        apply = int(rng.random() < event_rate)
        entry = {"valid": int(rng.random() > 0.1), "apply": apply,
                 "enable": int(rng.random() < 0.7) if apply else settings["enable"],
                 "rst_n": int(not start and rng.random() > reset_rate),
                 "soft": int(rng.random() < reset_rate),
                 "theta": settings["theta"], "freq": settings["freq"], "p": settings["p"],
                 "coef": settings["coef"].copy(), "psi": settings["psi"]}
        block = Block(rng, samples.astype(np.int64), previous, entry)
        bench.blocks.append(block)
        previous = block
        settings["theta"] = (settings["theta"] + LANES * settings["freq"]) % (1 << 32)
    return bench


@cocotb.test()
async def test_kernel_random(dut):
    """Random samples, coefficients, phases and word changes against the kernel notes."""
    rng = np.random.default_rng(SEED)
    bench = KernelBench(dut, "random kernel")
    await bench.start_clock()
    count = 300 if LONG else 40
    build_blocks(bench, rng, count, amplitude=(40, 90, 200), coef_range=200,
                 event_rate=0.15, reset_rate=0.01)
    await bench.run()
    bench.finish(minimum_checked=count - 4)


@cocotb.test()
async def test_kernel_full_scale(dut):
    """Full-scale samples and coefficients, so that the terms and the output saturate."""
    rng = np.random.default_rng(SEED + 1)
    bench = KernelBench(dut, "full scale")
    await bench.start_clock()
    count = 120 if LONG else 20
    build_blocks(bench, rng, count, amplitude=(511, 300), coef_range=2047,
                 event_rate=0.3, reset_rate=0.0)
    await bench.run()
    bench.finish(minimum_checked=count - 4)


@cocotb.test()
async def test_kernel_resets_and_gaps(dut):
    """Frequent resets, soft resets and gaps around the running means."""
    rng = np.random.default_rng(SEED + 2)
    bench = KernelBench(dut, "resets and gaps")
    await bench.start_clock()
    count = 300 if LONG else 40
    build_blocks(bench, rng, count, amplitude=(60,), coef_range=300,
                 event_rate=0.1, reset_rate=0.05)
    await bench.run()
    bench.finish(minimum_checked=count - 4)
