import os
import time
from dataclasses import dataclass

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge
from cocotb.utils import get_sim_time

from apb import ApbMaster
from model import cdc as cdc_model
from model import equalizer as eq
from model import recon
from model import regs as rm
from model.fixed import pack_lanes, to_signed, unpack_lanes
from model.recon import Cycle, ReconConfig
from model.regs import RegsInputs, RegsModel

LANES = int(os.environ.get("BQK_LANES", "14"))
LOW_CSPR = int(os.environ.get("BQK_LOW_CSPR", "0"))
CDC = int(os.environ.get("BQK_CDC", "0"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SHORT = LANES > 28  # the 140-lane suite runs fewer cycles
PERIOD_PS = 2500
D_LMS = 17  # loop delay of the LMS design notes

# COMPENSATOR OF A CDC BUILD
CDC_N = cdc_model.cdc_n(LANES) if CDC else 0
CDC_LATENCY = cdc_model.latency(LANES) if CDC else 0
CDC_UNIT = "gen_cdc.u_cdc"
UNIT_WORD = cdc_model.coefficient_word(cdc_model.COEF_ONE, 0)  # reset value of every bin
NO_CDC = ("the build has no compensator (CDC = 0), where test_write_readback checks that its"
          " registers are unmapped")

# TAG LATENCIES OF THE BUILD, CYCLES AFTER o_apply OF THE REGISTERS
RLANES = 2 * LANES if LOW_CSPR else LANES
TAG_UNITS = ("ingress", "log", "hilbert", "field", "carrier", "nco")


def tag_cycles():
    """Cycle of the tag at the output of every reconstruction unit."""
    cycles = {}
    total = 0
    for unit, latency in recon.Recon(LANES, LOW_CSPR).latencies.items():
        total += latency
        cycles[unit] = total
    return cycles


UNIT_TAGS = tag_cycles()
TAG_AT = {unit: UNIT_TAGS[unit] for unit in TAG_UNITS}
if CDC:
    TAG_AT["cdc"] = max(UNIT_TAGS.values()) + CDC_LATENCY
# The demapper is the last unit that carries the tag, after the FFE and the
# phase tracker. In the low-CSPR build the decimator sits ahead of the
# compensator or the FFE.
T_TAG = (max(UNIT_TAGS.values()) + CDC_LATENCY + eq.FFE_LATENCY + eq.CPR_LATENCY
         + eq.DEMAP_LATENCY)

# UNIT INPUTS OF THE REGISTERS: model field, port
REGS_INPUTS = [
    ("apply_done", "i_apply_done"),
    ("active_bank", "i_active_bank"),
    ("snap_done", "i_snap_done"),
    ("snap_data", "i_snap_data"),
    ("clip_count", "i_clip_count"),
    ("floor_count", "i_floor_count"),
    ("lost_valid", "i_lost_valid"),
    ("drop", "i_drop"),
    ("slip", "i_slip"),
    ("mode_change", "i_mode_change"),
    ("tap_sat", "i_tap_sat"),
    ("agc_gain", "i_agc_gain"),
    ("carrier_level", "i_carrier_level"),
    ("mse", "i_mse"),
    ("snr_db", "i_snr_db"),
    ("cpr_phase", "i_cpr_phase"),
    ("dd_mode", "i_dd_mode"),
    ("mode_hold", "i_mode_hold"),
    ("cm_stage", "i_cm_stage"),
    ("lms_z2", "i_lms_z2"),
    ("lms_z4", "i_lms_z4"),
]
# outputs compared in every cycle: model field, handle path
ALWAYS_COMPARED = [
    ("prdata", "o_prdata"),
    ("pready", "o_pready"),
    ("pslverr", "o_pslverr"),
    ("irq", "o_irq"),
    ("apply", "u_regs.o_apply"),
    ("soft_rst", "u_regs.o_soft_rst"),
    ("cfg", "u_regs.o_cfg"),
    ("tap_wr", "u_regs.o_tap_wr"),
    ("snap_req", "u_regs.o_snap_req"),
    ("snap_index", "u_regs.o_snap_index"),
]
TAP_COMPARED = [
    ("tap_bank", "u_regs.o_tap_bank"),
    ("tap_index", "u_regs.o_tap_index"),
    ("tap_wdata", "u_regs.o_tap_wdata"),
]


def handle_at(dut, path):
    handle = dut
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


def recon_config(shadows):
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


@dataclass
class Access:
    cycle: int
    write: bool
    address: int
    data: int
    strobe: int
    rdata: int
    error: int


class RegsEnv:
    """Runs bqk_top one cycle at a time. The register model follows the unit
    inputs of u_regs and is compared with the APB port, o_irq and the unit
    outputs of u_regs in every cycle after the first reset. In a CDC build
    the bank in use and the saturation flag come from the compensator's
    outputs, and CDC_DATA reads are answered from the bench's own copy of
    both coefficient banks, which the model's coefficient writes load."""

    def __init__(self, dut, name, rng):
        self.dut = dut
        self.name = name
        self.rng = rng
        self.apb = ApbMaster(dut)
        self.model = RegsModel(LANES, LOW_CSPR, D_LMS, cdc=CDC, cdc_n=CDC_N)
        self.regs = dut.u_regs
        self.compared_handles = [(key, handle_at(dut, path), path)
                                 for key, path in ALWAYS_COMPARED]
        self.tap_handles = [(key, handle_at(dut, path), path) for key, path in TAP_COMPARED]
        self.input_handles = [(key, getattr(self.regs, port)) for key, port in REGS_INPUTS]
        self.tag_handles = {unit: getattr(dut, "u_" + unit).o_apply for unit in TAG_UNITS}
        self.cdc_unit = handle_at(dut, CDC_UNIT) if CDC else None
        if CDC:
            self.tag_handles["cdc"] = self.cdc_unit.o_apply
        self.cdc_banks = []
        self.reset_cdc_banks()
        self.cycle = 0
        self.rst_n = 0
        self.adc = self.idle_source()
        self.adc_queue = []
        self.mismatches = []
        self.compared = 0
        self.accesses = []
        self.events = {}
        self.event_cycles = {}
        self.tags = {unit: [] for unit in self.tag_handles}
        self.apply_pulses = []
        self.apply_done = []
        self.history = []  # (cycle, rst_n, soft_rst, adc_valid, codes)
        self.irq_seen = []
        self.driven_rst_n = 0
        self.origin = 0
        self.watchers = []
        self.recon_model = None
        self.recon_expected = None
        self.recon_checked = {}
        self.started = time.monotonic()
        self.running = True

    def reset_cdc_banks(self):
        self.cdc_banks = [[UNIT_WORD] * CDC_N for _ in range(2)]

    def cdc_inputs(self, inputs):
        unit = self.cdc_unit
        bank = self.sample(unit.o_active_bank)
        valid = self.sample(unit.o_valid)
        saturated = self.sample(unit.o_sat) if valid else 0
        if self.model.known and None in (bank, valid, saturated):
            self.mismatch(f"{CDC_UNIT} o_active_bank {bank}, o_valid {valid}, o_sat {saturated} unknown")
        inputs.cdc_bank = bank or 0
        inputs.cdc_sat = int(bool(valid and saturated))
        index = self.model.plain[rm.CDC_INDEX]
        inputs.cdc_rdata = self.cdc_banks[index >> 8 & 1][index & (CDC_N - 1)]

    # SOURCES
    @staticmethod
    def idle_source():
        while True:
            yield 0, None

    def random_source(self, valid_probability=1.0, rail_probability=0.02, low=2, high=253):
        while True:
            valid = int(self.rng.random() < valid_probability)
            codes = self.rng.integers(low, high + 1, size=LANES)
            rails = self.rng.random(LANES) < rail_probability
            codes = np.where(rails, self.rng.choice([0, 255], size=LANES), codes)
            yield valid, codes

    def pattern_source(self, pattern, **options):
        """Valid bits repeating ``pattern``, random codes."""
        codes = self.random_source(1.0, **options)
        index = 0
        while True:
            _, block = next(codes)
            yield pattern[index % len(pattern)], block
            index += 1

    # CLOCK LOOP
    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_adc_valid.value = 0
        self.dut.i_adc_data.value = 0
        self.dut.i_tready.value = 1
        await RisingEdge(self.dut.i_clk)
        self.origin = get_sim_time("ps")
        cocotb.start_soon(self.clock_loop())

    def cycle_now(self):
        """Cycle number, counted from the edge that starts each cycle."""
        return int(round(get_sim_time("ps") - self.origin)) // PERIOD_PS

    def sample(self, handle):
        value = handle.value
        if not value.is_resolvable:
            return None
        return int(value)

    async def clock_loop(self):
        dut = self.dut
        while self.running:
            # Drive after every coroutine woken by the edge has run, so that a
            # test that sets rst_n or the source just after an edge acts on
            # the cycle that the edge starts.
            await ReadWrite()
            if self.adc_queue:
                valid, codes = self.adc_queue.pop(0)
            else:
                valid, codes = next(self.adc)
            if codes is None:
                codes = np.zeros(LANES, dtype=np.int64)
            self.driven_rst_n = self.rst_n
            dut.i_rst_n.value = self.rst_n
            dut.i_adc_valid.value = valid
            dut.i_adc_data.value = pack_lanes(codes, 8)
            await ReadOnly()
            self.cycle = self.cycle_now()
            for watcher in list(self.watchers):
                watcher(self.cycle)
            self.observe(valid, codes)
            await RisingEdge(dut.i_clk)

    def observe(self, valid, codes):
        dut = self.dut
        cycle = self.cycle
        inputs = RegsInputs(rst_n=self.driven_rst_n)
        for key in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            setattr(inputs, key, self.sample(getattr(dut, "i_" + key)) or 0)
        for key, handle in self.input_handles:
            seen = self.sample(handle)
            if seen is None:
                if self.model.known:
                    self.mismatch(f"u_regs input {key} has unknown bits")
                seen = 0
            setattr(inputs, key, seen)
        if CDC:
            self.cdc_inputs(inputs)
        expected = self.model.outputs(inputs)
        if expected.cdc_write is not None:
            bank, index, word = expected.cdc_write
            self.cdc_banks[bank][index] = word
        if CDC and not self.driven_rst_n:
            self.reset_cdc_banks()
        if self.model.known:
            self.compare(expected)
        if expected.access:
            self.accesses.append(Access(cycle, bool(inputs.pwrite), inputs.paddr & 0xFFC,
                                        inputs.pwdata, inputs.pstrb, expected.prdata,
                                        expected.pslverr))
        for unit, handle in self.tag_handles.items():
            if self.sample(handle):
                self.tags[unit].append(cycle)
        if expected.apply and self.model.known:
            self.apply_pulses.append(cycle)
        if inputs.apply_done:
            self.apply_done.append(cycle)
        self.irq_seen.append((cycle, self.sample(dut.o_irq)))
        self.history.append((cycle, self.driven_rst_n, expected.soft_rst, valid, codes))
        if len(self.history) > 400:
            self.history.pop(0)
        if self.recon_model is not None:
            self.recon_step(cycle, valid, codes, expected)
        for event in self.model.step(inputs):
            self.events[event] = self.events.get(event, 0) + 1
            self.event_cycles.setdefault(event, []).append(cycle)

    def mismatch(self, text):
        self.mismatches.append((self.cycle, text))
        if len(self.mismatches) <= 10:
            self.dut._log.error(f"{self.name}: cycle {self.cycle}: {text}")

    def compare(self, expected):
        self.compared += 1
        for key, handle, path in self.compared_handles:
            seen = self.sample(handle)
            want = getattr(expected, key)
            if seen != want:
                if key == "cfg" and seen is not None:
                    fields_seen = rm.unpack_cfg(seen)
                    fields_want = rm.unpack_cfg(want)
                    wrong = {name: (fields_seen[name], fields_want[name])
                             for name in fields_want if fields_seen[name] != fields_want[name]}
                    self.mismatch(f"{path} fields (seen, expected): {wrong}")
                else:
                    shown = "unknown" if seen is None else f"0x{seen:x}"
                    self.mismatch(f"{path} {shown} expected 0x{want:x}")
        if expected.tap_wr:
            for key, handle, path in self.tap_handles:
                seen = self.sample(handle)
                want = getattr(expected, key)
                if seen != want:
                    self.mismatch(f"{path} {seen} expected 0x{want:x}")

    # RECONSTRUCTION MODEL AT THE UNIT BOUNDARIES
    def start_recon(self, compare=True):
        """Run the reconstruction model of the build from the next reset,
        comparing the unit outputs with it only if ``compare`` is set."""
        self.recon_model = recon.Recon(LANES, LOW_CSPR)
        self.recon_expected = None
        self.recon_armed = False
        self.recon_compared = compare
        self.floor_hits = {}  # i_floor_count of the model, by cycle
        self.recon_checked = {"ingress": 0, "log": 0, "nco": 0}
        self.recon_records = []

    def recon_step(self, cycle, valid, codes, expected):
        if self.recon_expected is not None and self.recon_armed:
            self.floor_hits[cycle] = self.recon_expected["log"].extra.get("floor_count", 0)
            if self.recon_compared:
                self.recon_compare(cycle)
        if not self.driven_rst_n:
            self.recon_armed = True
        inputs = Cycle(rst_n=self.driven_rst_n, soft_rst=expected.soft_rst, adc_valid=valid,
                       adc_data=np.asarray(codes, dtype=np.int64), apply=expected.apply,
                       pending=recon_config(self.model.pending))
        self.recon_expected = self.recon_model.step(inputs)

    def recon_compare(self, cycle):
        buses = {"ingress": [("o_int", 12, True)], "log": [("o_log", 12, True)],
                 "nco": [("o_i", 10, True), ("o_q", 10, True)]}
        record = {"cycle": cycle}
        for unit, ports in buses.items():
            want = self.recon_expected[unit]
            probe = getattr(self.dut, "u_" + unit)
            for name, want_bit in (("o_valid", want.valid), ("o_apply", want.apply)):
                seen = self.sample(getattr(probe, name))
                if seen != want_bit:
                    self.mismatch(f"u_{unit}.{name} {seen} expected {want_bit} (model)")
            record[unit] = (want.valid, want.apply)
            if not want.valid:
                continue
            data = want.data if unit != "nco" else list(want.data)
            wanted = [data] if unit != "nco" else data
            seen_buses = []
            for (name, width, signed), lanes in zip(ports, wanted):
                raw = self.sample(getattr(probe, name))
                if raw is None:
                    self.mismatch(f"u_{unit}.{name} has unknown bits")
                    continue
                seen = unpack_lanes(raw, LANES if unit == "ingress" else RLANES, width, signed)
                seen_buses.append(seen)
                wrong = np.nonzero(seen != np.asarray(lanes))[0]
                if wrong.size:
                    lane = int(wrong[0])
                    self.mismatch(f"u_{unit}.{name} differs in {wrong.size} lanes, lane {lane}: "
                                  f"seen {int(seen[lane])} expected {int(lanes[lane])}")
            record[unit + "_data"] = [np.array(bus) for bus in wanted]
            self.recon_checked[unit] += 1
        self.recon_records.append(record)

    # TIME
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def reset(self, cycles=3):
        self.rst_n = 0
        await self.cycles(cycles)
        self.rst_n = 1

    # REGISTER ACCESS
    async def write(self, address, data, strobe=0xF, aligned=False):
        return await self.apb.write(address, data, strobe, check=False, aligned=aligned)

    async def at_cycle(self, cycle):
        """Return just after the edge that starts ``cycle``."""
        while self.cycle_now() < cycle:
            await RisingEdge(self.dut.i_clk)

    async def read(self, address):
        result = await self.apb.transfer(False, address)
        return result

    async def read_value(self, address):
        result = await self.read(address)
        assert not result.error, f"read of 0x{address:03x} got PSLVERR"
        return result.data

    async def wait_not_busy(self, limit=200):
        for _ in range(limit):
            if not await self.read_value(rm.STATUS) & rm.STATUS_APPLY_BUSY:
                return
        raise AssertionError("STATUS.APPLY_BUSY stayed set")

    def last_access(self):
        return self.accesses[-1]

    def finish(self):
        self.running = False
        seconds = time.monotonic() - self.started
        self.dut._log.info(f"{self.name}: {self.compared} cycles compared, "
                           f"{len(self.accesses)} accesses, events {self.events}, "
                           f"{seconds:.1f} s wall")
        assert self.compared > 0, "nothing compared"
        assert not self.mismatches, (
            f"{len(self.mismatches)} mismatches, first at cycle {self.mismatches[0][0]}: "
            f"{self.mismatches[0][1]}")


async def started_env(dut, name, seed_offset):
    env = RegsEnv(dut, name, np.random.default_rng(SEED + seed_offset))
    await env.start()
    await env.reset()
    return env


# TESTS
@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, and a transfer whose access
    phase falls in the first cycle after reset takes one wait state."""
    env = RegsEnv(dut, "reset values", np.random.default_rng(SEED))
    await env.start()
    env.rst_n = 0
    await env.cycles(2)
    # setup phase in the last reset cycle, access phase in the first after it
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    dut.i_paddr.value = rm.ID
    await RisingEdge(dut.i_clk)
    env.rst_n = 1
    dut.i_penable.value = 1
    await ReadOnly()
    pready = [env.sample(dut.o_pready)]
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    pready.append(env.sample(dut.o_pready))
    first_data = env.sample(dut.o_prdata)
    await RisingEdge(dut.i_clk)
    env.apb.idle()
    assert pready == [0, 1], f"o_pready in the two cycles after reset: {pready}"
    assert first_data == rm.ID_VALUE, f"ID read {first_data}"

    expected = dict(rm.RESET_READS)
    expected[rm.BUILD] = LANES | LOW_CSPR << 16 | (rm.BUILD_CDC if CDC else 0)
    if CDC:
        # CDC_INDEX is read ahead of CDC_DATA, whose read then steps it
        expected.update({address: value for address, (value, _) in rm.CDC_SHADOWS.items()})
        expected.update({rm.CDC_INDEX: 0, rm.CDC_DATA: UNIT_WORD})
    expected.update({rm.AGC_GAIN: 0x100, rm.CARRIER_EST: 0, rm.MSE: 0xFFFF,
                     rm.SNR_DB: 0, rm.CPR_PHASE: 0, rm.LMS_Z2: 0, rm.LMS_Z4: 0,
                     rm.SNAP_DATA: 0})
    wrong = {}
    for address, value in sorted(expected.items()):
        result = await env.read(address)
        if result.error or result.data != value:
            wrong[f"0x{address:03x}"] = (hex(result.data), result.error, hex(value))
    assert not wrong, f"reset values (seen, error, expected): {wrong}"
    env.finish()


@cocotb.test()
async def test_write_readback(dut):
    """All ones, all zeros and random words with every strobe pattern into
    every writable register, and errors on read-only and unmapped
    addresses. A CDC build adds CDC_CTRL, CDC_INDEX and CDC_DATA of both
    banks, and bit 7 of IRQ_ENABLE."""
    env = await started_env(dut, "write readback", 1)
    rng = env.rng
    writable = dict(env.model.shadow_map)
    writable.update(env.model.plain_map)
    registers = sorted(address for address in writable if address != rm.CTRL)
    for address in registers:
        for data in (0xFFFFFFFF, 0x00000000, int(rng.integers(0, 1 << 32))):
            result = await env.write(address, data)
            assert not result.error and result.data == 0
            await env.read(address)
    strobes = list(range(16)) if not SHORT else [0, 1, 2, 4, 8, 5, 0xA, 0xF]
    for address in registers:
        for strobe in strobes:
            await env.write(address, int(rng.integers(0, 1 << 32)), strobe)
            await env.read(address)

    # coefficients, bank 0 in use since the reset
    if CDC:
        for bank in (0, 1):
            for index in (0, 1, CDC_N // 2, CDC_N - 1):
                for data, strobe in ((0xFFFFFFFF, 0xF), (0, 0xF),
                                     (int(rng.integers(0, 1 << 32)), int(rng.integers(0, 16)))):
                    await env.write(rm.CDC_INDEX, bank << 8 | index)
                    result = await env.write(rm.CDC_DATA, data, strobe)
                    assert result.error == (bank == 0) and result.data == 0, (
                        f"CDC_DATA write to bank {bank} bin {index}: error {result.error}")
                    await env.write(rm.CDC_INDEX, bank << 8 | index)
                    await env.read(rm.CDC_DATA)
        await env.write(rm.CDC_INDEX, 1 << 8 | 9)
        for strobe in strobes:
            await env.write(rm.CDC_DATA, int(rng.integers(0, 1 << 32)), strobe)
        await env.write(rm.CDC_INDEX, 1 << 8 | 9)
        for _ in strobes:
            await env.read(rm.CDC_DATA)
        assert env.events.get("cdc_write", 0) >= 12 + len(strobes)
    # CTRL sets and clears the soft reset
    await env.write(rm.CTRL, 0xFFFFFFFF)
    await env.read(rm.CTRL)
    await env.read(rm.STATUS)
    await env.write(rm.CTRL, 0xFFFFFFFE, 0xE)
    await env.read(rm.CTRL)
    await env.write(rm.CTRL, 0)
    await env.read(rm.STATUS)

    for address in sorted(rm.READ_ONLY):
        result = await env.write(address, 0xFFFFFFFF)
        assert result.error and result.data == 0, f"write to RO 0x{address:03x}"
        await env.read(address)
    for address in sorted(rm.WRITE_ONLY):
        result = await env.read(address)
        assert not result.error and result.data == 0

    unmapped = [address for address in range(0, 0x1000, 4) if address not in env.model.mapped]
    assert CDC or not {rm.CDC_CTRL, rm.CDC_INDEX, rm.CDC_DATA} & env.model.mapped
    if SHORT:
        # the compensator's addresses of a CDC = 0 build stay in the sample
        sample = set(rng.choice(unmapped, size=48, replace=False).tolist())
        unmapped = sorted(sample | ({rm.CDC_CTRL, rm.CDC_INDEX, rm.CDC_DATA} - env.model.mapped))
    for address in unmapped:
        result = await env.read(address)
        assert result.error and result.data == 0, f"read of unmapped 0x{address:03x}"
        result = await env.write(address, 0xFFFFFFFF)
        assert result.error and result.data == 0, f"write to unmapped 0x{address:03x}"
    # bits 1:0 of the address are ignored
    for address in (rm.DARK_LEVEL + 1, rm.NCO_FREQ + 2, rm.ID + 3):
        await env.write(address, 0x5A)
        await env.read(address)
    for address in sorted(env.model.mapped):
        await env.read(address)
    env.finish()


@cocotb.test()
async def test_clamps(dut):
    """LOOP_SHIFT of the AGC and carrier, KP_SHIFT and KI_SHIFT of the phase
    tracker, STEP_K, GUARD_CTRL THRESH and HOLDOFF and LOG_FLOOR clamps, with
    whole words and single bytes."""
    env = await started_env(dut, "clamps", 2)
    cases = [
        (rm.AGC_CTRL, 0x00, 0xF), (rm.AGC_CTRL, 0x13, 0xF), (rm.AGC_CTRL, 0x22, 0xF),
        (rm.AGC_CTRL, 0x31, 0xF), (rm.AGC_CTRL, 0xF3, 0xF), (rm.AGC_CTRL, 0x01, 0x1),
        (rm.AGC_CTRL, 0x00, 0xE),
        (rm.CARRIER_CTRL, 0x00, 0xF), (rm.CARRIER_CTRL, 0x12, 0xF),
        (rm.CARRIER_CTRL, 0x21, 0xF), (rm.CARRIER_CTRL, 0xF0, 0xF),
        (rm.CARRIER_CTRL, 0x03, 0x1), (rm.CARRIER_CTRL, 0x10, 0xE),
        (rm.CPR_CTRL, 0x0000, 0xF), (rm.CPR_CTRL, 0x0A02, 0xF), (rm.CPR_CTRL, 0x0504, 0xF),
        (rm.CPR_CTRL, 0x0906, 0xF), (rm.CPR_CTRL, 0x1F0F, 0xF), (rm.CPR_CTRL, 0x0A04, 0xF),
        (rm.CPR_CTRL, 0x000C, 0x1), (rm.CPR_CTRL, 0x0300, 0x2), (rm.CPR_CTRL, 0x0003, 0x1),
        (rm.CPR_CTRL, 0x0000, 0x0), (rm.CPR_CTRL, 0x0804, 0xF), (rm.CPR_CTRL, 0x0B07, 0xF),
        (rm.LMS_CTRL, 0, 0xF), (rm.LMS_CTRL, 5, 0xF), (rm.LMS_CTRL, 6, 0xF),
        (rm.LMS_CTRL, 16, 0xF), (rm.LMS_CTRL, 17, 0xF), (rm.LMS_CTRL, 31, 0xF),
        (rm.LMS_CTRL, 0x1F1F00, 0xE), (rm.LMS_CTRL, 0x3, 0x1),
        (rm.GUARD_CTRL, 0, 0xF), (rm.GUARD_CTRL, 47, 0xF), (rm.GUARD_CTRL, 48, 0xF),
        (rm.GUARD_CTRL, 0x1000FF, 0xF), (rm.GUARD_CTRL, (D_LMS - 1) << 16 | 60, 0xF),
        (rm.GUARD_CTRL, D_LMS << 16 | 60, 0xF), (rm.GUARD_CTRL, 0x000010, 0x4),
        (rm.GUARD_CTRL, 0x000010, 0x1), (rm.GUARD_CTRL, 0xFF0000, 0x4),
        (rm.LOG_FLOOR, 0, 0xF), (rm.LOG_FLOOR, 1, 0xF), (rm.LOG_FLOOR, 2047, 0xF),
        (rm.LOG_FLOOR, 2048, 0xF), (rm.LOG_FLOOR, 0xFFF, 0xF), (rm.LOG_FLOOR, 0x0800, 0x2),
        (rm.LOG_FLOOR, 0x0000, 0x1), (rm.LOG_FLOOR, 0x0000, 0x2), (rm.LOG_FLOOR, 0x0000, 0xC),
    ]
    wrong = []
    for address, data, strobe in cases:
        await env.write(address, data, strobe)
        result = await env.read(address)
        want = env.model.shadows[address]
        if result.data != want:
            wrong.append((hex(address), hex(data), strobe, hex(result.data), hex(want)))
    # the pending set takes the clamped values
    await env.write(rm.CMD, rm.CMD_APPLY)
    await env.cycles(4)
    assert not wrong, f"clamps (address, data, strobe, seen, expected): {wrong}"
    assert env.events.get("clamp", 0) >= 22
    env.finish()


@cocotb.test()
async def test_apply_busy(dut):
    """APPLY sets APPLY_BUSY for T_TAG + 1 cycles with the tag at every unit
    boundary on time. APPLY while busy, also in the cycle of i_apply_done, is
    ignored and flagged, and shadow writes while busy leave the pending set
    alone."""
    env = await started_env(dut, "apply busy", 3)
    env.adc = env.random_source(0.9)
    await env.write(rm.IRQ_ENABLE, 1 << rm.IRQ_APPLY_IGNORED)
    await env.write(rm.NCO_FREQ, 0x12345678)
    await env.write(rm.DARK_LEVEL, 3)
    await env.write(rm.CMD, rm.CMD_APPLY)
    apply_cycle = env.last_access().cycle
    await env.write(rm.NCO_FREQ, 0x0BADF00D)
    await env.write(rm.CMD, rm.CMD_APPLY)
    status = await env.read_value(rm.IRQ_STATUS)
    assert status & 1 << rm.IRQ_APPLY_IGNORED, "APPLY while busy did not set APPLY_IGNORED"
    await env.wait_not_busy()
    await env.cycles(4)
    pulse = apply_cycle + 1
    assert env.apply_pulses == [pulse], f"o_apply in cycles {env.apply_pulses}, expected {pulse}"
    for unit, offset in TAG_AT.items():
        assert env.tags[unit] == [pulse + offset], (
            f"u_{unit}.o_apply in cycles {env.tags[unit]}, expected {pulse + offset}")
    assert env.apply_done == [pulse + T_TAG], (
        f"i_apply_done in cycles {env.apply_done}, expected {pulse + T_TAG}")
    busy_cycles = env.event_cycles["apply_done"][-1] - apply_cycle
    dut._log.info(f"APPLY_BUSY high for {busy_cycles} cycles, T_TAG {T_TAG}")
    assert busy_cycles == T_TAG + 1
    assert env.model.pending[rm.NCO_FREQ] == 0x12345678
    assert any(irq for _, irq in env.irq_seen[-40:]), "o_irq never rose"

    # an APPLY in the cycle that i_apply_done is high
    await env.write(rm.IRQ_STATUS, 0x7F)
    await env.write(rm.CMD, rm.CMD_APPLY)
    target = env.last_access().cycle + 1 + T_TAG
    await env.at_cycle(target - 1)
    await env.write(rm.CMD, rm.CMD_APPLY, aligned=True)
    second = env.last_access().cycle
    await env.cycles(T_TAG + 8)
    assert second == target and env.apply_done[-1] == target, (
        f"APPLY at {second}, i_apply_done at {env.apply_done[-1]}, aimed at {target}")
    assert env.events.get("apply_ignored", 0) == 2
    assert len(env.apply_pulses) == 2
    env.finish()


@cocotb.test()
async def test_apply_atomic(dut):
    """DARK_LEVEL, LOG_FLOOR and NCO_FREQ change in one APPLY, and every unit
    uses the new value exactly from the tagged block."""
    env = RegsEnv(dut, "apply atomic", np.random.default_rng(SEED + 4))
    await env.start()
    env.start_recon()
    await env.reset()
    rng = env.rng
    # unit gain first, so that the dark level shows directly on o_int
    await env.write(rm.AGC_CTRL, 0x82)
    await env.write(rm.AGC_GAIN_SET, 0x100)
    await env.write(rm.CMD, rm.CMD_APPLY)
    await env.wait_not_busy()
    env.adc = env.random_source(1.0, rail_probability=0.0, low=0, high=120)
    await env.cycles(40)
    old_dark, new_dark = 0, 9
    await env.write(rm.DARK_LEVEL, new_dark)
    await env.write(rm.LOG_FLOOR, 40)
    await env.write(rm.NCO_FREQ, int(rng.integers(1 << 28, 1 << 31)))
    await env.write(rm.CMD, rm.CMD_APPLY)
    pulse = env.last_access().cycle + 1
    await env.cycles(T_TAG + 20)
    checked = dict(env.recon_checked)
    records = {record["cycle"]: record for record in env.recon_records}
    env.recon_model = None

    for unit in ("ingress", "log", "nco"):
        tag_cycle = pulse + TAG_AT[unit]
        assert env.tags[unit][-1] == tag_cycle, f"u_{unit} tags at {env.tags[unit]}"
        for cycle in (tag_cycle - 1, tag_cycle):
            assert records[cycle][unit][0] == 1, f"u_{unit} block at cycle {cycle} not valid"

    # o_int is the code less the dark level at unit gain
    codes = {cycle: block for cycle, _, _, _, block in env.history}
    for cycle, dark in ((pulse + TAG_AT["ingress"] - 1, old_dark),
                        (pulse + TAG_AT["ingress"], new_dark)):
        want = np.asarray(codes[cycle - 4], dtype=np.int64) - dark
        seen = records[cycle]["ingress_data"][0]
        assert np.array_equal(seen, want), f"o_int at cycle {cycle} is not code - {dark}"
    dut._log.info(f"blocks compared with the reconstruction model: {checked}")
    assert min(checked.values()) >= 10
    env.finish()


@cocotb.test()
async def test_soft_reset(dut):
    """Soft reset alone under ADC and APB traffic: registers kept, the APB
    port unaffected, an APPLY during it completes, and ADC blocks are taken
    again from the first cycle after it ends."""
    env = await started_env(dut, "soft reset", 5)
    rng = env.rng
    ingress_valid = {}
    env.watchers.append(lambda cycle: ingress_valid.__setitem__(
        cycle, env.sample(dut.u_ingress.o_valid)))
    env.adc = env.random_source(1.0)
    await env.write(rm.IRQ_ENABLE, 0x7F)
    await env.write(rm.DARK_LEVEL, 5)
    await env.write(rm.CARRIER_SET, 0x155)
    if CDC:
        await env.write(rm.CDC_CTRL, 1)
        await env.write(rm.CDC_INDEX, 1 << 8 | 7)
    await env.cycles(30)
    await env.write(rm.CTRL, 1)
    set_cycle = env.last_access().cycle
    for _ in range(6):
        address = int(rng.choice([rm.DARK_LEVEL, rm.STATUS, rm.CLIP_COUNT, rm.IRQ_STATUS]))
        await env.read(address)
    await env.write(rm.NCO_FREQ, 0x01000000)
    await env.write(rm.CMD, rm.CMD_APPLY)
    apply_cycle = env.last_access().cycle
    await env.cycles(T_TAG + 4)
    assert env.apply_done and env.apply_done[-1] == apply_cycle + 1 + T_TAG, (
        f"apply during soft reset: i_apply_done in cycles {env.apply_done}")
    status = await env.read_value(rm.STATUS)
    assert status & rm.STATUS_SOFT_RST and not status & rm.STATUS_APPLY_BUSY
    assert not CDC or status & rm.STATUS_CDC_BANK, (
        "the apply during the soft reset swapped no coefficient bank")

    await env.write(rm.CTRL, 0)
    clear_cycle = env.last_access().cycle
    result = await env.read(rm.STATUS)
    first_access = env.last_access().cycle
    await env.write(rm.DARK_LEVEL, 6)
    await env.cycles(8)
    held = [ingress_valid[cycle] for cycle in range(set_cycle + 5, clear_cycle + 5)]
    assert not any(held), "ingress block valid during the soft reset"
    assert ingress_valid[clear_cycle + 1 + 4] == 1, (
        "block offered in the first cycle after the soft reset was not accepted")
    assert first_access == clear_cycle + 2 and not result.error
    assert await env.read_value(rm.CARRIER_SET) == 0x155
    if CDC:
        assert await env.read_value(rm.CDC_CTRL) == 1
        assert await env.read_value(rm.CDC_INDEX) == 1 << 8 | 7
        assert await env.read_value(rm.STATUS) & rm.STATUS_CDC_BANK
    env.finish()


@cocotb.test()
async def test_hard_reset(dut):
    """i_rst_n alone under ADC and APB traffic and during an apply: the
    registers return to reset, no tag survives, and a transfer caught by the
    reset completes in the second cycle after it. In a CDC build the
    compensator's registers and coefficient banks return to reset too."""
    env = await started_env(dut, "hard reset", 6)
    rng = env.rng
    env.adc = env.random_source(0.9)
    for repeat in range(2 if SHORT else 3):
        await env.write(rm.IRQ_ENABLE, 0x7F)
        await env.write(rm.LOG_FLOOR, 100 + repeat)
        await env.write(rm.TAP_INDEX, 0x105)
        if CDC:
            await env.write(rm.CDC_INDEX, 1 << 8 | 3)
            await env.write(rm.CDC_DATA, 0x0123_0456)
            await env.write(rm.CDC_CTRL, 1)
        await env.write(rm.CMD, rm.CMD_APPLY)
        await env.cycles(int(rng.integers(2, T_TAG - 4)))
        transfer = cocotb.start_soon(env.read(rm.LOG_FLOOR))
        await env.cycles(1 + repeat % 2)  # in the setup or the access phase
        env.rst_n = 0
        reset_start = env.cycle_now()
        await env.cycles(int(rng.integers(1, 4)))
        env.rst_n = 1
        first_high = env.cycle_now()
        result = await transfer
        done = env.last_access()
        assert result.data == rm.SHADOWS[rm.LOG_FLOOR][0], \
            f"LOG_FLOOR after reset read 0x{result.data:x}"
        assert done.cycle == first_high + 1, (
            f"transfer completed in cycle {done.cycle}, reset ended before {first_high}")
        await env.cycles(T_TAG + 4)
        late = {unit: [c for c in cycles if c > reset_start]
                for unit, cycles in env.tags.items()}
        assert not any(late.values()), f"tags after i_rst_n: {late}"
        assert not [c for c in env.apply_done if c > reset_start]
        status = await env.read_value(rm.STATUS)
        assert not status & rm.STATUS_APPLY_BUSY
        for address in (rm.TAP_INDEX, rm.IRQ_ENABLE, rm.LOG_FLOOR):
            assert await env.read_value(address) == rm.RESET_READS[address]
        if CDC:
            assert not status & rm.STATUS_CDC_BANK, "STATUS.CDC_BANK set after i_rst_n"
            assert await env.read_value(rm.CDC_CTRL) == rm.CDC_SHADOWS[rm.CDC_CTRL][0]
            assert await env.read_value(rm.CDC_INDEX) == 0
            await env.write(rm.CDC_INDEX, 1 << 8 | 3)
            word = await env.read_value(rm.CDC_DATA)
            assert word == UNIT_WORD, f"bank 1 bin 3 reads 0x{word:08x} after i_rst_n"
    env.finish()


@cocotb.test()
async def test_counters_and_irq(dut):
    """Counters from known ADC traffic, CLEAR_COUNTERS in a cycle with an
    increment, W1C against a source in the same cycle, IRQ enables and
    o_irq. The floor hits are those of the reconstruction model, which in the
    low-CSPR build include the interpolated samples."""
    env = RegsEnv(dut, "counters", np.random.default_rng(SEED + 7))
    await env.start()
    env.start_recon(compare=False)
    await env.reset()
    await env.write(rm.AGC_CTRL, 0x82)
    await env.write(rm.AGC_GAIN_SET, 0x100)
    await env.write(rm.CMD, rm.CMD_APPLY)
    await env.wait_not_busy()
    await env.write(rm.CMD, rm.CMD_CLEAR_COUNTERS)
    await env.write(rm.IRQ_STATUS, 0x7F)

    # a gap every third slot and rails in every block
    env.adc = env.pattern_source([1, 1, 0], rail_probability=0.2, low=0, high=255)
    await env.cycles(60)
    for _ in range(6):
        await env.write(rm.CMD, rm.CMD_CLEAR_COUNTERS)
        await env.read(rm.CLIP_COUNT)
    for _ in range(9):
        await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_LOST_VALID)
        await env.cycles(int(env.rng.integers(0, 3)))
    await env.write(rm.IRQ_ENABLE, 1 << rm.IRQ_LOST_VALID)
    enabled_cycle = env.last_access().cycle
    await env.write(rm.IRQ_ENABLE, 0x7E)
    env.adc = env.idle_source()
    await env.cycles(20)
    await env.write(rm.IRQ_ENABLE, 0x7F)
    await env.write(rm.IRQ_STATUS, 0x7F)
    await env.cycles(2)
    irq = dict(env.irq_seen)
    assert irq[enabled_cycle + 1] == 1, "o_irq did not follow IRQ_ENABLE"
    assert irq[env.last_access().cycle + 1] == 0, "o_irq stayed high after the W1C"

    # counts from the stimulus and the model
    await env.write(rm.CMD, rm.CMD_CLEAR_COUNTERS)
    clear_cycle = env.last_access().cycle
    env.adc = env.pattern_source([1, 0, 0, 1, 1, 0], rail_probability=0.1, low=0, high=255)
    await env.cycles(120)
    if LOW_CSPR:
        # The interpolator passes no block of a run of two, so a longer run
        # brings rails and codes at the floor into its window.
        env.adc = env.random_source(1.0, rail_probability=0.1, low=0, high=255)
        await env.cycles(40)
    env.adc = env.random_source(1.0, rail_probability=0.0)
    await env.cycles(20)
    gaps = rails = 0
    previous_accepted = False
    for cycle, rst_n, soft, valid, codes in env.history:
        accepted = bool(valid and rst_n and not soft)
        if cycle + 2 >= clear_cycle and previous_accepted and not valid:
            gaps += 1
        if accepted and cycle + 4 >= clear_cycle:
            rails += int(np.sum((codes == 0) | (codes == 255)))
        previous_accepted = accepted
    assert env.history[0][0] + 10 < clear_cycle, "history too short"
    lost = await env.read_value(rm.LOST_VALID_COUNT)
    clips = await env.read_value(rm.CLIP_COUNT)
    floor_count = await env.read_value(rm.FLOOR_COUNT)

    # the read returns the hits up to the cycle before it
    floor_read = env.last_access().cycle
    floors = sum(hits for cycle, hits in env.floor_hits.items()
                 if clear_cycle <= cycle < floor_read)
    assert min(env.floor_hits) < clear_cycle, "floor hits not modelled from the clear"
    dut._log.info(f"counts read: lost {lost} clip {clips} floor {floor_count}; expected: "
                  f"lost {gaps} clip {rails} floor {floors}")
    assert (lost, clips, floor_count) == (gaps, rails, floors)
    assert env.events.get("clear_with_increment", 0) >= 3, "no clear met an increment"
    assert env.events.get("w1c_set_wins", 0) >= 1, "no W1C met a lost-valid pulse"
    env.finish()


@cocotb.test()
async def test_taps_and_snapshot(dut):
    """Tap writes accepted into the inactive bank and refused into the active
    bank, at an index above 25 and while APPLY_BUSY is set, a snapshot
    request and SNAP_DATA reads."""
    env = await started_env(dut, "taps", 8)
    await env.cycles(1)
    active = env.sample(dut.u_regs.i_active_bank) or 0
    for bank in (0, 1):
        for index in (0, 12, 24, 25, 26, 31):
            await env.write(rm.TAP_INDEX, bank << 8 | index)
            result = await env.write(rm.TAP_WDATA, int(env.rng.integers(0, 1 << 32)),
                                     int(env.rng.integers(0, 16)))
            want_error = bank == active or index > 25
            assert result.error == want_error, (bank, index, result.error)
    await env.write(rm.TAP_INDEX, (1 - active) << 8 | 3)
    await env.write(rm.CMD, rm.CMD_APPLY)
    result = await env.write(rm.TAP_WDATA, 0x12345678)
    assert result.error, "tap write while APPLY_BUSY was accepted"
    await env.wait_not_busy()
    result = await env.write(rm.TAP_WDATA, 0x12345678, 0)
    assert not result.error
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(10)
    for index in (0, 5, 25, 26, 31):
        await env.write(rm.SNAP_INDEX, index)
        await env.read(rm.SNAP_DATA)
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.read(rm.STATUS)
    await env.read(rm.IRQ_STATUS)
    assert env.events.get("tap_write", 0) >= 5
    env.finish()



@cocotb.test()
async def test_bank_swap_status(dut):
    """STATUS.ACTIVE_BANK follows FFE_CTRL.BANK_SEL after each apply, and tap
    writes are refused on the bank that became active."""
    env = await started_env(dut, "bank_swap", 9)
    for bank in (1, 0, 1):
        await env.write(rm.FFE_CTRL, bank)
        await env.write(rm.CMD, rm.CMD_APPLY)
        await env.wait_not_busy()
        status = await env.read_value(rm.STATUS)
        assert (status >> 4) & 1 == bank, f"STATUS 0x{status:08x} after BANK_SEL {bank}"
        await env.write(rm.TAP_INDEX, bank << 8 | 12)
        result = await env.write(rm.TAP_WDATA, 0x00400040)
        assert result.error, f"tap write into the active bank {bank} was accepted"
        await env.write(rm.TAP_INDEX, (1 - bank) << 8 | 12)
        result = await env.write(rm.TAP_WDATA, 0x00400040)
        assert not result.error, f"tap write into the inactive bank {1 - bank} was refused"
    env.finish()


@cocotb.test()
async def test_monitor_reads(dut):
    """Every monitor reads its input in the access cycle under ADC traffic,
    and LMS_Z2 and LMS_Z4 are read while the LMS means are nonzero and
    moving."""
    env = await started_env(dut, "monitor reads", 11)
    env.adc = env.random_source(1.0)
    await env.cycles(T_TAG + 40)
    reads = {address: [] for address in rm.MONITORS}
    for _ in range(4 if SHORT else 12):
        for address in sorted(rm.MONITORS):
            reads[address].append(await env.read_value(address))
        await env.cycles(int(env.rng.integers(1, 8)))
    dut._log.info(f"LMS_Z2 reads {[hex(value) for value in reads[rm.LMS_Z2]]}, "
                  f"LMS_Z4 reads {[hex(value) for value in reads[rm.LMS_Z4]]}")
    for address in (rm.LMS_Z2, rm.LMS_Z4):
        nonzero = [value for value in reads[address] if value]
        assert len(nonzero) == len(reads[address]), (
            f"0x{address:03x} read zero under traffic: {reads[address]}")
        assert len(set(nonzero)) >= 2, f"0x{address:03x} never changed: {reads[address]}"
    env.finish()


@cocotb.test()
async def test_cdc_bank_access(dut):
    """CDC_CTRL.BANK_SEL reaches STATUS.CDC_BANK with each apply, and
    CDC_DATA follows the access rules: writes refused on the bank in use and
    while APPLY_BUSY is set without a step of INDEX, reads allowed on either
    bank and while busy, and INDEX wrapping within BANK."""
    if not CDC:
        pytest.skip(NO_CDC)
    env = await started_env(dut, "cdc bank access", 10)
    rng = env.rng
    env.adc = env.random_source(0.9)
    last = CDC_N - 1
    for bank in (1, 0, 1):
        other = 1 - bank
        await env.write(rm.CDC_CTRL, bank)
        await env.write(rm.CMD, rm.CMD_APPLY)
        await env.write(rm.CDC_INDEX, other << 8 | 5)
        busy_write = await env.write(rm.CDC_DATA, 0x0100_0100)
        index = await env.read_value(rm.CDC_INDEX)
        assert busy_write.error and index == other << 8 | 5, (
            f"CDC_DATA write while APPLY_BUSY: error {busy_write.error}, CDC_INDEX 0x{index:03x}")
        busy_read = await env.read(rm.CDC_DATA)
        assert not busy_read.error, "CDC_DATA read while APPLY_BUSY refused"
        await env.wait_not_busy()
        status = await env.read_value(rm.STATUS)
        assert (status >> 5) & 1 == bank, f"STATUS 0x{status:08x} after CDC_CTRL.BANK_SEL {bank}"

        # the bank in use is read, never written
        await env.write(rm.CDC_INDEX, bank << 8 | last)
        result = await env.write(rm.CDC_DATA, int(rng.integers(0, 1 << 32)))
        index = await env.read_value(rm.CDC_INDEX)
        assert result.error and index == bank << 8 | last, (
            f"CDC_DATA write to the bank in use: error {result.error}, CDC_INDEX 0x{index:03x}")
        result = await env.read(rm.CDC_DATA)
        index = await env.read_value(rm.CDC_INDEX)
        assert not result.error and index == bank << 8, f"CDC_INDEX 0x{index:03x} after a read at bin {last}"

        # the other bank across the wrap
        words = [int(word) for word in rng.integers(0, 1 << 32, size=4)]
        await env.write(rm.CDC_INDEX, other << 8 | (last - 1))
        for word in words:
            result = await env.write(rm.CDC_DATA, word, int(rng.integers(0, 16)))
            assert not result.error, f"CDC_DATA write to the bank not in use {other} refused"
        index = await env.read_value(rm.CDC_INDEX)
        assert index == other << 8 | 2, f"CDC_INDEX 0x{index:03x} after four writes from bin {last - 1}"
        await env.write(rm.CDC_INDEX, other << 8 | (last - 1))
        for _ in words:
            await env.read(rm.CDC_DATA)
    assert env.events.get("cdc_write", 0) == 12
    env.finish()
