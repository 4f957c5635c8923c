import os
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from apb import ApbMaster
from model import equalizer as eq
from model import recon
from model import regs as rm
from model.fixed import pack_lanes

LANES = int(os.environ.get("BQK_LANES", "14"))
LOW_CSPR = int(os.environ.get("BQK_LOW_CSPR", "0"))
SEED = int(os.environ.get("BQK_SEED", "1"))
RLANES = 2 * LANES if LOW_CSPR else LANES
PERIOD_PS = 2500
COUNT_W = 32
D_LMS = 17  # loop delay of the LMS design notes
PIPELINE_CYCLES = 80  # longer than the latency from the ADC port to the buffer
UNIT_GAIN = 0x100

# WINDOW LOSSES
# Blocks of a valid run that the pipeline marks invalid: every window loses
# its reach on each side of the run, and the FFE its history at the start.
RECON = recon.Recon(LANES, LOW_CSPR)
HALF_BANDS = [unit for unit in (RECON.interp, RECON.decim) if unit is not None]
INTERP_LOSS = RECON.interp.back + RECON.interp.ahead if LOW_CSPR else 0
RUN_LOSS = (2 * RECON.hilbert.span + eq.Equalizer(LANES).hist
            + sum(unit.back + unit.ahead for unit in HALF_BANDS))

# The counter register of the design holds the six counters in register map
# order, CLIP_COUNT in the least significant word.
COUNTER_PATH = ("u_regs", "u_counters", "count_r")
NAMES = {
    rm.CLIP_COUNT: "CLIP_COUNT",
    rm.FLOOR_COUNT: "FLOOR_COUNT",
    rm.LOST_VALID_COUNT: "LOST_VALID_COUNT",
    rm.DROP_COUNT: "DROP_COUNT",
    rm.SLIP_COUNT: "SLIP_COUNT",
    rm.MODE_CHANGE_COUNT: "MODE_CHANGE_COUNT",
}

# Tap guard setting for the slips: THRESH at its minimum, HOLDOFF at D_LMS
GUARD_THRESH = rm.GUARD_THRESH_MIN
GUARD_SPIKE = 24  # last tap, 12 places after the centre
CENTRE = 12
ONE = 0x0400  # tap value 1.0, signed 6.10


def lms_ctrl(force=0, guard=0):
    """LMS_CTRL with STEP_K 10 and the taps frozen."""
    return 10 | 1 << 8 | force << 9 | guard << 12


class CounterBench:
    """bqk_top with an ADC source, the APB master and a backdoor into the
    counter register."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = np.random.default_rng(SEED)
        self.apb = ApbMaster(dut)
        self.queue = deque()
        self.stream = False  # random valid blocks whenever the queue is empty
        self.counters = dut
        for name in COUNTER_PATH:
            self.counters = getattr(self.counters, name)
        self.maximum_reads = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, PERIOD_PS, unit="ps").start())
        dut.i_rst_n.value = 0
        dut.i_adc_valid.value = 0
        dut.i_adc_data.value = 0
        dut.i_tready.value = 1
        cocotb.start_soon(self.drive())
        await self.cycles(4)
        dut.i_rst_n.value = 1
        await self.cycles(2)

    # ADC SOURCE
    def random_codes(self):
        return self.rng.integers(16, 240, size=LANES)

    async def drive(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            if self.queue:
                valid, codes = self.queue.popleft()
            elif self.stream:
                valid, codes = 1, self.random_codes()
            else:
                valid, codes = 0, np.zeros(LANES, dtype=np.int64)
            self.dut.i_adc_valid.value = valid
            self.dut.i_adc_data.value = pack_lanes(codes, 8)

    async def play(self, blocks, settle=20):
        """Send the blocks back to back, then idle for ``settle`` cycles."""
        self.queue.extend((1, codes) for codes in blocks)
        while self.queue:
            await RisingEdge(self.dut.i_clk)
        await self.cycles(settle)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    # REGISTERS
    async def read(self, address):
        result = await self.apb.transfer(False, address)
        assert not result.error, f"read of {NAMES.get(address, hex(address))} got PSLVERR"
        if address in NAMES and result.data == rm.COUNT_MAX:
            self.maximum_reads += 1
        return result.data

    async def write(self, address, data):
        await self.apb.write(address, data)

    async def apply(self, settings):
        for address, value in settings.items():
            await self.write(address, value)
        await self.write(rm.CMD, rm.CMD_APPLY)
        await self.wait_not_busy()

    async def wait_not_busy(self, limit=200):
        for _ in range(limit):
            if not await self.read(rm.STATUS) & rm.STATUS_APPLY_BUSY:
                return
        raise AssertionError("STATUS.APPLY_BUSY stayed set")

    async def tap_write(self, bank, index, data):
        await self.write(rm.TAP_INDEX, bank << 8 | index)
        await self.write(rm.TAP_WDATA, data)

    # BACKDOOR
    async def load(self, address, value):
        """Write one counter in the design, between two edges."""
        await FallingEdge(self.dut.i_clk)
        shift = COUNT_W * rm.COUNTERS.index(address)
        word = int(self.counters.value)
        word = word & ~(rm.COUNT_MAX << shift) | value << shift
        self.counters.value = word
        await RisingEdge(self.dut.i_clk)


async def check_saturation(bench, address, headroom, burst):
    """Load the counter ``headroom`` events below its maximum, count one
    burst below it, then saturate, hold and clear. ``burst`` makes events
    through the ports and returns how many the specification gives."""
    name = NAMES[address]
    log = bench.dut._log
    start = rm.COUNT_MAX - headroom
    await bench.load(address, start)
    seen = await bench.read(address)
    assert seen == start, f"{name} read 0x{seen:08x} after a load of 0x{start:08x}"

    # one burst below the maximum
    events = await burst()
    assert 0 < events < headroom, f"first burst of {events} events does not fit the headroom"
    expected = start + events
    seen = await bench.read(address)
    log.info(f"{name}: loaded 0x{start:08x}, {events} events, read 0x{seen:08x}")
    assert seen == expected, (
        f"{name} read 0x{seen:08x} after {events} events, expected 0x{expected:08x}")

    # bursts past the maximum
    total = events
    while total < headroom:
        total += await burst()
    seen = await bench.read(address)
    log.info(f"{name}: {total} events in all from 0x{start:08x}, read 0x{seen:08x}")
    assert seen == rm.COUNT_MAX, (
        f"{name} read 0x{seen:08x} after {total} events, expected 0x{rm.COUNT_MAX:08x}")

    # more events at the maximum
    events = await burst()
    seen = await bench.read(address)
    log.info(f"{name}: {events} more events at the maximum, read 0x{seen:08x}")
    assert seen == rm.COUNT_MAX, f"{name} left its maximum after {events} events: 0x{seen:08x}"

    # clear with no event in flight
    await bench.write(rm.CMD, rm.CMD_CLEAR_COUNTERS)
    seen = await bench.read(address)
    log.info(f"{name}: read 0x{seen:08x} after CLEAR_COUNTERS")
    assert seen == 0, f"{name} read 0x{seen:08x} after CLEAR_COUNTERS"
    assert bench.maximum_reads >= 2, "no read of a counter at its maximum"


async def started_bench(dut):
    bench = CounterBench(dut)
    await bench.start()
    return bench


async def fixed_gain(bench):
    """AGC held at a gain of 1.0, so intensity equals the ADC code."""
    await bench.apply({rm.AGC_CTRL: 0x92, rm.AGC_GAIN_SET: UNIT_GAIN})


def floor_hits(blocks):
    """FLOOR_COUNT increments from a run of blocks at unit gain and the reset
    floor, given by the log model behind the interpolator model in the
    low-CSPR build."""
    cycle = recon.Cycle(pending=recon.ReconConfig())
    interp = recon.Interp(LANES) if LOW_CSPR else None
    log = recon.Log(RLANES)
    slots = [recon.Port(valid=1, data=recon.ingress_samples(codes, 0, UNIT_GAIN)[0])
             for codes in blocks]
    slots += [recon.Port() for _ in range(PIPELINE_CYCLES)]
    hits = 0
    for port in slots:
        if interp is not None:
            port = interp.step(port, cycle)
        hits += log.step(port, cycle).extra["floor_count"]
    return hits


# TESTS
@cocotb.test()
async def test_lost_valid_count_saturates(dut):
    """LOST_VALID_COUNT loaded near its maximum counts each gap, stops at
    2^32 - 1 and clears."""
    bench = await started_bench(dut)

    async def gaps(count=3):
        for _ in range(count):
            await bench.play([bench.random_codes() for _ in range(3)], settle=6)
        await bench.cycles(6)
        return count

    await check_saturation(bench, rm.LOST_VALID_COUNT, 5, gaps)


@cocotb.test()
async def test_clip_count_saturates(dut):
    """CLIP_COUNT loaded near its maximum counts rail codes, stops at
    2^32 - 1 and clears."""
    bench = await started_bench(dut)
    await fixed_gain(bench)
    rails = LANES // 2

    async def clipped_blocks(blocks=2):
        codes = np.full(LANES, 128)
        codes[:rails] = 255
        codes[rails - 1] = 0
        await bench.play([codes] * blocks)
        return blocks * rails

    await check_saturation(bench, rm.CLIP_COUNT, 3 * rails, clipped_blocks)


@cocotb.test()
async def test_floor_count_saturates(dut):
    """FLOOR_COUNT loaded near its maximum counts samples at the log floor,
    interpolated samples included in the low-CSPR build, stops at 2^32 - 1
    and clears."""
    bench = await started_bench(dut)
    await fixed_gain(bench)

    # Code 1 is at the reset floor of 1 and is no rail. The interpolator
    # passes only the inner blocks of a run, so its runs are longer.
    codes = np.full(LANES, 128)
    codes[:LANES // 2] = 1
    run = [codes] * (2 + INTERP_LOSS)
    hits = floor_hits(run)
    dut._log.info(f"{len(run)} blocks a burst, {hits} floor hits in the model")

    async def floor_blocks():
        await bench.play(run)
        return hits

    await check_saturation(bench, rm.FLOOR_COUNT, hits + hits // 2, floor_blocks)


@cocotb.test()
async def test_drop_count_saturates(dut):
    """DROP_COUNT loaded near its maximum counts blocks that arrive at the
    full output buffer, stops at 2^32 - 1 and clears."""
    bench = await started_bench(dut)
    dut.i_tready.value = 0
    run = RUN_LOSS + 10

    async def dropped_run(blocks=run):
        await bench.play([bench.random_codes() for _ in range(blocks)], settle=PIPELINE_CYCLES)
        return blocks - RUN_LOSS

    # fill the buffer
    await bench.play([bench.random_codes() for _ in range(RUN_LOSS + 8)], settle=PIPELINE_CYCLES)
    await check_saturation(bench, rm.DROP_COUNT, 15, dropped_run)
    dut.i_tready.value = 1
    await bench.cycles(20)


@cocotb.test()
async def test_slip_count_saturates(dut):
    """SLIP_COUNT loaded near its maximum counts the slips of the tap guard,
    stops at 2^32 - 1 and clears. Each swap to a bank with a spike on the last
    tap and p = 0 makes 12 guard shifts down to the centre, 6 of which wrap p."""
    bench = await started_bench(dut)
    await bench.apply({rm.LMS_CTRL: lms_ctrl(guard=1), rm.GUARD_CTRL: D_LMS << 16 | GUARD_THRESH})
    bank = 0

    async def swap_to_spike():
        nonlocal bank
        bank ^= 1
        await bench.tap_write(bank, CENTRE, 0)
        await bench.tap_write(bank, GUARD_SPIKE, ONE)
        await bench.tap_write(bank, 25, 0)
        await bench.apply({rm.FFE_CTRL: bank})
        await bench.cycles((GUARD_SPIKE - CENTRE + 1) * (D_LMS + 1) + 20)
        status = await bench.read(rm.STATUS)
        assert bool(status & rm.STATUS_ACTIVE_BANK) == bool(bank), "no swap in STATUS.ACTIVE_BANK"
        return (GUARD_SPIKE - CENTRE) // 2

    await check_saturation(bench, rm.SLIP_COUNT, 10, swap_to_spike)


@cocotb.test()
async def test_mode_change_count_saturates(dut):
    """MODE_CHANGE_COUNT loaded near its maximum counts forced mode changes,
    stops at 2^32 - 1 and clears."""
    bench = await started_bench(dut)
    bench.stream = True
    await bench.apply({rm.LMS_CTRL: lms_ctrl(force=1)})
    await bench.cycles(PIPELINE_CYCLES)
    assert not await bench.read(rm.STATUS) & rm.STATUS_DD_MODE, "not in radius-directed mode"

    async def toggles():
        for force, mode in ((2, rm.STATUS_DD_MODE), (1, 0)):
            await bench.apply({rm.LMS_CTRL: lms_ctrl(force=force)})
            await bench.cycles(10)
            status = await bench.read(rm.STATUS)
            assert status & rm.STATUS_DD_MODE == mode, f"forced mode {force} not in STATUS.DD_MODE"
        return 2

    await check_saturation(bench, rm.MODE_CHANGE_COUNT, 3, toggles)
    bench.stream = False
