import os
import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import recon
from model.fixed import pack_lanes, unpack_lanes

LANES = int(os.environ.get("BQK_LANES", "14"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SPAN = -(-31 // LANES)
LATENCY = recon.hilbert_latency(LANES)
LONG = LANES <= 28  # the 140-lane runs are kept short


def item(valid=1, data=None, apply=0, rst_n=1, soft=0):
    return {"valid": valid, "data": data, "apply": apply, "rst_n": rst_n, "soft": soft}


def random_block(rng, low=-2048, high=2047):
    return rng.integers(low, high + 1, LANES)


class HilbertBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.model = recon.Hilbert(LANES)
        self.history = []  # inputs of every cycle
        self.outputs = []  # (cycle, valid, apply, phase) seen on the ports
        self.mismatches = []
        self.checked = 0
        self.armed = False
        self.expected = None
        self.start = time.monotonic()

    async def start_clock(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 2500, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_soft_rst.value = 0
        self.dut.i_valid.value = 0
        self.dut.i_apply.value = 0
        self.dut.i_log.value = 0
        await RisingEdge(self.dut.i_clk)

    def drive(self, entry):
        data = entry["data"]
        if data is None:
            data = np.zeros(LANES, dtype=np.int64)
        self.dut.i_rst_n.value = entry["rst_n"]
        self.dut.i_soft_rst.value = entry["soft"]
        self.dut.i_valid.value = entry["valid"]
        self.dut.i_apply.value = entry["apply"]
        self.dut.i_log.value = pack_lanes(data, 12)
        return data

    def sample(self):
        valid = self.dut.o_valid.value
        apply = self.dut.o_apply.value
        phase = self.dut.o_phase.value
        return valid, apply, phase

    def compare(self, cycle):
        valid, apply, phase = self.sample()
        expected = self.expected
        if expected is None or not self.armed:
            return
        problems = []
        if not valid.is_resolvable or int(valid) != expected.valid:
            problems.append(f"o_valid {valid} expected {expected.valid}")
        if not apply.is_resolvable or int(apply) != expected.apply:
            problems.append(f"o_apply {apply} expected {expected.apply}")
        seen = None
        if expected.valid:
            if not phase.is_resolvable:
                problems.append("o_phase has unknown bits")
            else:
                seen = unpack_lanes(phase.to_unsigned(), LANES, 12)
                wrong = np.nonzero(seen != expected.data)[0]
                if wrong.size:
                    lane = int(wrong[0])
                    problems.append(
                        f"o_phase differs in {wrong.size} lanes, lane {lane}: "
                        f"seen {int(seen[lane])} expected {int(expected.data[lane])}")
            self.checked += 1
        self.outputs.append((cycle, expected.valid, seen))
        if problems:
            self.mismatches.append((cycle, problems))
            if len(self.mismatches) <= 10:
                self.dut._log.error(f"cycle {cycle}: " + "; ".join(problems))

    async def run(self, entries):
        for entry in entries:
            cycle = len(self.history)
            data = self.drive(entry)
            await ReadOnly()
            self.compare(cycle)
            await RisingEdge(self.dut.i_clk)
            self.history.append(dict(entry, data=np.asarray(data, dtype=np.int64)))
            port = recon.Port(valid=entry["valid"], apply=entry["apply"], data=data)
            state = recon.Cycle(rst_n=entry["rst_n"], soft_rst=entry["soft"])
            self.expected = self.model.step(port, state)
            if not entry["rst_n"]:
                self.armed = True

    async def flush(self):
        await self.run([item(valid=0)] * (LATENCY + 2))

    def check_valid_rule(self):
        """Valid rule of the notes, checked on the recorded inputs."""
        errors = 0
        for cycle, valid, _ in self.outputs:
            centre = cycle - LATENCY
            if centre - SPAN < 0:
                continue
            window = self.history[centre - SPAN:centre + SPAN + 1]
            resets = self.history[centre - SPAN:cycle]
            rule = (all(entry["valid"] for entry in window)
                    and all(entry["rst_n"] and not entry["soft"] for entry in resets))
            if bool(valid) != rule:
                errors += 1
        return errors

    def finish(self, minimum_checked=1):
        rule_errors = self.check_valid_rule()
        seconds = time.monotonic() - self.start
        self.dut._log.info(
            f"{self.name}: {self.checked} valid blocks compared, "
            f"{len(self.mismatches)} mismatching cycles, {rule_errors} valid-rule "
            f"disagreements in the model, {seconds:.1f} s wall")
        assert rule_errors == 0, "model disagrees with the valid rule of the notes"
        assert self.checked >= minimum_checked, f"only {self.checked} blocks were compared"
        assert not self.mismatches, (
            f"{len(self.mismatches)} cycles differ, first at cycle {self.mismatches[0][0]}: "
            f"{self.mismatches[0][1]}")


def reset_entries(cycles=3):
    return [item(valid=0, rst_n=0)] * cycles


@cocotb.test()
async def test_random_traffic(dut):
    """Random blocks with random gaps, tags and short resets."""
    rng = np.random.default_rng(SEED)
    bench = HilbertBench(dut, "random traffic")
    await bench.start_clock()
    entries = reset_entries()
    count = 600 if LONG else 120
    for _ in range(count):
        roll = rng.random()
        entries.append(item(
            valid=int(roll > 0.08),
            data=random_block(rng),
            apply=int(rng.random() < 0.05),
            rst_n=int(rng.random() > 0.01),
            soft=int(rng.random() < 0.02)))
    await bench.run(entries)
    await bench.flush()
    bench.finish(minimum_checked=count // 3)


@cocotb.test()
async def test_impulses(dut):
    """Impulses at lane 0, the last lane and mid-block against the taps."""
    rng = np.random.default_rng(SEED + 1)
    bench = HilbertBench(dut, "impulses")
    await bench.start_clock()
    entries = reset_entries()
    background = 2 * SPAN + 2
    lanes_hit = sorted({0, LANES - 1, LANES // 2})
    for lane in lanes_hit:
        for amplitude in (2047, -2048, 1):
            entries += [item(data=np.zeros(LANES, dtype=np.int64))] * background
            block = np.zeros(LANES, dtype=np.int64)
            block[lane] = amplitude
            entries.append(item(data=block))
    entries += [item(data=np.zeros(LANES, dtype=np.int64))] * background
    await bench.run(entries)
    await bench.flush()

    # the response around each impulse is the tap set itself
    stream = []
    for cycle, valid, seen in bench.outputs:
        if valid and seen is not None:
            centre = cycle - LATENCY
            stream.append((centre, seen))
    samples = {}
    for centre, seen in stream:
        for lane in range(LANES):
            samples[centre * LANES + lane] = int(seen[lane])
    impulse_errors = 0
    for index, entry in enumerate(bench.history):
        nonzero = np.nonzero(entry["data"])[0]
        if entry["rst_n"] and nonzero.size == 1:
            position = index * LANES + int(nonzero[0])
            amplitude = int(entry["data"][nonzero[0]])
            for offset, constant in zip(recon.HILBERT_OFFSETS, recon.HILBERT_CONSTANTS):
                for sign in (1, -1):
                    target = position + sign * offset
                    if target not in samples:
                        continue
                    expected = ((sign * constant * amplitude + 256) >> 9) % 4096
                    if samples[target] != expected:
                        impulse_errors += 1
    dut._log.info(f"impulse response checks failing: {impulse_errors}")
    assert impulse_errors == 0
    bench.finish(minimum_checked=10)


@cocotb.test()
async def test_phase_wrap_at_seam(dut):
    """Log steps next to the block seam that put the phase at half a turn."""
    bench = HilbertBench(dut, "phase wrap at the seam")
    await bench.start_clock()
    entries = reset_entries()

    # A log cosine of amplitude 1700 (3.3 log units) gives a phase of about
    # 0.53 turn at its extremes. Periods that do not divide the block move the
    # half-turn crossings across the seam.
    for period in (61.3, 47.7):
        count = 60 if LONG else 24
        index = np.arange(count * LANES)
        samples = np.round(1700 * np.cos(2 * np.pi * index / period)).astype(np.int64)
        for block in samples.reshape(count, LANES):
            entries.append(item(data=block))
    await bench.run(entries)
    await bench.flush()

    # the stimulus must cross half a turn between lane LANES-1 and lane 0
    crossings = 0
    previous = None
    for cycle, valid, seen in bench.outputs:
        if valid and seen is not None:
            if previous is not None and previous[0] == cycle - 1:
                last, first = int(previous[1][LANES - 1]), int(seen[0])
                near = abs(last - 2048) < 200 and abs(first - 2048) < 200
                if near and (last < 2048) != (first < 2048):
                    crossings += 1
            previous = (cycle, seen)
        else:
            previous = None
    dut._log.info(f"half-turn crossings across the seam: {crossings}")
    assert crossings > 0, "stimulus did not cross half a turn at the seam"
    bench.finish(minimum_checked=10)


@cocotb.test()
async def test_resets_gaps_and_stale_history(dut):
    """i_rst_n and soft reset pulses and valid gaps inside traffic."""
    rng = np.random.default_rng(SEED + 2)
    bench = HilbertBench(dut, "resets and gaps")
    await bench.start_clock()
    entries = reset_entries()

    def traffic(count):
        return [item(data=random_block(rng), apply=int(rng.random() < 0.1))
                for _ in range(count)]

    run = 3 * SPAN + 4
    entries += traffic(run)
    entries.append(item(data=random_block(rng), rst_n=0))  # one-cycle hard reset
    entries += traffic(run)
    entries.append(item(data=random_block(rng), soft=1))  # one-cycle soft reset
    entries += traffic(run)
    entries += [item(data=random_block(rng), soft=1)] * 3
    entries += traffic(run)
    entries.append(item(valid=0, data=random_block(rng)))  # one-cycle gap
    entries += traffic(run)
    entries += [item(valid=0, data=random_block(rng))] * (2 * SPAN + 3)
    entries += traffic(run)
    entries += [item(data=random_block(rng), rst_n=0, apply=1)] * 2  # tag during reset
    entries += traffic(run)
    await bench.run(entries)
    await bench.flush()

    # every block after a reset or gap waits for a full window
    bench.finish(minimum_checked=10)
