import os
import time
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from apb import ApbMaster
from model import equalizer as eq
from model import out as out_model
from model import regs as rm
from model import stimulus
from model.fixed import pack_lanes, unpack_lanes

LANES = int(os.environ.get("BQK_LANES", "14"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SHORT = LANES > 28  # the 140-lane runs are shorter
PERIOD_PS = 2500
SYMBOLS = LANES // 2
LATENCY_LIMIT = 64
MISMATCH_LOG = 4

SHADOW_RESET = {address: value for address, (value, _) in rm.SHADOWS.items()}
SHADOW_MASK = {address: mask for address, (_, mask) in rm.SHADOWS.items()}


def decode_shadows(shadows):
    config = eq.EqConfig()
    config.ffe.bank_sel = shadows[rm.FFE_CTRL] & 1
    lms = shadows[rm.LMS_CTRL]
    config.lms.step_k = lms & 0x1F
    config.lms.freeze = lms >> 8 & 1
    config.lms.force_mode = lms >> 9 & 3
    config.lms.guard_en = lms >> 12 & 1
    config.lms.leak_shift = lms >> 16 & 0x1F
    config.lms.mse_enter = shadows[rm.LMS_MSE_ENTER]
    config.lms.mse_exit = shadows[rm.LMS_MSE_EXIT]
    window = shadows[rm.LMS_POWER_WINDOW]
    config.lms.power_low = window & 0xFF
    config.lms.power_high = window >> 8 & 0xFF
    guard = shadows[rm.GUARD_CTRL]
    config.lms.guard_thresh = guard & 0xFF
    config.lms.guard_holdoff = guard >> 16 & 0xFF
    cpr = shadows[rm.CPR_CTRL]
    config.cpr.kp_shift = cpr & 0xF
    config.cpr.ki_shift = cpr >> 8 & 0x1F
    demap = shadows[rm.DEMAP_CTRL]
    config.demap.qam64 = demap & 1
    config.demap.rotation = demap >> 8 & 3
    config.mse.avg_shift = shadows[rm.MSE_CTRL] & 0xF
    return config


def lms_ctrl(step_k=10, freeze=0, force=0, guard=0, leak=0):
    return step_k | freeze << 8 | force << 9 | guard << 12 | leak << 16


def tap_word(value_i, value_q=0.0):
    """TAP_WDATA for a tap in real units (signed 6.10)."""
    low = int(round(value_i * 1024)) & 0xFFFF
    high = int(round(value_q * 1024)) & 0xFFFF
    return high << 16 | low


# PROBES: unit, port, lanes or None for a scalar, width, signed
ARRAY_PORTS = {
    ("ffe", "o_y_i"): (SYMBOLS, 12, True),
    ("ffe", "o_y_q"): (SYMBOLS, 12, True),
    ("cpr", "o_z_i"): (SYMBOLS, 12, True),
    ("cpr", "o_z_q"): (SYMBOLS, 12, True),
    ("tap_bank", "o_acc_i"): (eq.TAPS, 28, True),
    ("tap_bank", "o_acc_q"): (eq.TAPS, 28, True),
    ("lms", "o_upd_delta_i"): (eq.TAPS, 28, True),
    ("lms", "o_upd_delta_q"): (eq.TAPS, 28, True),
}
UNITS = ("nco", "tap_bank", "ffe", "lms", "cpr", "mse", "demap", "out")


class EqEnv:
    def __init__(self, dut, name, tready=1.0, check_lms_port=True, input_unit="nco"):
        self.dut = dut
        self.name = name
        self.apb = ApbMaster(dut)
        self.model = eq.Equalizer(LANES)
        self.out = out_model.OutModel(LANES)
        self.rng = np.random.default_rng(SEED + sum(map(ord, name)))
        self.tready = tready
        self.check_lms_port = check_lms_port
        self.units = {}
        self.missing = []
        self.input_unit = input_unit  # the unit whose output is the FFE input
        for unit in UNITS + (input_unit,):
            try:
                self.units[unit] = self.find_unit("u_" + unit)
            except AttributeError:
                self.missing.append(unit)
        self.forced = None  # NCO output values forced by a test in this cycle
        self.queue = deque()
        self.background = self.idle_source()
        self.cycle = 0
        self.armed = False
        self.expected = None
        self.shadows = dict(SHADOW_RESET)
        self.pending = eq.EqConfig()
        self.tap_index = 0
        self.ctrl = 0
        self.ctrl_events = {}
        self.apply_events = {}
        self.tap_events = {}
        self.snap_events = {}
        self.apply_busy = False
        self.apply_cycle = None
        self.tag_latency = None
        self.history = {}  # cycle: expected outputs, for register reads
        self.mismatches = {}
        self.checked = {unit: 0 for unit in ("ffe", "cpr", "mse", "demap", "lms", "tap_bank", "axi")}
        self.beats = 0
        self.latencies = []
        self.written_blocks = {}
        self.counts = {"slip": 0, "mode_change": 0, "drop": 0, "tap_sat": 0, "tuser_slip": 0,
                       "tuser_disc": 0}
        self.cycle_event = Event()
        self.watchers = []
        self.observers = []  # called after the read-only phase of every cycle
        self.started = time.monotonic()
        self.stopped = False

    def find_unit(self, name):
        return getattr(self.dut, name)

    # SOURCES
    @staticmethod
    def idle_source():
        while True:
            yield {"valid": 0, "data": None}

    def stream_source(self, codes, valid_probability=1.0):
        blocks = stimulus.blocks(np.asarray(codes), LANES)
        index = 0
        while True:
            valid = 1
            if valid_probability < 1.0 and self.rng.random() > valid_probability:
                valid = 0
            yield {"valid": valid, "data": blocks[index % len(blocks)]}
            if valid:
                index += 1

    # CLOCK LOOP
    async def start(self):
        assert not self.missing, "units missing in bqk_top: " + ", ".join(self.missing)
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_adc_valid.value = 0
        self.dut.i_adc_data.value = 0
        self.dut.i_tready.value = 1
        await RisingEdge(self.dut.i_clk)
        self.reference = get_sim_time("ps")
        cocotb.start_soon(self.clock_loop())

    def edge_cycle_now(self):
        return round((get_sim_time("ps") - self.reference) / PERIOD_PS)

    async def clock_loop(self):
        self.cycle = 1
        self.model.cycle = 1
        while not self.stopped:
            c = self.cycle
            entry = dict(self.queue.popleft() if self.queue else next(self.background))
            rst_n = entry.get("rst_n", 1)
            data = entry.get("data")
            data = np.zeros(LANES, dtype=np.int64) if data is None else np.asarray(data)
            ready = 1 if self.tready >= 1.0 else int(self.rng.random() < self.tready)
            self.dut.i_rst_n.value = rst_n
            self.dut.i_adc_valid.value = entry["valid"]
            self.dut.i_adc_data.value = pack_lanes(data, 8)
            self.dut.i_tready.value = ready
            for watcher in list(self.watchers):
                watcher(c, entry)

            await ReadOnly()
            for cycle in [k for k in self.ctrl_events if k < c]:
                self.ctrl = self.ctrl_events.pop(cycle)
            for cycle in sorted(k for k in self.apply_events if k < c):
                self.pending = self.apply_events.pop(cycle)
            for observer in list(self.observers):
                observer(c, entry, rst_n, data)
            nco = self.units[self.input_unit]
            x_valid = self.read_bit(nco.o_valid)
            x_apply = self.read_bit(nco.o_apply)
            x_i = self.read_array(nco.o_i, LANES, 10, True)
            x_q = self.read_array(nco.o_q, LANES, 10, True)
            if self.forced is not None:
                x_valid, x_i, x_q = self.forced
            if x_apply and self.apply_cycle is not None and self.tag_latency is None:
                self.tag_latency = c - (self.apply_cycle + 1)
            if self.expected is not None:
                self.expected = self.model.present(self.ctrl)
            if self.armed:
                self.compare(c)
                self.axi(c, rst_n, ready)
            inputs = eq.EqCycle(rst_n=rst_n, soft_rst=self.ctrl, x_valid=x_valid,
                                x_apply=x_apply, x_i=x_i, x_q=x_q, pending=self.pending,
                                tap_write=self.tap_events.pop(c, None),
                                snap_req=self.snap_events.pop(c, 0))
            self.expected = self.model.step(inputs)
            self.history[c + 1] = self.expected
            self.history.pop(c - 64, None)
            if not rst_n:
                self.armed = True
                self.shadows = dict(SHADOW_RESET)
                self.pending = eq.EqConfig()
                self.ctrl = 0
                self.ctrl_events.clear()
                self.apply_events.clear()
                self.apply_busy = False
                self.tap_index = 0
            await RisingEdge(self.dut.i_clk)
            self.cycle = c + 1
            self.cycle_event.set()
            self.cycle_event = Event()

    # READING
    @staticmethod
    def read_bit(handle):
        value = handle.value
        if not value.is_resolvable:
            return 0
        return int(value)

    @staticmethod
    def read_int(handle):
        value = handle.value
        if not value.is_resolvable:
            return None
        return int(value.to_unsigned()) if hasattr(value, "to_unsigned") else int(value)

    def read_array(self, handle, count, width, signed):
        value = handle.value
        if not value.is_resolvable:
            return None
        return unpack_lanes(value.to_unsigned(), count, width, signed)

    # COMPARISON
    def mismatch(self, unit, cycle, text):
        entries = self.mismatches.setdefault(unit, [])
        entries.append((cycle, text))
        if len(entries) <= MISMATCH_LOG:
            self.dut._log.error(f"{self.name}: cycle {cycle} u_{unit}: {text}")

    def same(self, unit, cycle, port, want):
        handle = getattr(self.units[unit], port)
        if (unit, port) in ARRAY_PORTS:
            count, width, signed = ARRAY_PORTS[(unit, port)]
            seen = self.read_array(handle, count, width, signed)
            if seen is None:
                self.mismatch(unit, cycle, f"{port} has unknown bits")
                return False
            want = np.asarray(want, dtype=np.int64)
            wrong = np.nonzero(seen != want)[0]
            if wrong.size:
                index = int(wrong[0])
                self.mismatch(unit, cycle, f"{port} differs in {wrong.size} lanes, lane {index}: "
                                           f"seen {int(seen[index])} expected {int(want[index])}")
                return False
            return True
        seen = self.read_int(handle)
        if seen is None or seen != int(want):
            shown = "X" if seen is None else (hex(seen) if seen > 9 else seen)
            self.mismatch(unit, cycle, f"{port} {shown} expected "
                                       f"{hex(int(want)) if int(want) > 9 else int(want)}")
            return False
        return True

    def compare(self, c):
        want = self.expected
        if want is None:
            return
        ffe = want.ffe
        self.same("ffe", c, "o_valid", ffe.valid)
        self.same("ffe", c, "o_apply", ffe.apply)
        if ffe.valid:
            for port, value in (("o_y_i", ffe.y_i), ("o_y_q", ffe.y_q), ("o_swap", ffe.swap),
                                ("o_slip", ffe.slip), ("o_p", ffe.p)):
                self.same("ffe", c, port, value)
            self.checked["ffe"] += 1

        cpr = want.cpr
        self.same("cpr", c, "o_valid", cpr.valid)
        self.same("cpr", c, "o_apply", cpr.apply)
        if cpr.valid:
            for port, value in (("o_z_i", cpr.z_i), ("o_z_q", cpr.z_q), ("o_theta", cpr.theta),
                                ("o_swap", cpr.swap), ("o_slip", cpr.slip)):
                self.same("cpr", c, port, value)
            self.checked["cpr"] += 1

        mse = want.mse
        for port, value in (("o_valid", mse.valid), ("o_apply", mse.apply), ("o_mse", mse.mse),
                            ("o_snr_db", mse.snr_db), ("o_noise_scale", mse.noise_scale)):
            self.same("mse", c, port, value)
        self.checked["mse"] += 1

        demap = want.demap
        self.same("demap", c, "o_valid", demap.valid)
        self.same("demap", c, "o_apply", demap.apply)
        if demap.valid:
            for port, value in (("o_llr", demap.llr), ("o_qam64", demap.qam64),
                                ("o_swap", demap.swap), ("o_slip", demap.slip)):
                self.same("demap", c, port, value)
            self.checked["demap"] += 1

        lms = want.lms
        for port, value in (("o_dd_mode", lms.dd_mode), ("o_mode_change", lms.mode_change),
                            ("o_slip", lms.slip), ("o_shift_valid", lms.shift_valid)):
            self.same("lms", c, port, value)
        if lms.shift_valid:
            self.same("lms", c, "o_shift_dir", lms.shift_dir)
        if self.check_lms_port:
            self.same("lms", c, "o_apply", lms.apply)
            self.same("lms", c, "o_upd_valid", lms.upd_valid)
            if lms.upd_valid:
                self.same("lms", c, "o_upd_bank", lms.upd_bank)
                self.same("lms", c, "o_upd_delta_i", lms.upd_delta_i)
                self.same("lms", c, "o_upd_delta_q", lms.upd_delta_q)
        self.checked["lms"] += 1
        self.counts["slip"] += lms.slip
        self.counts["mode_change"] += lms.mode_change

        bank = want.bank
        for port, value in (("o_active_bank", bank.active_bank), ("o_acc_i", bank.acc_i),
                            ("o_acc_q", bank.acc_q), ("o_tap_sat", bank.tap_sat),
                            ("o_snap_done", bank.snap_done)):
            self.same("tap_bank", c, port, value)
        self.checked["tap_bank"] += 1
        self.counts["tap_sat"] += bank.tap_sat

    def axi(self, c, rst_n, ready):
        demap = self.expected.demap
        inputs = out_model.OutInputs(rst_n=rst_n, soft_rst=self.ctrl, valid=demap.valid,
                                     llr=demap.llr, qam64=demap.qam64, disc=demap.swap,
                                     slip=demap.slip, tready=ready)
        want = self.out.outputs(inputs)
        dut = self.dut
        if self.read_int(dut.o_tvalid) != want.tvalid:
            self.mismatch("out", c, f"o_tvalid {dut.o_tvalid.value} expected {want.tvalid}")
        elif want.tvalid:
            for port, value in (("o_tdata", want.tdata), ("o_tkeep", want.tkeep),
                                ("o_tuser", want.tuser), ("o_tlast", 1)):
                seen = self.read_int(getattr(dut, port))
                if seen != value:
                    self.mismatch("out", c, f"{port} differs on the beat of block "
                                            f"{self.written_blocks.get(want.head.number)}: "
                                            f"seen {seen if seen is None else hex(seen)[:40]} "
                                            f"expected {hex(value)[:40]}")
            self.checked["axi"] += 1
        if self.read_int(self.units["out"].o_drop) != want.drop:
            self.mismatch("out", c, f"o_drop expected {want.drop}")
        self.counts["drop"] += want.drop
        events = self.out.step(inputs)
        if events.written is not None:
            self.written_blocks[events.written.number] = demap.block
        if events.accepted is not None:
            self.beats += 1
            self.counts["tuser_slip"] += events.accepted.slip
            self.counts["tuser_disc"] += events.accepted.disc
            block = self.written_blocks.pop(events.accepted.number, None)
            if block is not None and ready:
                self.latencies.append(c - block)

    # TIME
    async def cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await self.cycle_event.wait()

    async def drain(self, extra=60):
        await self.cycles(extra)

    # REGISTER ACCESS
    def note_write(self, cycle, address, data, strobe, error):
        address &= 0xFFC
        if address in self.shadows:
            value = rm.merge_bytes(self.shadows[address], data, strobe) & SHADOW_MASK[address]
            self.shadows[address] = rm.clamp_shadow(address, value, strobe, eq.D_LMS)
        elif address == rm.CTRL and strobe & 1:
            self.ctrl_events[cycle] = data & 1
        elif address == rm.TAP_INDEX:
            self.tap_index = rm.merge_bytes(self.tap_index, data, strobe) & 0x11F
        elif address == rm.CMD and strobe & 1:
            if data & rm.CMD_APPLY:
                self.apply_events[cycle] = decode_shadows(self.shadows)
                self.apply_busy = True
                self.apply_cycle = cycle
            if data & rm.CMD_SNAPSHOT:
                self.snap_events[cycle + 1] = 1

    async def write(self, address, data, strobe=0xF, check=True):
        result = await self.apb.write(address, data, strobe, check=check)
        self.note_write(self.edge_cycle_now(), address, data, strobe, result.error)
        return result

    async def read(self, address):
        return await self.apb.read(address)

    async def wait_not_busy(self, limit=400):
        for _ in range(limit):
            status = await self.read(rm.STATUS)
            if not status & rm.STATUS_APPLY_BUSY:
                self.apply_busy = False
                return
        raise AssertionError("STATUS.APPLY_BUSY stayed set")

    async def apply(self, settings):
        await self.wait_not_busy()
        for address, value in settings.items():
            await self.write(address, value)
        await self.write(rm.CMD, rm.CMD_APPLY)

    async def tap_write(self, bank, index, data):
        """TAP_INDEX then TAP_WDATA; the model decides whether the write is
        accepted and the PSLVERR must agree."""
        await self.write(rm.TAP_INDEX, bank << 8 | index)
        result = await self.apb.transfer(True, rm.TAP_WDATA, data)
        cycle = self.edge_cycle_now()
        seen_bank = self.history[cycle].bank.active_bank if cycle in self.history else None
        accept = seen_bank is not None and bank != seen_bank and not self.apply_busy and index <= 25
        assert result.error == (not accept), (
            f"tap write bank {bank} index {index}: PSLVERR {int(result.error)}, expected "
            f"{int(not accept)} (active bank {seen_bank}, apply busy {self.apply_busy})")
        if accept:
            self.tap_events[cycle + 1] = eq.TapWrite(bank, index, data)
        return accept

    async def load_bank(self, bank, taps, p=0):
        """Write 25 complex taps (real units) and p into a bank."""
        for index in range(eq.TAPS):
            value = taps[index]
            await self.tap_write(bank, index, tap_word(value.real, value.imag))
        await self.tap_write(bank, 25, p)

    async def reset(self, cycles=4):
        self.queue.extend([{"valid": 0, "data": None, "rst_n": 0}] * cycles)
        await self.cycles(cycles + 2)

    # RESULT
    def finish(self, minimum=1, required=("ffe", "cpr", "demap", "axi")):
        self.stopped = True
        seconds = time.monotonic() - self.started
        counts = ", ".join(f"{unit} {count}" for unit, count in self.checked.items())
        failures = {unit: len(items) for unit, items in self.mismatches.items()}
        latency = sorted(set(self.latencies))
        self.dut._log.info(
            f"{self.name}: cycles {self.cycle}, running MSE {self.expected.mse.mse}, blocks compared: {counts}; beats {self.beats}; "
            f"model {self.model.statistics}; block-to-beat latencies {latency}; tag latency "
            f"{self.tag_latency}; mismatching cycles: {failures or 'none'}; {seconds:.1f} s wall")
        for cycle, text in self.model.events[:12]:
            self.dut._log.info(f"{self.name}: model event at cycle {cycle}: {text}")
        low = [unit for unit in required if self.checked[unit] < minimum]
        assert not self.mismatches, "mismatches: " + "; ".join(
            f"u_{unit} first at cycle {items[0][0]}: {items[0][1]}"
            for unit, items in self.mismatches.items())
        assert not low, f"too few blocks compared: {counts}"


# STIMULUS
def link_codes(rng, symbols, **options):
    return stimulus.make_link(rng, symbols, stimulus.LinkConfig(**options))


def base_settings(link_word, gain=0x400):
    carrier_shift = 2 if LANES > 28 else 4
    return {
        rm.AGC_CTRL: 0x02 | 0x80,
        rm.AGC_GAIN_SET: gain,
        rm.CARRIER_CTRL: carrier_shift << 4,
        rm.NCO_FREQ: link_word,
    }


async def link_env(dut, name, symbols, tready=1.0, settings=None, valid_probability=1.0,
                   **options):
    rng = np.random.default_rng(SEED + sum(map(ord, name)))
    env = EqEnv(dut, name, tready=tready)
    await env.start()
    await env.reset()
    link = link_codes(rng, symbols, **options)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes, valid_probability)
    first = base_settings(word)
    first.update(settings or {})
    await env.apply(first)
    env.link = link
    return env


async def irq_status(env, clear=True):
    value = await env.read(rm.IRQ_STATUS)
    if clear and value:
        await env.write(rm.IRQ_STATUS, value)
    return value


# TESTS
@cocotb.test()
async def test_traffic(dut):
    """16-QAM link traffic with random TREADY and random ADC gaps, loop
    settings applied mid-stream; every unit bit for bit."""
    cycles = 700 if SHORT else 3000
    env = await link_env(dut, "traffic", cycles * SYMBOLS + 2000, tready=0.85,
                         valid_probability=0.995)
    await env.cycles(cycles // 3)
    await env.apply({rm.CPR_CTRL: 0x0903, rm.MSE_CTRL: 4, rm.LMS_CTRL: lms_ctrl(step_k=8)})
    await env.cycles(cycles // 3)
    await env.apply({rm.CPR_CTRL: 0x0A04, rm.MSE_CTRL: 6, rm.LMS_CTRL: lms_ctrl(step_k=11)})
    await env.cycles(cycles // 3)
    env.background = env.idle_source()
    await env.drain()
    drops = await env.read(rm.DROP_COUNT)
    dut._log.info(f"DROP_COUNT {drops}, model {env.counts['drop']}")
    env.finish(minimum=50)
    assert drops == env.counts["drop"], "DROP_COUNT differs from the model"


@cocotb.test()
async def test_latency(dut):
    """ADC-to-LLR latency with TREADY held high: one fixed number, at most 64."""
    env = await link_env(dut, "latency", 400 * SYMBOLS)
    await env.cycles(150)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=20)
    assert env.tag_latency is not None, "the apply tag never reached the NCO output"
    seen = sorted(set(env.latencies))
    total = [env.tag_latency + value for value in seen]
    dut._log.info(f"ADC slot to NCO output {env.tag_latency} cycles, NCO output to o_tdata "
                  f"{seen}, ADC to o_tdata {total} cycles (limit {LATENCY_LIMIT})")
    assert len(seen) == 1, f"latency is not fixed: {seen}"
    expected = out_model.top_latency(LANES)
    assert total[0] == expected, f"ADC-to-LLR latency {total[0]}, specified {expected}"
    assert total[0] <= LATENCY_LIMIT, f"ADC-to-LLR latency {total[0]} exceeds {LATENCY_LIMIT}"


@cocotb.test()
async def test_tap_bank_access(dut):
    """Tap writes to the inactive bank, refusal on the active bank and during an
    apply, a swap through BANK_SEL and APPLY with the discontinuity bit, and
    the snapshot read back."""
    env = await link_env(dut, "tap bank access", 600 * SYMBOLS)
    await env.cycles(60)
    rng = np.random.default_rng(SEED + 20)

    # refusals
    accepted = await env.tap_write(0, 3, tap_word(0.5))
    assert not accepted, "a write to the active bank was accepted"
    await env.wait_not_busy()
    await env.write(rm.LMS_CTRL, lms_ctrl())
    await env.write(rm.CMD, rm.CMD_APPLY)
    accepted = await env.tap_write(1, 4, tap_word(0.25))
    assert not accepted, "a tap write during an apply was accepted"
    await env.wait_not_busy()

    # preload bank 1 with a centre spike and small random side taps
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[eq.CENTRE] = 10.0
    taps += (rng.uniform(-0.3, 0.3, eq.TAPS) + 1j * rng.uniform(-0.3, 0.3, eq.TAPS))
    await env.load_bank(1, taps, p=0)
    await env.tap_write(1, 30, 0x1234)  # index above 25 is ignored
    disc_before = env.counts["tuser_disc"]
    await env.apply({rm.FFE_CTRL: 1})
    await env.wait_not_busy()
    await env.cycles(40)
    status = await env.read(rm.STATUS)
    assert status & rm.STATUS_ACTIVE_BANK, "STATUS.ACTIVE_BANK did not follow BANK_SEL"
    assert env.model.statistics["swaps"] == 1, "the model saw no swap"
    assert env.counts["tuser_disc"] > disc_before, "no discontinuity bit after the swap"

    # snapshot with frozen taps, all 32 indices
    await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await env.wait_not_busy()
    await env.cycles(30)
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(6)
    irq = await irq_status(env)
    assert irq >> rm.IRQ_SNAP_DONE & 1, "IRQ_STATUS.SNAP_DONE not set"
    wrong = []
    for index in range(32):
        await env.write(rm.SNAP_INDEX, index)
        seen = await env.read(rm.SNAP_DATA)
        want = env.model.snapshot_word(index) if index <= 25 else 0
        if seen != want:
            wrong.append((index, hex(seen), hex(want)))
    # and the inactive bank is writable again, the active one not
    assert not await env.tap_write(1, 0, 0), "write to the new active bank was accepted"
    assert await env.tap_write(0, 0, tap_word(0.125)), "write to the new inactive bank refused"
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=20)
    assert not wrong, f"SNAP_DATA differs (index, seen, expected): {wrong}"


@cocotb.test(skip=SHORT)
async def test_mode_switch(dut):
    """RD to DD and back by the MSE thresholds, then FORCE_MODE both ways and
    back to automatic; MODE_CHANGE_COUNT and IRQ against the model."""
    env = await link_env(dut, "mode switch", 2000 * SYMBOLS,
                         settings={rm.LMS_MSE_ENTER: 0x1800, rm.LMS_MSE_EXIT: 0x2000})
    await env.write(rm.IRQ_ENABLE, 1 << rm.IRQ_MODE_CHANGE)
    for _ in range(20):
        await env.cycles(50)
        if env.model.mode:
            break
    assert env.model.mode == 1, "the model never reached decision-directed mode"
    await env.cycles(4)
    irq_line = env.read_int(dut.o_irq)
    assert irq_line == 1, "o_irq not raised by the mode change"
    # exit threshold below the running MSE sends it back to RD
    await env.apply({rm.LMS_MSE_EXIT: 0x0010, rm.LMS_MSE_ENTER: 0x0008})
    await env.wait_not_busy()
    await env.cycles(60)
    assert env.model.mode == 0, "the model did not return to radius-directed mode"
    await env.apply({rm.LMS_CTRL: lms_ctrl(force=2)})
    await env.wait_not_busy()
    await env.cycles(50)
    status = await env.read(rm.STATUS)
    assert status & rm.STATUS_DD_MODE, "FORCE_MODE=2 did not give DD"
    await env.apply({rm.LMS_CTRL: lms_ctrl(force=1)})
    await env.wait_not_busy()
    await env.cycles(50)
    await env.apply({rm.LMS_CTRL: lms_ctrl(force=3), rm.LMS_MSE_ENTER: 0x1800,
                     rm.LMS_MSE_EXIT: 0x2000})
    await env.wait_not_busy()
    await env.cycles(100)
    env.background = env.idle_source()
    await env.drain()
    count = await env.read(rm.MODE_CHANGE_COUNT)
    dut._log.info(f"MODE_CHANGE_COUNT {count}, model {env.counts['mode_change']}")
    env.finish(minimum=50)
    assert count == env.counts["mode_change"], "MODE_CHANGE_COUNT differs from the model"
    assert count >= 4


@cocotb.test(skip=SHORT)
async def test_freeze_and_leakage(dut):
    """FREEZE holds every tap while the pipeline runs; leakage pulls the taps
    toward zero."""
    env = await link_env(dut, "freeze and leakage", 1200 * SYMBOLS)
    await env.cycles(100)
    await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await env.wait_not_busy()
    await env.cycles(30)
    frozen = env.model.bank.view()
    await env.cycles(80)
    after = env.model.bank.view()
    assert np.array_equal(frozen.acc_i, after.acc_i) and np.array_equal(frozen.acc_q, after.acc_q), \
        "the model's taps moved under FREEZE"
    await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=12, leak=6)})
    await env.wait_not_busy()
    await env.cycles(150)
    leaked = env.model.bank.view()
    assert abs(leaked.acc_i[eq.CENTRE]) < abs(after.acc_i[eq.CENTRE]), "leakage did not pull the centre tap down"
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=50)


async def saturate_both_rails(env, base_ctrl, cycles=30, tries=15):
    """Preload each bank with a centre tap close to one rail, swap to it and
    let the LMS drive the tap into the rail; then freeze and check that
    IRQ_STATUS.TAP_SAT is sticky and clears on W1C."""
    for bank, value, rail in ((1, 31.99, "upper_rail"), (0, -31.99, "lower_rail")):
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[eq.CENTRE] = value
        await env.wait_not_busy()
        await env.load_bank(bank, taps)
        await env.apply({rm.FFE_CTRL: bank, rm.LMS_CTRL: base_ctrl})
        await env.wait_not_busy()
        for _ in range(tries):
            await env.cycles(cycles)
            if env.model.statistics[rail]:
                break
        view = env.model.bank.view()
        env.dut._log.info(f"bank {bank}: {rail.replace('_', ' ')} hits "
                          f"{env.model.statistics[rail]}, centre tap "
                          f"0x{int(view.acc_i[eq.CENTRE]) & 0xFFFFFFF:07x}")
        assert env.model.statistics[rail], f"no tap reached the {rail.replace('_', ' ')}"
        await env.apply({rm.LMS_CTRL: base_ctrl | 1 << 8})
        await env.wait_not_busy()
        await env.cycles(30)
        irq = await irq_status(env, clear=True)
        assert irq >> rm.IRQ_TAP_SAT & 1, "IRQ_STATUS.TAP_SAT not set, or not sticky"
        irq = await irq_status(env, clear=False)
        assert not irq >> rm.IRQ_TAP_SAT & 1, "IRQ_STATUS.TAP_SAT did not clear"


@cocotb.test(skip=SHORT)
async def test_tap_saturation(dut):
    """A weak signal makes the LMS raise the gain until the centre tap
    saturates, at the upper rail in one bank and the lower rail in the other;
    IRQ_STATUS.TAP_SAT is sticky."""
    base_ctrl = lms_ctrl(step_k=6, force=1)
    env = await link_env(dut, "tap saturation", 1500 * SYMBOLS, cspr_db=30.0,
                         settings={rm.LMS_CTRL: base_ctrl, rm.AGC_GAIN_SET: 0x040})
    await env.cycles(20)
    await saturate_both_rails(env, base_ctrl)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=50)


@cocotb.test()
async def test_guard_slip(dut):
    """Guard shifts for all four (s, p) cases from preloaded off-centre spikes:
    TUSER slip bit on the skipped or repeated symbol, SLIP_COUNT and IRQ."""
    env = await link_env(dut, "guard slip", 2400 * SYMBOLS,
                         settings={rm.LMS_CTRL: lms_ctrl(freeze=1, guard=1),
                                   rm.GUARD_CTRL: eq.D_LMS << 16 | 64})
    await env.cycles(30)
    cases = ((eq.CENTRE + 2, 0), (eq.CENTRE + 2, 1), (eq.CENTRE - 2, 0), (eq.CENTRE - 2, 1))
    bank = 1
    for position, p in cases:
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[position] = 10.5
        await env.wait_not_busy()
        await env.load_bank(bank, taps, p=p)
        slips = env.model.statistics["slips"]
        shifts = env.model.statistics["shifts"]
        await env.apply({rm.FFE_CTRL: bank})
        await env.wait_not_busy()
        await env.cycles(80)
        view = env.model.bank.view()
        dut._log.info(f"spike at {position}, p={p}: shifts {env.model.statistics['shifts'] - shifts}, "
                      f"slips {env.model.statistics['slips'] - slips}, p now {view.p}")
        assert env.model.statistics["shifts"] > shifts, "the model made no guard shift"
        bank ^= 1
    env.background = env.idle_source()
    await env.drain()
    count = await env.read(rm.SLIP_COUNT)
    irq = await irq_status(env)
    dut._log.info(f"SLIP_COUNT {count}, model slips {env.counts['slip']}, "
                  f"TUSER slip bits {env.counts['tuser_slip']}")
    env.finish(minimum=50)
    assert env.counts["slip"] >= 2, "fewer than two slips in the four cases"
    assert count == env.counts["slip"], "SLIP_COUNT differs from the model"
    assert env.counts["tuser_slip"] == env.counts["slip"], "TUSER slip bits differ from the slips"
    assert irq >> rm.IRQ_SLIP & 1, "IRQ_STATUS.SLIP not set"


@cocotb.test()
async def test_qam64(dut):
    """64-QAM link with the 64-QAM thresholds, quadrant rotation steps, and a
    switch back to 16-QAM ordering mid-stream."""
    env = await link_env(dut, "64-QAM", 1600 * SYMBOLS, order=64, snr_db=26.0,
                         tready=0.9,
                         settings={rm.DEMAP_CTRL: 1, rm.LMS_MSE_ENTER: 0x019E,
                                   rm.LMS_MSE_EXIT: 0x040F})
    await env.cycles(200)
    for rotation in (1, 2, 3, 0):
        await env.apply({rm.DEMAP_CTRL: 1 | rotation << 8})
        await env.cycles(60)
    await env.apply({rm.DEMAP_CTRL: 0})
    await env.cycles(60)
    await env.apply({rm.DEMAP_CTRL: 1})
    await env.cycles(60)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=50)


@cocotb.test()
async def test_hard_reset_under_traffic(dut):
    """i_rst_n alone in mid-traffic, and an APB access in the first cycle after."""
    env = await link_env(dut, "i_rst_n under traffic", 1200 * SYMBOLS, tready=0.9)
    rng = np.random.default_rng(SEED + 30)
    for length in (1, 3):
        await env.cycles(int(rng.integers(80, 140)))
        released = Event()

        def watch(cycle, entry, state={"low": False}):
            if not entry.get("rst_n", 1):
                state["low"] = True
            elif state["low"]:
                state["low"] = False
                released.set()
        env.watchers.append(watch)
        env.queue.extend([{"valid": 1, "data": None, "rst_n": 0}] * length)
        await released.wait()
        env.watchers.remove(watch)
        result = await env.apb.transfer(True, rm.NCO_FREQ, 0, aligned=True)
        env.note_write(env.edge_cycle_now(), rm.NCO_FREQ, 0, 0xF, result.error)
        assert not result.error and result.wait_states == 0, \
            f"APB write after reset: error {result.error}, {result.wait_states} wait states"
        await env.apply(base_settings(stimulus.offset_word(env.link.offset_hz, negate=False)))
    await env.cycles(120)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=50)


@cocotb.test()
async def test_soft_reset_under_traffic(dut):
    """CTRL.SOFT_RST alone in mid-traffic, with TREADY low over it so a
    presented beat must be held, an APPLY during it, and an access right after."""
    env = await link_env(dut, "soft reset under traffic", 1200 * SYMBOLS, tready=0.6)
    rng = np.random.default_rng(SEED + 31)
    await env.cycles(200)
    for hold in (0, 4, 20):
        await env.write(rm.CTRL, 1)
        if hold == 20:
            await env.apply({rm.CPR_CTRL: 0x0903})
        await env.cycles(hold)
        await env.write(rm.CTRL, 0)
        result = await env.write(rm.LMS_MSE_ENTER, 0x0800)
        assert result.wait_states == 0, "soft reset must not stall the APB port"
        await env.cycles(int(rng.integers(60, 120)))
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=50)


# SNAPSHOT AT BOUNDARIES
class SnapshotMonitor:
    """Records o_snap_req of the register unit and the model's o_snap_done
    every cycle, and the model boundaries that held a snapshot together with a
    swap or a guard shift. SNAP_BUSY follows the rule of the register notes."""

    def __init__(self, env):
        self.env = env
        self.request = env.dut.u_regs.o_snap_req
        self.seen = {}
        self.done = {}
        self.commands = []  # access cycles of CMD.SNAPSHOT
        self.shifts = []
        self.landed = {"swap": [], "shift": []}
        env.observers.append(self.observe)

    def observe(self, cycle, entry, rst_n, data):
        self.seen[cycle] = self.env.read_bit(self.request)
        want = self.env.history.get(cycle)
        self.done[cycle] = int(want.bank.snap_done) if want is not None else 0
        events = self.env.model.bank_events.get(cycle - 1, {})
        if events.get("shift"):
            self.shifts.append(cycle - 1)
        if events.get("snap"):
            for kind in ("swap", "shift"):
                if events.get(kind):
                    self.landed[kind].append(cycle - 1)

    def busy(self, last):
        level = {}
        busy = 0
        commands = set(self.commands)
        for cycle in range(min(self.seen), last + 1):
            level[cycle] = busy
            following = busy and not self.done.get(cycle, 0)
            if cycle in commands and not busy:
                following = 1
            busy = int(following)
        return level

    def irq_source(self, first, last):
        level = self.busy(last)
        return int(any(self.done.get(cycle, 0) and level[cycle] for cycle in range(first, last + 1)))

    def request_errors(self):
        last = max(self.seen)
        level = self.busy(last)
        return [(cycle, self.seen[cycle], level[cycle]) for cycle in sorted(self.seen)
                if self.seen[cycle] != level[cycle]]


async def snapshot_command(env, monitor, edge=None):
    """CMD.SNAPSHOT, started just after clock edge ``edge`` when it is given
    so that the access cycle is ``edge + 2``. Returns the access cycle and
    whether SNAP_BUSY was set in it."""
    if edge is None:
        result = await env.apb.transfer(True, rm.CMD, rm.CMD_SNAPSHOT)
    else:
        assert env.edge_cycle_now() <= edge, \
            f"edge {edge} for the snapshot is already past (now {env.edge_cycle_now()})"
        while env.edge_cycle_now() < edge:
            await RisingEdge(env.dut.i_clk)
        result = await env.apb.transfer(True, rm.CMD, rm.CMD_SNAPSHOT, aligned=True)
    cycle = env.edge_cycle_now()
    assert not result.error, "CMD.SNAPSHOT got PSLVERR"
    if edge is not None:
        assert cycle == edge + 2, f"snapshot access in cycle {cycle}, aimed at {edge + 2}"
    busy = monitor.busy(cycle)[cycle]
    monitor.commands.append(cycle)

    # An ignored command must not reach the model, whose tap bank sees only
    # the accepted requests.
    if not busy:
        env.note_write(cycle, rm.CMD, rm.CMD_SNAPSHOT, 0xF, False)
    return cycle, busy


async def snapshot_readback(env, label):
    wrong = []
    for index in range(32):
        await env.write(rm.SNAP_INDEX, index)
        seen = await env.read(rm.SNAP_DATA)
        want = env.model.snapshot_word(index) if index <= 25 else 0
        if seen != want:
            wrong.append((label, index, hex(seen), hex(want)))
    return wrong


async def snapshot_status(env, monitor, since):
    """STATUS.SNAP_BUSY and IRQ_STATUS.SNAP_DONE against the busy rule; the
    IRQ bit is cleared after the read. ``since`` is the cycle of the last clear."""
    status = await env.read(rm.STATUS)
    cycle = env.edge_cycle_now()
    want_busy = monitor.busy(cycle)[cycle]
    irq = await env.read(rm.IRQ_STATUS)
    read = env.edge_cycle_now()
    want_done = monitor.irq_source(since, read - 1)
    clear = None
    if irq:
        await env.write(rm.IRQ_STATUS, irq)
        clear = env.edge_cycle_now()
    wrong = []
    if bool(status & rm.STATUS_SNAP_BUSY) != bool(want_busy):
        wrong.append(f"STATUS.SNAP_BUSY {int(bool(status & rm.STATUS_SNAP_BUSY))} in cycle "
                     f"{cycle}, expected {want_busy}")
    if (irq >> rm.IRQ_SNAP_DONE & 1) != want_done:
        wrong.append(f"IRQ_STATUS.SNAP_DONE {irq >> rm.IRQ_SNAP_DONE & 1} in cycle {read}, "
                     f"expected {want_done}")
    return wrong, clear if clear is not None else since


@cocotb.test()
async def test_snapshot_at_swap(dut):
    """CMD.SNAPSHOT aimed at the block where an apply swaps the banks and at
    the blocks either side of it; the snapshot, SNAP_BUSY and SNAP_DONE
    against the model."""
    env = await link_env(dut, "snapshot at swap", 1500 * SYMBOLS)
    monitor = SnapshotMonitor(env)
    await env.cycles(60)
    assert env.tag_latency is not None, "the apply tag never reached the NCO output"
    rng = np.random.default_rng(SEED + 40)
    wrong = []
    status_errors = []
    since = env.edge_cycle_now()
    bank = 1
    for offset in (-1, 0, 1):
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[eq.CENTRE] = 10.0
        taps += rng.uniform(-0.3, 0.3, eq.TAPS) + 1j * rng.uniform(-0.3, 0.3, eq.TAPS)
        await env.wait_not_busy()
        await env.load_bank(bank, taps, p=offset & 1)
        await env.apply({rm.FFE_CTRL: bank})

        # request in the swap block plus offset
        swap = env.apply_cycle + 1 + env.tag_latency
        await snapshot_command(env, monitor, edge=swap + offset - 3)
        await env.cycles(6)
        errors, since = await snapshot_status(env, monitor, since)
        status_errors += errors
        wrong += await snapshot_readback(env, f"offset {offset}")
        bank ^= 1

    env.background = env.idle_source()
    await env.drain()
    requests = monitor.request_errors()
    dut._log.info(f"snapshots with a swap in the model at cycles {monitor.landed['swap']}")
    env.finish(minimum=20)
    assert env.model.statistics["swaps"] == 3, "the model did not swap at every apply"
    assert monitor.landed["swap"], "no snapshot request fell in the block of a swap"
    assert not requests, f"o_snap_req differs (cycle, seen, expected): {requests[:8]}"
    assert not status_errors, "; ".join(status_errors)
    assert not wrong, f"SNAP_DATA differs (case, index, seen, expected): {wrong}"


@cocotb.test()
async def test_snapshot_at_shift(dut):
    """CMD.SNAPSHOT aimed at the block of a guard shift and at the blocks
    either side, with frozen taps and a long hold-off so the shifts come
    HOLDOFF + 1 cycles apart."""
    holdoff = 200
    env = await link_env(dut, "snapshot at shift", 1500 * SYMBOLS,
                         settings={rm.LMS_CTRL: lms_ctrl(freeze=1, guard=1),
                                   rm.GUARD_CTRL: holdoff << 16 | 64})
    monitor = SnapshotMonitor(env)
    await env.cycles(30)
    since = env.edge_cycle_now()

    # spike seven taps late, so several shifts follow
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[eq.CENTRE + 7] = 10.5
    await env.wait_not_busy()
    await env.load_bank(1, taps, p=0)
    await env.apply({rm.FFE_CTRL: 1})
    for _ in range(400):
        if monitor.shifts:
            break
        await env.cycles(1)
    assert monitor.shifts, "the model made no guard shift"

    wrong = []
    status_errors = []
    for offset in (-1, 0, 1):
        last = monitor.shifts[-1]
        count = len(monitor.shifts)
        await snapshot_command(env, monitor, edge=last + holdoff + 1 + offset - 3)
        await env.cycles(6)
        errors, since = await snapshot_status(env, monitor, since)
        status_errors += errors
        wrong += await snapshot_readback(env, f"offset {offset}")
        for _ in range(holdoff + 10):
            if len(monitor.shifts) > count:
                break
            await env.cycles(1)
        assert len(monitor.shifts) > count, "the model made no further guard shift"

    env.background = env.idle_source()
    await env.drain()
    requests = monitor.request_errors()
    dut._log.info(f"guard shifts in the model at cycles {monitor.shifts}, snapshots with a "
                  f"shift at {monitor.landed['shift']}")
    env.finish(minimum=20)
    assert monitor.landed["shift"], "no snapshot request fell in the block of a guard shift"
    assert not requests, f"o_snap_req differs (cycle, seen, expected): {requests[:8]}"
    assert not status_errors, "; ".join(status_errors)
    assert not wrong, f"SNAP_DATA differs (case, index, seen, expected): {wrong}"


@cocotb.test()
async def test_snapshot_while_busy(dut):
    """CMD.SNAPSHOT written again two and three cycles after an accepted one,
    while SNAP_BUSY is set, with the taps adapting: the second command is
    ignored, and one snapshot and one SNAP_DONE result."""
    env = await link_env(dut, "snapshot while busy", 1200 * SYMBOLS)
    monitor = SnapshotMonitor(env)
    await env.cycles(80)
    since = env.edge_cycle_now()
    wrong = []
    status_errors = []
    ignored = []
    for gap in (2, 3):
        first, busy = await snapshot_command(env, monitor)
        assert not busy, "SNAP_BUSY set before the first command"
        second, busy = await snapshot_command(env, monitor, edge=first + gap - 2)
        ignored.append((second - first, busy))
        await env.cycles(6)
        errors, since = await snapshot_status(env, monitor, since)
        status_errors += errors
        wrong += await snapshot_readback(env, f"gap {gap}")

    # SNAP_BUSY read in the busy window
    first, busy = await snapshot_command(env, monitor)
    errors, since = await snapshot_status(env, monitor, since)
    status_errors += errors
    await env.cycles(6)
    errors, since = await snapshot_status(env, monitor, since)
    status_errors += errors
    wrong += await snapshot_readback(env, "status read")

    env.background = env.idle_source()
    await env.drain()
    requests = monitor.request_errors()
    dut._log.info(f"second commands (gap, ignored): {ignored}")
    env.finish(minimum=20)
    assert all(busy for _, busy in ignored), "a second command fell outside SNAP_BUSY"
    assert not requests, f"o_snap_req differs (cycle, seen, expected): {requests[:8]}"
    assert not status_errors, "; ".join(status_errors)
    assert not wrong, f"SNAP_DATA differs (case, index, seen, expected): {wrong}"
