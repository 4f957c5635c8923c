import os
import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model.out import (DEPTH, LATENCY, OutInputs, OutModel, keep_mask,
                       llr_bits, symbols, tdata_width)

LANES = int(os.environ.get("BQK_LANES", "14"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SHORT = LANES > 28
PERIOD_PS = 2500
LLR_WIDTH = symbols(LANES) * 30
TDATA_W = tdata_width(LANES)


def random_word(rng, bits):
    words = rng.integers(0, 1 << 32, size=-(-bits // 32), dtype=np.uint64)
    value = 0
    for word in words.tolist():
        value = value << 32 | int(word)
    return value & ((1 << bits) - 1)


class OutEnv:
    """Drives bqk_out one cycle at a time and compares every output with the
    model in every cycle once the first reset has been seen."""

    def __init__(self, dut, name, rng):
        self.dut = dut
        self.name = name
        self.rng = rng
        self.model = OutModel(LANES)
        self.cycle = 0
        self.mismatches = []
        self.compared = 0
        self.beats = 0
        self.drops = 0
        self.flag_counts = {"disc": 0, "slip": 0, "slip_carried": 0}
        self.previous = None  # (tvalid, tready, tdata, tkeep, tuser) of the last cycle
        self.written_cycle = {}
        self.latencies = []
        self.drop_pulses = []  # cycles with o_drop high on the port
        self.started = time.monotonic()

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start())
        self.drive(OutInputs(rst_n=0))
        await RisingEdge(self.dut.i_clk)

    def drive(self, inputs):
        dut = self.dut
        dut.i_rst_n.value = inputs.rst_n
        dut.i_soft_rst.value = inputs.soft_rst
        dut.i_valid.value = inputs.valid
        dut.i_llr.value = inputs.llr
        dut.i_qam64.value = inputs.qam64
        dut.i_disc.value = inputs.disc
        dut.i_slip.value = inputs.slip
        dut.i_tready.value = inputs.tready

    def mismatch(self, text):
        self.mismatches.append((self.cycle, text))
        if len(self.mismatches) <= 8:
            self.dut._log.error(f"{self.name}: cycle {self.cycle}: {text}")

    def sample(self, handle):
        value = handle.value
        if not value.is_resolvable:
            return None
        return int(value)

    async def run_cycle(self, inputs):
        """Drive one cycle, compare it and clock the model; return the
        model's outputs and events."""
        self.drive(inputs)
        await ReadOnly()
        expected = self.model.outputs(inputs)
        seen = {
            "tvalid": self.sample(self.dut.o_tvalid),
            "tdata": self.sample(self.dut.o_tdata),
            "tkeep": self.sample(self.dut.o_tkeep),
            "tlast": self.sample(self.dut.o_tlast),
            "tuser": self.sample(self.dut.o_tuser),
            "drop": self.sample(self.dut.o_drop),
        }
        if seen["drop"] == 1:
            self.drop_pulses.append(self.cycle)
        if self.model.known:
            self.compare(inputs, expected, seen)
        elif not inputs.rst_n and seen["tvalid"] != 0:
            self.mismatch("o_tvalid high in the first cycle of i_rst_n")
        events = self.model.step(inputs)
        if events.written is not None:
            self.written_cycle[events.written.number] = self.cycle
            if events.written.slip and not inputs.slip:
                self.flag_counts["slip_carried"] += 1
        if events.accepted is not None:
            self.beats += 1
            if inputs.rst_n:
                written = self.written_cycle.pop(events.accepted.number, None)
                if written is not None:
                    self.latencies.append(self.cycle - written)
        if events.dropped:
            self.drops += 1
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        return expected, events

    def compare(self, inputs, expected, seen):
        self.compared += 1
        if seen["tvalid"] != expected.tvalid:
            self.mismatch(f"o_tvalid {seen['tvalid']} expected {expected.tvalid}")
        if seen["drop"] != expected.drop:
            self.mismatch(f"o_drop {seen['drop']} expected {expected.drop}")
        if seen["tlast"] != 1:
            self.mismatch(f"o_tlast {seen['tlast']} expected 1")
        if expected.tvalid:
            for key in ("tdata", "tkeep", "tuser"):
                want = getattr(expected, key)
                if seen[key] != want:
                    shown = f"0x{seen[key]:x}" if seen[key] is not None else "unknown"
                    self.mismatch(f"o_{key} {shown} expected 0x{want:x} "
                                  f"(entry {expected.head.number})")
            if expected.tuser & 1:
                self.flag_counts["disc"] += 1
            if expected.tuser & 2:
                self.flag_counts["slip"] += 1

        # stream rules, independent of the queue model
        if self.previous is not None and inputs.rst_n:
            valid, ready, data, keep, user = self.previous
            if valid == 1 and ready == 0:
                if seen["tvalid"] != 1:
                    self.mismatch("o_tvalid fell before the beat was accepted")
                elif (seen["tdata"], seen["tkeep"], seen["tuser"]) != (data, keep, user):
                    self.mismatch("beat changed while waiting for i_tready")
        if not inputs.rst_n and seen["tvalid"] != 0:
            self.mismatch("o_tvalid high while i_rst_n is low")
        self.previous = (seen["tvalid"], inputs.tready, seen["tdata"], seen["tkeep"],
                         seen["tuser"])

    def block(self, valid=1, qam64=None, disc=0, slip=0, tready=1, soft_rst=0, rst_n=1):
        """Inputs of one cycle with a random block."""
        if qam64 is None:
            qam64 = int(self.rng.integers(0, 2))
        return OutInputs(rst_n=rst_n, soft_rst=soft_rst, valid=valid,
                         llr=random_word(self.rng, LLR_WIDTH), qam64=qam64,
                         disc=disc, slip=slip, tready=tready)

    async def idle(self, cycles, tready=1):
        for _ in range(cycles):
            await self.run_cycle(self.block(valid=0, tready=tready))

    async def reset(self, cycles=3):
        for _ in range(cycles):
            await self.run_cycle(self.block(valid=int(self.rng.integers(0, 2)),
                                            tready=int(self.rng.integers(0, 2)),
                                            rst_n=0))

    async def drain(self, limit=64):
        for _ in range(limit):
            expected, _ = await self.run_cycle(self.block(valid=0, tready=1))
            if not self.model.queue:
                break
        await self.idle(3)

    def finish(self, minimum_beats=1):
        seconds = time.monotonic() - self.started
        self.dut._log.info(
            f"{self.name}: {self.compared} cycles compared, {self.beats} beats, "
            f"{self.drops} drops, flags {self.flag_counts}, {seconds:.1f} s wall")
        assert not self.mismatches, (
            f"{len(self.mismatches)} mismatching checks, first at cycle "
            f"{self.mismatches[0][0]}: {self.mismatches[0][1]}")
        assert self.beats >= minimum_beats, f"only {self.beats} beats accepted"


# TESTS
@cocotb.test()
async def test_random_traffic(dut):
    """Random blocks with valid gaps, random flags and random backpressure,
    with stalls past the buffer depth."""
    rng = np.random.default_rng(SEED)
    env = OutEnv(dut, "random traffic", rng)
    await env.start()
    await env.reset()
    cycles = 3000 if SHORT else 6000
    ready_probability = 0.7
    stall = 0
    for _ in range(cycles):
        if stall == 0 and rng.random() < 0.01:
            stall = int(rng.integers(4, 30))
            ready_probability = float(rng.choice([0.2, 0.5, 0.8, 1.0]))
        tready = 0 if stall else int(rng.random() < ready_probability)
        stall = max(stall - 1, 0)
        inputs = env.block(valid=int(rng.random() < 0.85),
                           disc=int(rng.random() < 0.03),
                           slip=int(rng.random() < 0.03),
                           tready=tready)
        await env.run_cycle(inputs)
    await env.drain()
    assert env.drops > 0, "no block was dropped"
    assert env.flag_counts["slip"] > 0 and env.flag_counts["disc"] > 0
    assert env.flag_counts["slip_carried"] > 0, "no slip was carried past a drop or gap"
    env.finish(minimum_beats=cycles // 4)


@cocotb.test()
async def test_latency_and_beats(dut):
    """With TREADY high every block leaves LATENCY cycles after it arrives,
    with TKEEP and the zero bits set by its QAM order."""
    rng = np.random.default_rng(SEED + 1)
    env = OutEnv(dut, "latency", rng)
    await env.start()
    await env.reset()
    seen_orders = set()
    for number in range(200 if SHORT else 600):
        qam64 = number // 7 % 2
        inputs = env.block(valid=1, qam64=qam64, tready=1)
        # fill the bits above the 16-QAM LLRs so that the clearing is seen
        if not qam64:
            inputs.llr |= ((1 << LLR_WIDTH) - 1) ^ ((1 << llr_bits(LANES, 0)) - 1)
        await env.run_cycle(inputs)
        seen_orders.add(qam64)
    await env.drain()
    assert seen_orders == {0, 1}
    assert env.latencies, "no latency measured"
    assert set(env.latencies) == {LATENCY}, f"latencies seen: {sorted(set(env.latencies))}"
    dut._log.info(f"buffer latency {LATENCY} cycles over {len(env.latencies)} blocks; "
                  f"TKEEP 16-QAM 0x{keep_mask(LANES, 0):x}, 64-QAM 0x{keep_mask(LANES, 1):x}, "
                  f"TDATA_W {TDATA_W}")
    env.finish(minimum_beats=100)


@cocotb.test()
async def test_flags_and_drops(dut):
    """Directed flag cases: disc after reset, after a gap and after a drop,
    i_disc and i_slip on written blocks, and a slip of a dropped block or an
    invalid slot carried to the next block written."""
    rng = np.random.default_rng(SEED + 2)
    env = OutEnv(dut, "flags", rng)
    await env.start()
    await env.reset()
    accepted = []

    async def cycle(inputs):
        _, events = await env.run_cycle(inputs)
        if events.accepted is not None:
            accepted.append(events.accepted)
        return events

    # first block after reset carries disc
    await cycle(env.block(tready=1))
    await cycle(env.block(tready=1))
    await env.idle(4)

    # fill the buffer with TREADY low, then drop a slipping block
    for _ in range(DEPTH + 2):
        await cycle(env.block(tready=0))
    dropped = await cycle(env.block(slip=1, tready=0))
    assert dropped.dropped, "block into a full buffer was not dropped"
    dropped = await cycle(env.block(tready=0))
    assert dropped.dropped

    # drain two beats, then the next written block gets disc and the slip
    await cycle(env.block(valid=0, tready=1))
    await cycle(env.block(valid=0, tready=1))
    written = await cycle(env.block(tready=0))
    assert written.written is not None
    assert written.written.slip == 1 and written.written.disc == 1, written.written
    await env.drain()

    # slip on an invalid slot moves to the next written block
    await cycle(env.block(tready=1))
    await cycle(env.block(valid=0, slip=1, tready=1))
    written = await cycle(env.block(tready=1))
    assert written.written.slip == 1 and written.written.disc == 1

    # i_disc and i_slip on a written block, no pending flags
    written = await cycle(env.block(disc=1, tready=1))
    assert written.written.disc == 1 and written.written.slip == 0
    written = await cycle(env.block(slip=1, tready=1))
    assert written.written.slip == 1 and written.written.disc == 0
    written = await cycle(env.block(tready=1))
    assert written.written.slip == 0 and written.written.disc == 0

    # a slip pending from a drop is cleared by a soft reset
    for _ in range(DEPTH + 1):
        await cycle(env.block(tready=0))
    await cycle(env.block(slip=1, tready=0))
    await cycle(env.block(valid=0, soft_rst=1, tready=0))
    await cycle(env.block(valid=1, soft_rst=1, tready=1))
    written = await cycle(env.block(tready=1))
    assert written.written.slip == 0 and written.written.disc == 1
    await env.drain()

    # the stall in the arrival cycle: a full buffer drops even when a beat
    # leaves in the same cycle
    for _ in range(DEPTH + 2):
        await cycle(env.block(tready=0))
    events = await cycle(env.block(tready=1))
    assert events.dropped and events.accepted is not None
    await env.drain()
    env.finish(minimum_beats=20)


@cocotb.test()
async def test_soft_reset_holds_beat(dut):
    """A soft reset with TVALID high and TREADY low keeps the presented beat
    until it is accepted and flushes the rest."""
    rng = np.random.default_rng(SEED + 3)
    env = OutEnv(dut, "soft reset", rng)
    await env.start()
    await env.reset()
    for repeat in range(6):
        for _ in range(int(rng.integers(LATENCY, DEPTH + 3))):
            await env.run_cycle(env.block(tready=0))
        head = env.model.queue[0]
        soft_cycles = int(rng.integers(1, 5))
        for _ in range(soft_cycles):
            await env.run_cycle(env.block(valid=int(rng.integers(0, 2)), soft_rst=1, tready=0))
        assert len(env.model.queue) == 1 and env.model.queue[0] is head
        # the sink waits a little longer, then takes the beat
        for _ in range(int(rng.integers(0, 4))):
            await env.run_cycle(env.block(valid=0, soft_rst=repeat % 2, tready=0))
        _, events = await env.run_cycle(env.block(valid=0, tready=1))
        assert events.accepted is head
        assert not env.model.queue
        _, events = await env.run_cycle(env.block(tready=1))
        assert events.written.disc == 1
        await env.drain()
    # soft reset while the head is accepted in the same cycle flushes all
    for _ in range(5):
        await env.run_cycle(env.block(tready=0))
    _, events = await env.run_cycle(env.block(valid=1, soft_rst=1, tready=1))
    assert events.accepted is not None and not env.model.queue
    await env.drain()
    env.finish(minimum_beats=12)


@cocotb.test()
async def test_reset_under_traffic(dut):
    """i_rst_n under traffic: TVALID low in the same cycle, the queue emptied,
    the first block after it carries disc, and the stream works again."""
    rng = np.random.default_rng(SEED + 4)
    env = OutEnv(dut, "reset under traffic", rng)
    await env.start()
    await env.reset()
    for repeat in range(5):
        for _ in range(int(rng.integers(5, 40))):
            await env.run_cycle(env.block(valid=int(rng.random() < 0.9),
                                          slip=int(rng.random() < 0.1),
                                          tready=int(rng.random() < 0.4)))
        await env.reset(int(rng.integers(1, 4)))
        # block in the first cycle after reset
        _, events = await env.run_cycle(env.block(tready=int(rng.integers(0, 2))))
        assert events.written.disc == 1 and events.written.slip == 0
        for _ in range(20):
            await env.run_cycle(env.block(valid=int(rng.random() < 0.9),
                                          tready=int(rng.random() < 0.7)))
    await env.drain()
    env.finish(minimum_beats=10)


@cocotb.test()
async def test_isolated_stalls(dut):
    """Continuous input with isolated one-cycle TREADY stalls. Each stall
    holds one more block, nothing is dropped until DEPTH blocks are held, the
    first drop comes in the cycle the model gives, and every later stall
    drops one block."""
    rng = np.random.default_rng(SEED + 5)
    env = OutEnv(dut, "isolated stalls", rng)
    await env.start()
    await env.reset()
    rounds = 3 if SHORT else 8
    for round_number in range(rounds):
        await env.idle(LATENCY + 2)
        stalls = []  # (cycle, blocks held at its start)
        first_drop = None  # (cycle, blocks held, stalls before it)
        drops_after = []  # drops between each later stall and the next
        next_stall = env.cycle + int(rng.integers(LATENCY + 2, 16))
        while len(drops_after) < 4:
            c = env.cycle
            stall = c == next_stall
            held = env.model.held()
            _, events = await env.run_cycle(env.block(tready=0 if stall else 1))
            if events.dropped:
                assert held == DEPTH, f"cycle {c}: dropped with {held} blocks held"
                if first_drop is None:
                    first_drop = (c, held, len(stalls))
                else:
                    drops_after[-1] += 1
            else:
                assert events.written is not None and held < DEPTH
            if stall:
                stalls.append((c, held))
                if first_drop is not None:
                    drops_after.append(0)
                next_stall = c + int(rng.integers(2, 16))
        await env.run_cycle(env.block(tready=1))
        assert first_drop is not None, "no block was dropped"
        model_pulse = first_drop[0] + 1
        port_pulses = [cycle for cycle in env.drop_pulses if cycle > stalls[0][0]]
        dut._log.info(
            f"round {round_number}: stalls at cycles {[cycle for cycle, _ in stalls]} with "
            f"{[held for _, held in stalls]} blocks held; first drop at cycle {first_drop[0]} "
            f"with {first_drop[1]} held after {first_drop[2]} stalls, o_drop expected in cycle "
            f"{model_pulse}, seen first in {port_pulses[:1]}; drops between later stalls "
            f"{drops_after[:-1]}")
        assert first_drop[2] == DEPTH - LATENCY, (
            f"first drop after {first_drop[2]} stalls, expected {DEPTH - LATENCY}")
        assert port_pulses and port_pulses[0] == model_pulse, (
            f"first o_drop in cycle {port_pulses[:1]}, model {model_pulse}")
        assert all(count == 1 for count in drops_after[:-1]), drops_after
        await env.idle(DEPTH + LATENCY + 2)
        await env.drain()
    env.finish(minimum_beats=rounds * 20)


@cocotb.test()
async def test_soft_reset_reads_in_flight(dut):
    """Soft resets under continuous input while reads are in flight: a beat
    presented and not accepted stays until it is accepted, every other held
    block is flushed, nothing is written during the soft reset, and the next
    block written carries the discontinuity bit."""
    rng = np.random.default_rng(SEED + 6)
    env = OutEnv(dut, "soft reset with reads in flight", rng)
    await env.start()
    await env.reset()
    cases = 16 if SHORT else 48
    kept = 0
    unpresented_flushed = 0
    for case in range(cases):
        pattern = case % 4
        run = int(rng.integers(1, 3 * LATENCY))
        for step in range(run):
            if pattern == 0:
                tready = 1
            elif pattern == 1:
                tready = int(rng.random() < 0.7)
            elif pattern == 2:
                tready = 0 if step < run - 1 else 1
            else:
                tready = int(step % 3 != 2)
            await env.run_cycle(env.block(tready=tready))

        model = env.model
        presented = model.presentable()
        head = model.queue[0] if presented else None
        held = model.held()
        young = sum(1 for entry in model.queue if entry.cycle > model.cycle - LATENCY)
        soft_tready = int(rng.integers(0, 2))
        _, events = await env.run_cycle(env.block(valid=int(rng.integers(0, 2)), soft_rst=1,
                                                  tready=soft_tready))
        assert events.written is None and not events.dropped
        if presented and not soft_tready:
            assert model.queue == [head], "the presented beat was not kept"
            kept += 1
        else:
            assert not model.queue, "blocks survived the soft reset"
        taken = 1 if events.accepted is not None else 0
        assert len(events.flushed) == held - taken - len(model.queue)
        unpresented_flushed += min(young, len(events.flushed))

        for _ in range(int(rng.integers(0, 3))):
            await env.run_cycle(env.block(valid=int(rng.integers(0, 2)), soft_rst=1,
                                          tready=int(rng.integers(0, 2))))
        for _ in range(int(rng.integers(0, 3))):
            await env.run_cycle(env.block(valid=0, tready=0))
        _, events = await env.run_cycle(env.block(tready=int(rng.integers(0, 2))))
        assert events.written is not None and events.written.disc == 1
    await env.drain()
    dut._log.info(f"{cases} soft resets, {kept} kept a presented beat, {unpresented_flushed} "
                  f"blocks flushed before they could be presented")
    assert kept >= cases // 4 and unpresented_flushed >= cases
    env.finish(minimum_beats=cases)
