import json
import os
import time
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from apb import ApbMaster
from model import float_rx, recon, stimulus
from model import regs as rm
from model.fixed import pack_lanes, unpack_lanes, to_signed
from model.recon import Cycle, ReconConfig

LANES = int(os.environ.get("BQK_LANES", "14"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SHORT = LANES > 28  # the 140-lane runs are shorter
PERIOD_PS = 2500
SPAN = -(-31 // LANES)

# REGISTERS
RECON_SHADOWS = (rm.AGC_CTRL, rm.AGC_GAIN_SET, rm.DARK_LEVEL, rm.LOG_FLOOR, rm.CARRIER_CTRL,
                 rm.CARRIER_SET, rm.NCO_FREQ)
SHADOW_RESET = {address: rm.SHADOWS[address][0] for address in RECON_SHADOWS}
SHADOW_MASK = {address: rm.SHADOWS[address][1] for address in RECON_SHADOWS}
LOOP_SHIFT_MIN = {rm.AGC_CTRL: rm.AGC_LOOP_SHIFT_MIN, rm.CARRIER_CTRL: rm.CARRIER_LOOP_SHIFT_MIN}


def decode_shadows(shadows):
    config = ReconConfig()
    agc = shadows[rm.AGC_CTRL]
    config.agc.freeze = agc & 1
    config.agc.override = agc >> 1 & 1
    config.agc.loop_shift = agc >> 4 & 0xF
    config.agc.gain_set = shadows[rm.AGC_GAIN_SET]
    config.agc.dark_level = shadows[rm.DARK_LEVEL]
    config.log.floor_level = shadows[rm.LOG_FLOOR]
    carrier = shadows[rm.CARRIER_CTRL]
    config.carrier.freeze = carrier & 1
    config.carrier.override = carrier >> 1 & 1
    config.carrier.loop_shift = carrier >> 4 & 0xF
    config.carrier.level_set = to_signed(shadows[rm.CARRIER_SET], 10)
    config.nco.freq = shadows[rm.NCO_FREQ]
    return config


# PROBED UNIT PORTS
BUSES = {
    "ingress": [("o_int", 12, True)],
    "log": [("o_log", 12, True)],
    "hilbert": [("o_phase", 12, False)],
    "field": [("o_i", 10, True), ("o_q", 10, True)],
    "carrier": [("o_i", 10, True), ("o_q", 10, True)],
    "nco": [("o_i", 10, True), ("o_q", 10, True)],
}
ALWAYS_COMPARED = {
    "ingress": [("o_clip_count", "clip_count"), ("o_lost_valid", "lost_valid")],
    "log": [("o_floor_count", "floor_count")],
}
COMPARED_WHEN_VALID = {
    "ingress": [("o_gain", "gain")],
    "carrier": [("o_level", "level")],
}


def expected_buses(unit, port):
    data = port.data
    if unit in ("field", "carrier", "nco"):
        return [data[0], data[1]]
    return [data]


class ReconEnv:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.apb = ApbMaster(dut)
        self.model = recon.Recon(LANES)
        self.units = {name: getattr(dut, "u_" + name) for name in recon.Recon.UNITS}
        self.queue = deque()
        self.background = self.idle_source()
        self.cycle = 0
        self.reference = None
        self.expected = None
        self.armed = False
        self.ctrl = 0
        self.ctrl_events = {}
        self.apply_events = {}
        self.shadows = dict(SHADOW_RESET)
        self.pending = ReconConfig()
        self.mismatches = {}
        self.checked = {name: 0 for name in recon.Recon.UNITS}
        self.records = {name: [] for name in recon.Recon.UNITS}
        self.keep_records = False
        self.counter_totals = {"clip": 0, "floor": 0, "lost": 0}
        self.reset_ends = []  # first cycle after each reset of either kind
        self.first_valid_after = []
        self.cycle_event = Event()
        self.watchers = []
        self.started = time.monotonic()
        self.stopped = False

    # SOURCES
    @staticmethod
    def idle_source():
        while True:
            yield {"valid": 0, "data": None}

    def stream_source(self, codes, valid_probability=1.0, rng=None):
        blocks = stimulus.blocks(np.asarray(codes), LANES)
        index = 0
        while True:
            valid = 1
            if rng is not None and rng.random() > valid_probability:
                valid = 0
            yield {"valid": valid, "data": blocks[index % len(blocks)]}
            if valid:
                index += 1

    # CLOCK LOOP
    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_adc_valid.value = 0
        self.dut.i_adc_data.value = 0
        self.dut.i_tready.value = 1
        await RisingEdge(self.dut.i_clk)
        self.reference = (get_sim_time("ps"), 0)
        cocotb.start_soon(self.clock_loop())

    def edge_cycle_now(self):
        """Number of the cycle that the edge just passed has ended."""
        now = get_sim_time("ps")
        return round((now - self.reference[0]) / PERIOD_PS) + self.reference[1]

    async def clock_loop(self):
        self.cycle = 1
        rst_history = {}
        while not self.stopped:
            cycle = self.cycle
            if self.queue:
                entry = self.queue.popleft()
            else:
                entry = next(self.background)
            entry = dict(entry)
            entry.setdefault("rst_n", 1)
            data = entry.get("data")
            if data is None:
                data = np.zeros(LANES, dtype=np.int64)
            data = np.asarray(data, dtype=np.int64)
            entry["data"] = data
            self.dut.i_rst_n.value = entry["rst_n"]
            self.dut.i_adc_valid.value = entry["valid"]
            self.dut.i_adc_data.value = pack_lanes(data, 8)
            if not entry["rst_n"]:
                self.shadows = dict(SHADOW_RESET)
            rst_history[cycle] = entry["rst_n"]
            for watcher in list(self.watchers):
                watcher(cycle, entry)

            await ReadOnly()
            self.compare(cycle)
            if not entry["rst_n"]:
                self.counter_totals = {key: 0 for key in self.counter_totals}
            await RisingEdge(self.dut.i_clk)

            # control state left by the edge that ended the previous cycle
            previous = cycle - 1
            apply = 0
            if not rst_history.get(previous, 1):
                self.ctrl = 0
                self.pending = ReconConfig()
            else:
                if previous in self.ctrl_events:
                    self.ctrl = self.ctrl_events.pop(previous)
                if previous in self.apply_events:
                    self.pending = self.apply_events.pop(previous)
                    apply = 1
            inputs = Cycle(rst_n=entry["rst_n"], soft_rst=self.ctrl,
                           adc_valid=entry["valid"], adc_data=data, apply=apply,
                           pending=self.pending)
            self.expected = self.model.step(inputs)
            if not entry["rst_n"]:
                self.armed = True
            self.cycle = cycle + 1
            self.cycle_event.set()
            self.cycle_event = Event()

    # COMPARISON
    def mismatch(self, unit, cycle, text):
        entries = self.mismatches.setdefault(unit, [])
        entries.append((cycle, text))
        if len(entries) <= 5:
            self.dut._log.error(f"{self.name}: cycle {cycle} u_{unit}: {text}")

    def read_bus(self, handle, width, signed):
        value = handle.value
        if not value.is_resolvable:
            return None
        return unpack_lanes(value.to_unsigned(), LANES, width, signed)

    def compare(self, cycle):
        if self.expected is None or not self.armed:
            return
        for unit, expected in self.expected.items():
            probe = self.units[unit]
            valid = probe.o_valid.value
            apply = probe.o_apply.value
            if not valid.is_resolvable or int(valid) != expected.valid:
                self.mismatch(unit, cycle, f"o_valid {valid} expected {expected.valid}")
            if not apply.is_resolvable or int(apply) != expected.apply:
                self.mismatch(unit, cycle, f"o_apply {apply} expected {expected.apply}")
            for port_name, key in ALWAYS_COMPARED.get(unit, []):
                seen = getattr(probe, port_name).value
                if not seen.is_resolvable or int(seen) != expected.extra[key]:
                    self.mismatch(unit, cycle, f"{port_name} {seen} expected {expected.extra[key]}")
            if not expected.valid:
                continue
            for port_name, key in COMPARED_WHEN_VALID.get(unit, []):
                seen = getattr(probe, port_name).value
                width = len(seen) if hasattr(seen, '__len__') else 1
                want = expected.extra[key] & ((1 << width) - 1)
                if not seen.is_resolvable or int(seen) != want:
                    self.mismatch(unit, cycle, f"{port_name} {seen} expected {want}")
            seen_buses = []
            for (port_name, width, signed), want in zip(BUSES[unit], expected_buses(unit, expected)):
                seen = self.read_bus(getattr(probe, port_name), width, signed)
                seen_buses.append(seen)
                if seen is None:
                    self.mismatch(unit, cycle, f"{port_name} has unknown bits")
                    continue
                wrong = np.nonzero(seen != want)[0]
                if wrong.size:
                    lane = int(wrong[0])
                    self.mismatch(unit, cycle,
                                  f"{port_name} differs in {wrong.size} lanes, lane {lane}: "
                                  f"seen {int(seen[lane])} expected {int(want[lane])}")
            self.checked[unit] += 1
            if self.keep_records:
                self.records[unit].append((cycle, [np.array(bus) for bus in expected_buses(unit, expected)],
                                           dict(expected.extra)))
        ingress = self.expected["ingress"]
        self.counter_totals["clip"] += ingress.extra["clip_count"]
        self.counter_totals["lost"] += ingress.extra["lost_valid"]
        self.counter_totals["floor"] += self.expected["log"].extra["floor_count"]
        hilbert = self.expected["hilbert"]
        if hilbert.valid and self.reset_ends and self.first_valid_after[-1] is None:
            self.first_valid_after[-1] = cycle

    # TIME
    async def cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await self.cycle_event.wait()

    async def drain(self):
        latency = sum(self.model.latencies.values()) + 4
        await self.cycles(latency)

    # REGISTER ACCESS
    def note_write(self, cycle, address, data, strobe):
        address &= 0xFFC
        if address in self.shadows:
            value = rm.merge_bytes(self.shadows[address], data, strobe) & SHADOW_MASK[address]
            if address in LOOP_SHIFT_MIN and strobe & 0x1:
                least = LOOP_SHIFT_MIN[address]
                value = (value & ~0xF0) | max(value >> 4 & 0xF, least) << 4
            if address == rm.LOG_FLOOR and strobe & 0x3:
                value = min(max(value, 1), 2047)
            self.shadows[address] = value
        elif address == rm.CTRL and strobe & 1:
            self.ctrl_events[cycle] = data & 1
        elif address == rm.CMD and strobe & 1 and data & rm.CMD_APPLY:
            self.apply_events[cycle] = decode_shadows(self.shadows)
        elif address == rm.CMD and strobe & 1 and data & rm.CMD_CLEAR_COUNTERS:
            pass

    async def write(self, address, data, strobe=0xF, aligned=False):
        result = await self.apb.write(address, data, strobe, aligned=aligned)
        self.note_write(self.edge_cycle_now(), address, data, strobe)
        return result

    async def read(self, address):
        return await self.apb.read(address)

    async def wait_not_busy(self, limit=400):
        for _ in range(limit):
            status = await self.read(rm.STATUS)
            if not status & rm.STATUS_APPLY_BUSY:
                return
        raise AssertionError("STATUS.APPLY_BUSY stayed set")

    async def apply(self, settings):
        """Write the given shadow registers and apply them."""
        await self.wait_not_busy()
        for address, value in settings.items():
            await self.write(address, value)
        await self.write(rm.CMD, rm.CMD_APPLY)

    async def reset(self, cycles=4):
        self.queue.extend([{"valid": 0, "data": None, "rst_n": 0}] * cycles)
        await self.cycles(cycles + 2)

    def note_reset_end(self):
        self.reset_ends.append(self.cycle)
        self.first_valid_after.append(None)

    async def check_counters(self):
        """Counters against the model's totals since the last i_rst_n; the
        pipeline must be drained first."""
        seen = {
            "clip": await self.read(rm.CLIP_COUNT),
            "floor": await self.read(rm.FLOOR_COUNT),
            "lost": await self.read(rm.LOST_VALID_COUNT),
        }
        self.dut._log.info(f"{self.name}: counters {seen}, model {self.counter_totals}")
        assert seen == self.counter_totals, f"counters {seen}, model {self.counter_totals}"
        return seen

    # RESULT
    def check_first_valid(self):
        """No Hilbert output may be valid before a full window of post-reset
        blocks has passed through the ingress and log."""
        earliest = recon.Ingress.LATENCY + recon.Log.LATENCY + SPAN + recon.hilbert_latency(LANES)
        problems = []
        for end, first in zip(self.reset_ends, self.first_valid_after):
            if first is not None and first < end + earliest:
                problems.append((end, first))
        return problems

    def finish(self, minimum=1):
        self.stopped = True
        seconds = time.monotonic() - self.started
        counts = ", ".join(f"{unit} {count}" for unit, count in self.checked.items())
        failures = {unit: len(items) for unit, items in self.mismatches.items()}
        early = self.check_first_valid()
        self.dut._log.info(f"{self.name}: valid blocks compared: {counts}; mismatching "
                           f"cycles: {failures or 'none'}; {seconds:.1f} s wall")
        assert not early, f"Hilbert output valid too soon after a reset: {early}"
        assert min(self.checked.values()) >= minimum, f"too few blocks compared: {counts}"
        assert not self.mismatches, "mismatches: " + "; ".join(
            f"u_{unit} first at cycle {items[0][0]}: {items[0][1]}"
            for unit, items in self.mismatches.items())


def link_codes(rng, symbols, **options):
    config = stimulus.LinkConfig(**options)
    return stimulus.make_link(rng, symbols, config)


def random_settings(rng, link_word):
    """A random but sensible set of shadows for units 1 to 5."""
    loop_shift = int(rng.integers(0, 4)) if LANES <= 28 else int(rng.integers(2, 6))
    return {
        rm.AGC_CTRL: int(rng.integers(0, 4)) | loop_shift << 4,
        rm.AGC_GAIN_SET: int(rng.integers(0x300, 0x500)),
        rm.DARK_LEVEL: int(rng.integers(0, 12)),
        rm.LOG_FLOOR: int(rng.integers(1, 80)),
        rm.CARRIER_CTRL: int(rng.integers(0, 4)) | int(rng.integers(1, 5)) << 4,
        rm.CARRIER_SET: int(rng.integers(80, 130)),
        rm.NCO_FREQ: (link_word + int(rng.integers(-2 ** 24, 2 ** 24))) % (1 << 32),
    }


def base_settings(link_word, gain=0x400):
    carrier_shift = 1 if LANES > 28 else 0
    return {
        rm.AGC_CTRL: 0x02 | 0x80,  # override
        rm.AGC_GAIN_SET: gain,
        rm.CARRIER_CTRL: carrier_shift << 4,
        rm.NCO_FREQ: link_word,
    }


# TESTS
@cocotb.test()
async def test_random_traffic(dut):
    """Link traffic with random gaps and random settings applied mid-stream."""
    rng = np.random.default_rng(SEED)
    env = ReconEnv(dut, "random traffic")
    await env.start()
    await env.reset()
    link = link_codes(rng, 4000 if SHORT else 6000, length_km=20)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes, 0.95, rng)
    await env.apply(base_settings(word))
    for _ in range(3 if SHORT else 8):
        await env.cycles(int(rng.integers(20, 60)))
        await env.apply(random_settings(rng, word))
    await env.cycles(60)
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    env.finish(minimum=20)


@cocotb.test()
async def test_negative_intensity_and_floor(dut):
    """Dark level above the codes, so intensities go to zero and below, and
    floors from 1 to 2047."""
    rng = np.random.default_rng(SEED + 1)
    env = ReconEnv(dut, "negative intensity and floor")
    await env.start()
    await env.reset()
    link = link_codes(rng, 3000, adc_scale=20.0, snr_db=12)
    env.background = env.stream_source(link.codes)
    env.keep_records = True
    await env.apply({rm.AGC_CTRL: 0x82, rm.AGC_GAIN_SET: 0x800, rm.DARK_LEVEL: 18, rm.LOG_FLOOR: 1})
    await env.cycles(40)
    for floor in (0, 64, 2047, 3000, 300):
        await env.apply({rm.LOG_FLOOR: floor, rm.DARK_LEVEL: int(rng.integers(10, 40))})
        await env.cycles(30)
    env.background = env.idle_source()
    await env.drain()
    floors = await env.read(rm.FLOOR_COUNT)
    clips = await env.read(rm.CLIP_COUNT)
    dut._log.info(f"FLOOR_COUNT {floors} (model {env.counter_totals['floor']}), "
                  f"CLIP_COUNT {clips} (model {env.counter_totals['clip']})")
    intensity = np.concatenate([buses[0] for _, buses, _ in env.records["ingress"]])
    cover = {"below zero": int(np.sum(intensity < 0)), "zero": int(np.sum(intensity == 0)),
             "at floor 64": int(np.sum(intensity == 64))}
    dut._log.info(f"intensity cover: {cover}")
    assert all(cover.values()), f"intensity cases not reached: {cover}"
    assert env.counter_totals["floor"] > 0, "stimulus never reached the floor"
    assert floors == env.counter_totals["floor"], "FLOOR_COUNT differs from the model"
    assert clips == env.counter_totals["clip"], "CLIP_COUNT differs from the model"
    env.finish(minimum=20)


def seam_codes(count, gain):
    """Smoothed log steps placed around the block seams, as ADC codes for the
    given gain (4.8), to drive the phase through half a turn at the seam."""
    codes = []
    low, high = -2.6, 1.0
    for block in range(count):
        width = 1.5 + (block % 5) * 0.5
        offset = (block % 7) - 3
        index = np.arange(4 * LANES) - 2 * LANES - offset
        level = low + (high - low) / (1 + np.exp(-index / width))
        if block % 2:
            level = level[::-1]
        intensity = 256 * np.exp(2 * level)
        codes.append(np.clip(np.round(intensity * 256 / gain), 0, 255))
    return np.concatenate(codes).astype(np.int64)


@cocotb.test()
async def test_phase_wrap_at_seam(dut):
    """Log steps at the seam that take the Hilbert phase through half a turn."""
    env = ReconEnv(dut, "phase wrap at the seam")
    await env.start()
    await env.reset()
    gain = 0x800
    env.background = env.stream_source(seam_codes(12 if SHORT else 30, gain))
    crossings = []
    last = {}

    def watch_phase(cycle, entry):
        expected = env.expected["hilbert"] if env.expected else None
        if expected is not None and expected.valid:
            if last.get("cycle") == cycle - 1:
                before, after = int(last["data"][LANES - 1]), int(expected.data[0])
                if abs(before - 2048) < 1024 and abs(after - 2048) < 1024 and \
                        (before < 2048) != (after < 2048):
                    crossings.append(cycle)
            last["cycle"], last["data"] = cycle, expected.data
    env.watchers.append(watch_phase)
    # The seam steps pass through intensities that the reset floor would clamp
    await env.apply({rm.AGC_CTRL: 0x82, rm.AGC_GAIN_SET: gain, rm.LOG_FLOOR: 1})
    await env.cycles(12 * 4 * 2 if SHORT else 30 * 4 * 2)
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    dut._log.info(f"half-turn crossings between lane {LANES - 1} and lane 0: {len(crossings)}")
    assert crossings, "the stimulus did not cross half a turn at the seam"
    env.finish(minimum=10)


@cocotb.test()
async def test_nco_word_change(dut):
    """NCO word changes mid-stream through a shadow write and CMD.APPLY."""
    rng = np.random.default_rng(SEED + 3)
    env = ReconEnv(dut, "NCO word change")
    await env.start()
    await env.reset()
    link = link_codes(rng, 3000)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await env.apply(base_settings(word))
    for change in range(4 if SHORT else 8):
        await env.cycles(int(rng.integers(5, 25)))
        new_word = int(rng.integers(0, 1 << 32)) if change % 2 else word
        await env.write(rm.NCO_FREQ, new_word)
        await env.wait_not_busy()
        await env.write(rm.CMD, rm.CMD_APPLY)

    # carrier override, seen on the monitor
    await env.apply({rm.CARRIER_CTRL: 0x02, rm.CARRIER_SET: 0x3C0})
    await env.cycles(30)
    level = await env.read(rm.CARRIER_EST)
    dut._log.info(f"CARRIER_EST 0x{level:03x} under override")
    assert level == 0x3C0, f"CARRIER_EST 0x{level:03x}, 0x3c0 expected"
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    env.finish(minimum=20)


@cocotb.test()
async def test_hard_reset_under_traffic(dut):
    """i_rst_n pulses in mid-traffic with stale Hilbert history, and an APB
    access in the first cycle after each."""
    rng = np.random.default_rng(SEED + 4)
    env = ReconEnv(dut, "i_rst_n under traffic")
    await env.start()
    await env.reset()
    link = link_codes(rng, 3000)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await env.apply(base_settings(word))
    await env.cycles(40)

    for setup_in_reset, length in ((False, 1), (True, 3), (False, 2)):
        released = Event()

        def watch(cycle, entry, state={"low": False}):
            if not entry["rst_n"]:
                if not state["low"]:
                    edge = get_sim_time("ns") + PERIOD_PS / 1000
                    dut._log.info(f"i_rst_n low from cycle {cycle}, first low edge at {edge:.1f} ns")
                state["low"] = True
            elif state["low"]:
                state["low"] = False
                env.note_reset_end()
                released.set()
        env.watchers.append(watch)
        env.queue.extend([{"valid": 1, "data": np.asarray(link.codes[:LANES]), "rst_n": 0}] * length)
        if setup_in_reset:
            # start the setup phase in the last reset cycle, so the access
            # phase is the first cycle after reset and takes a wait state
            while env.queue:
                await env.cycle_event.wait()
            expected_waits = 1
        else:
            await released.wait()
            expected_waits = 0
        result = await env.write(rm.NCO_FREQ, word, aligned=True)
        env.watchers.remove(watch)
        dut._log.info(f"write after i_rst_n: {result.wait_states} wait states")
        assert result.wait_states == expected_waits, (
            f"APB write starting {'in' if setup_in_reset else 'after'} reset took "
            f"{result.wait_states} wait states, {expected_waits} expected")
        readback = await env.read(rm.NCO_FREQ)
        assert readback == word, f"NCO_FREQ read back 0x{readback:08x}"
        await env.apply(base_settings(word))
        await env.cycles(int(rng.integers(30, 50)))
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    env.finish(minimum=20)


@cocotb.test()
async def test_soft_reset_under_traffic(dut):
    """CTRL.SOFT_RST set and cleared in mid-traffic, an APPLY during the soft
    reset, and an APB access in the first cycle after it ends."""
    rng = np.random.default_rng(SEED + 5)
    env = ReconEnv(dut, "soft reset under traffic")
    await env.start()
    await env.reset()
    link = link_codes(rng, 3000)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes, 0.97, rng)
    await env.apply(base_settings(word))
    await env.cycles(40)
    for hold in (0, 3, 12):
        await env.write(rm.CTRL, 1)
        if hold == 12:
            await env.apply({rm.DARK_LEVEL: 3, rm.NCO_FREQ: word ^ 0x1000})
        await env.cycles(hold)
        await env.write(rm.CTRL, 0)
        env.reset_ends.append(env.edge_cycle_now() + 1)
        env.first_valid_after.append(None)
        # back to back, so the setup phase is the first cycle after the soft reset
        result = await env.write(rm.NCO_FREQ, word ^ 0x5A5A)
        assert result.wait_states == 0, "soft reset must not stall the APB port"
        readback = await env.read(rm.NCO_FREQ)
        assert readback == word ^ 0x5A5A, f"NCO_FREQ read back 0x{readback:08x}"
        status = await env.read(rm.STATUS)
        assert not status & 0x8, "STATUS.SOFT_RST still set"
        await env.apply({rm.NCO_FREQ: word})
        await env.cycles(int(rng.integers(30, 50)))
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    env.finish(minimum=20)


@cocotb.test()
async def test_adc_gaps(dut):
    """Gaps in i_adc_valid of one and more cycles, counted once each."""
    rng = np.random.default_rng(SEED + 6)
    env = ReconEnv(dut, "ADC gaps")
    await env.start()
    await env.reset()
    link = link_codes(rng, 3000)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await env.apply(base_settings(word))
    await env.cycles(30)
    blocks = stimulus.blocks(link.codes, LANES)
    for gap in (1, 2, 1, 2 * SPAN + 3, 1, 7):
        env.queue.extend([{"valid": 0, "data": blocks[0]}] * gap)
        await env.cycles(gap + int(rng.integers(3, 3 * SPAN + 12)))
    env.background = env.idle_source()
    await env.drain()
    gaps = await env.read(rm.LOST_VALID_COUNT)
    dut._log.info(f"LOST_VALID_COUNT {gaps}, model {env.counter_totals['lost']}")
    # six gaps and the end of traffic
    assert env.counter_totals["lost"] == 7, "model counted the gaps wrongly"
    assert gaps == env.counter_totals["lost"]
    env.finish(minimum=20)


@cocotb.test()
async def test_agc_loop(dut):
    """Gain loop with several shifts, freeze, override, clips and the gain
    monitor."""
    rng = np.random.default_rng(SEED + 7)
    env = ReconEnv(dut, "AGC loop")
    await env.start()
    await env.reset()
    link = link_codes(rng, 4000, adc_scale=64.0)
    codes = link.codes.copy()
    rails = rng.random(codes.size) < 0.01
    codes[rails] = rng.choice([0, 255], rails.sum())
    word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(codes)
    shifts = (0, 1, 3) if LANES <= 28 else (3, 5)
    await env.apply({rm.AGC_CTRL: shifts[0] << 4, rm.NCO_FREQ: word})
    await env.cycles(60)
    for shift in shifts[1:]:
        await env.apply({rm.AGC_CTRL: shift << 4})
        await env.cycles(40)

    # freeze holds the gain, which the monitor must show
    await env.apply({rm.AGC_CTRL: 0x01 | shifts[-1] << 4})
    await env.cycles(40)
    frozen = env.model.ingress.gain()
    monitor = await env.read(rm.AGC_GAIN)
    dut._log.info(f"frozen gain 0x{frozen:03x}, AGC_GAIN 0x{monitor:03x}")
    assert monitor == frozen, "AGC_GAIN differs from the model's frozen gain"

    # override, with a gain that saturates part of the samples
    await env.apply({rm.AGC_CTRL: 0x02 | shifts[-1] << 4, rm.AGC_GAIN_SET: 0xF00})
    await env.cycles(40)
    monitor = await env.read(rm.AGC_GAIN)
    assert monitor == 0xF00, f"AGC_GAIN 0x{monitor:03x} under override"
    await env.apply({rm.AGC_CTRL: shifts[-1] << 4})
    await env.cycles(40)
    env.background = env.idle_source()
    await env.drain()
    clips = await env.read(rm.CLIP_COUNT)
    dut._log.info(f"CLIP_COUNT {clips}, model {env.counter_totals['clip']}")
    assert env.counter_totals["clip"] > 0
    assert clips == env.counter_totals["clip"], "CLIP_COUNT differs from the model"
    env.finish(minimum=20)


@cocotb.test()
async def test_field_accuracy(dut):
    """Field and baseband against the floating-point receiver, recorded."""
    rng = np.random.default_rng(SEED + 8)
    env = ReconEnv(dut, "field accuracy")
    await env.start()
    await env.reset()
    symbols = 12000 if SHORT else 5000
    link = link_codes(rng, symbols, cspr_db=10.0, snr_db=20.0, adc_scale=64.0)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    await env.apply(base_settings(word, gain=0x400))
    await env.wait_not_busy()
    env.keep_records = True
    env.background = env.stream_source(link.codes)
    blocks = link.codes.size // LANES
    await env.cycles(blocks - 40)
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    report = field_error_report(env, link)
    text = json.dumps(report, indent=2)
    dut._log.info("field error:\n" + text)
    dut._log.info(f"baseband error against the same 63 taps, NCO at the link offset: "
                  f"{report['baseband_error_vs_same_taps_db']} dB")
    with open(f"field_error_lanes{LANES}.json", "w") as handle:
        handle.write(text + "\n")
    env.finish(minimum=20)
    # same tap count: the fixed-point error must cost less than 0.5 dB
    # against the floating-point receiver's own error at the field
    assert report["penalty_same_taps_db"] < 0.5, "fixed-point field costs 0.5 dB or more"


def field_error_report(env, link):
    latency = env.model.latencies
    to_field = latency["log"] + latency["hilbert"] + latency["field"]
    intensity = {cycle: buses[0] for cycle, buses, _ in env.records["ingress"]}
    first_block_cycle = min(intensity)
    total_blocks = link.codes.size // LANES
    field_cycles, intensity_blocks, field_blocks = [], [], []
    for cycle, buses, _ in env.records["field"]:
        source = cycle - to_field
        if source in intensity and source - first_block_cycle < total_blocks:
            field_cycles.append(cycle)
            intensity_blocks.append(intensity[source])
            field_blocks.append(buses[0] + 1j * buses[1])
    first_sample = (field_cycles[0] - to_field - first_block_cycle) * LANES
    samples = np.concatenate(intensity_blocks) / 256.0
    field_fixed = np.concatenate(field_blocks) / 128.0
    position = {cycle: index * LANES for index, cycle in enumerate(field_cycles)}

    # floating-point fields from the same intensities
    floor = 1 / 256
    fir_hw = np.zeros(63)
    for offset, constant in zip(recon.HILBERT_OFFSETS, recon.HILBERT_CONSTANTS):
        fir_hw[31 + offset] = constant * 2 * np.pi / 4096
        fir_hw[31 - offset] = -constant * 2 * np.pi / 4096
    # the floating-point receiver takes the same ADC codes with the same
    # gain (0x400) over the whole record, so no record edge is near
    record = link.codes[:total_blocks * LANES] * 4.0 / 256.0
    span = slice(first_sample, first_sample + samples.size)
    ideal = float_rx.field_from_intensity(record, floor)[span]
    same_taps = float_rx.field_from_intensity(record, floor, fir=fir_hw)[span]
    margin = 64
    keep = slice(margin, samples.size - margin)
    error_ideal = float_rx.error_db(field_fixed[keep], ideal[keep])
    error_same = float_rx.error_db(field_fixed[keep], same_taps[keep])

    # the floating-point receiver's own error against the transmitted field
    truth = link.field[first_sample:first_sample + samples.size]
    scale = np.vdot(truth[keep], ideal[keep]) / np.vdot(truth[keep], truth[keep])
    own_ideal = float_rx.error_db(ideal[keep], scale * truth[keep])
    own_same = float_rx.error_db(same_taps[keep], scale * truth[keep])

    def penalty(fixed_db, own_db):
        return float(10 * np.log10(1 + 10 ** ((fixed_db - own_db) / 10)))

    # baseband: same carrier level and NCO phase as the model used
    carrier = {cycle: extra["level"] for cycle, _, extra in env.records["carrier"]}
    fixed_baseband, float_baseband = [], []
    lane = np.arange(LANES)
    for cycle, buses, extra in env.records["nco"]:
        field_cycle = cycle - latency["nco"] - latency["carrier"]
        level_cycle = cycle - latency["nco"]
        if field_cycle not in position or level_cycle not in carrier:
            continue
        begin = position[field_cycle]
        if begin < margin or begin + LANES > samples.size - margin:
            continue
        turns = ((extra["theta"] + lane * extra["freq"]) % (1 << 32)) / 2 ** 32
        stripped = same_taps[begin:begin + LANES] - carrier[level_cycle] / 128.0
        float_baseband.append(stripped * np.exp(-2j * np.pi * turns))
        fixed_baseband.append((buses[0] + 1j * buses[1]) / 128.0)
    baseband_error = None
    if fixed_baseband:
        baseband_error = float_rx.error_db(np.concatenate(fixed_baseband),
                                           np.concatenate(float_baseband))
    return {
        "lanes": LANES,
        "samples": int(samples.size),
        "cspr_db": link.config.cspr_db,
        "snr_db": link.config.snr_db,
        "field_error_vs_scipy_hilbert_db": round(float(error_ideal), 2),
        "field_error_vs_same_63_taps_db": round(float(error_same), 2),
        "float_own_error_scipy_db": round(float(own_ideal), 2),
        "float_own_error_63_taps_db": round(float(own_same), 2),
        "penalty_vs_scipy_hilbert_db": round(penalty(error_ideal, own_ideal), 3),
        "penalty_same_taps_db": round(penalty(error_same, own_same), 3),
        "baseband_error_vs_same_taps_db": None if baseband_error is None else round(float(baseband_error), 2),
        "carrier_level_final": int(list(carrier.values())[-1]) if carrier else None,
    }
