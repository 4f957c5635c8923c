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
from model import recon
from model import regs as rm
from model import stimulus
from model.fixed import pack_lanes, to_signed

LANES = int(os.environ.get("BQK_LANES", "14"))
LOW_CSPR = int(os.environ.get("BQK_LOW_CSPR", "1"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SHORT = LANES > 28  # the 140-lane runs are shorter
SYMBOLS = LANES // 2
RLANES = 2 * LANES if LOW_CSPR else LANES
PERIOD_PS = 2500
MISMATCH_LOG = 4
CSPR_DB = 6.0 if LOW_CSPR else 10.0

# Registers whose reads depend on when a unit updates them inside a block
# are compared only where a test settles them first.
LOOSE_READS = set(rm.MONITORS) | set(rm.COUNTERS)
COUNTER_NAMES = {
    rm.CLIP_COUNT: "clip",
    rm.FLOOR_COUNT: "floor",
    rm.LOST_VALID_COUNT: "lost",
    rm.DROP_COUNT: "drop",
    rm.SLIP_COUNT: "slip",
    rm.MODE_CHANGE_COUNT: "mode_change",
}


# SETTINGS FROM THE PENDING SET
def recon_settings(shadows):
    config = recon.ReconConfig()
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


def equalizer_settings(shadows):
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
    thresholds_16 = shadows[rm.LMS_K16]
    thresholds_64 = shadows[rm.LMS_K64]
    config.lms.k16_enter = thresholds_16 & 0x3FF
    config.lms.k16_exit = thresholds_16 >> 16 & 0x3FF
    config.lms.k64_enter = thresholds_64 & 0x3FF
    config.lms.k64_exit = thresholds_64 >> 16 & 0x3FF
    config.lms.cm64_stage = shadows[rm.LMS_CM64] & 0x3FF
    config.lms.mse64_enter = shadows[rm.LMS_MSE64] & 0xFFFF
    config.lms.mse64_exit = shadows[rm.LMS_MSE64] >> 16 & 0xFFFF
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
    low = int(round(value_i * 1024)) & 0xFFFF
    high = int(round(value_q * 1024)) & 0xFFFF
    return high << 16 | low


# WHOLE-BLOCK MODEL
class TopModel:
    """The unit models chained as in bqk_top, driven by the port inputs of
    each cycle. The register model supplies the soft reset, the apply tag,
    the pending set and the tap port, so no register state is kept twice."""

    def __init__(self, lanes, low_cspr):
        self.recon = recon.Recon(lanes, low_cspr=bool(low_cspr))
        self.equalizer = eq.Equalizer(lanes)
        self.equalizer.cycle = 1
        self.out = out_model.OutModel(lanes)
        self.regs = rm.RegsModel(lanes, low_cspr, eq.D_LMS)
        self.front = "decim" if low_cspr else "nco"
        self.front_latency = sum(self.recon.latencies.values())
        self.pending_key = None
        self.recon_pending = recon.ReconConfig()
        self.equalizer_pending = eq.EqConfig()

    def regs_inputs(self, port):
        current = self.equalizer.current
        ingress = self.recon.outputs["ingress"]
        carrier = self.recon.outputs["carrier"]
        index = self.regs.plain[rm.SNAP_INDEX]
        return rm.RegsInputs(
            rst_n=port["rst_n"], psel=port["psel"], penable=port["penable"],
            pwrite=port["pwrite"], paddr=port["paddr"], pwdata=port["pwdata"],
            pstrb=port["pstrb"], apply_done=current.demap.apply,
            active_bank=current.bank.active_bank, snap_done=current.bank.snap_done,
            snap_data=self.equalizer.snapshot_word(index) if index <= eq.TAP_INDEX_P else 0,
            clip_count=ingress.extra.get("clip_count", 0),
            floor_count=self.recon.outputs["log"].extra.get("floor_count", 0),
            lost_valid=ingress.extra.get("lost_valid", 0),
            drop=self.out.drop, slip=current.lms.slip, mode_change=current.lms.mode_change,
            tap_sat=current.bank.tap_sat, agc_gain=ingress.extra.get("gain", 0x100),
            carrier_level=carrier.extra.get("level", 0), mse=current.mse.mse,
            snr_db=current.mse.snr_db, cpr_phase=current.cpr.theta,
            dd_mode=current.lms.dd_mode, mode_hold=current.lms.mode_hold,
            cm_stage=current.lms.cm_stage, lms_z2=current.lms.z2_mean, lms_z4=current.lms.z4_mean)

    def step(self, port):
        """One cycle: returns the register outputs, the stream outputs and
        the buffer events of the cycle, then applies its edge."""
        rst_n = port["rst_n"]
        regs_in = self.regs_inputs(port)
        regs_out = self.regs.outputs(regs_in)
        soft = regs_out.soft_rst

        # STREAM
        demap = self.equalizer.current.demap
        out_in = out_model.OutInputs(rst_n=rst_n, soft_rst=soft, valid=demap.valid,
                                     llr=demap.llr, qam64=demap.qam64, disc=demap.swap,
                                     slip=demap.slip, tready=port["tready"])
        stream = self.out.outputs(out_in)
        buffer_events = self.out.step(out_in)

        # PENDING SET
        key = tuple(sorted(self.regs.pending.items()))
        if key != self.pending_key:
            self.pending_key = key
            self.recon_pending = recon_settings(self.regs.pending)
            self.equalizer_pending = equalizer_settings(self.regs.pending)

        # EQUALIZER
        front = self.recon.outputs[self.front]
        data = front.data if front.data is not None else (None, None)
        tap_write = None
        if regs_out.tap_wr:
            tap_write = eq.TapWrite(regs_out.tap_bank, regs_out.tap_index, regs_out.tap_wdata)
        self.equalizer.step(eq.EqCycle(
            rst_n=rst_n, soft_rst=soft, x_valid=front.valid, x_apply=front.apply,
            x_i=data[0], x_q=data[1], pending=self.equalizer_pending,
            tap_write=tap_write, snap_req=regs_out.snap_req))

        # RECONSTRUCTION
        self.recon.step(recon.Cycle(rst_n=rst_n, soft_rst=soft, adc_valid=port["adc_valid"],
                                    adc_data=port["adc_data"], apply=regs_out.apply,
                                    pending=self.recon_pending))

        self.regs.step(regs_in)
        return regs_out, stream, buffer_events, demap


# TESTBENCH
class TopEnv:
    def __init__(self, dut, name, tready=1.0):
        self.dut = dut
        self.name = name
        self.apb = ApbMaster(dut)
        self.model = TopModel(LANES, LOW_CSPR)
        self.rng = np.random.default_rng(SEED + sum(map(ord, name)))
        self.tready = tready
        self.queue = deque()
        self.background = self.idle_source()
        self.cycle = 0
        self.armed = False
        self.accesses = {}
        self.mismatches = []
        self.beats = 0
        self.checked_beats = 0
        self.latencies = []
        self.written = {}
        self.tuser = {"disc": 0, "slip": 0}
        self.last = {"gain": 0x100, "level": 0}
        self.busy_run = 0
        self.busy_runs = []  # cycles with STATUS.APPLY_BUSY set, per apply
        self.watchers = []
        self.cycle_event = Event()
        self.started = time.monotonic()
        self.stopped = False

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
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_adc_valid.value = 0
        self.dut.i_adc_data.value = 0
        self.dut.i_tready.value = 1
        await RisingEdge(self.dut.i_clk)
        self.reference = get_sim_time("ps")
        cocotb.start_soon(self.clock_loop())

    def edge_cycle_now(self):
        """Number of the cycle that the edge just passed has ended."""
        return round((get_sim_time("ps") - self.reference) / PERIOD_PS)

    @staticmethod
    def sample(handle):
        value = handle.value
        if not value.is_resolvable:
            return None
        return int(value)

    async def clock_loop(self):
        dut = self.dut
        self.cycle = 1
        while not self.stopped:
            c = self.cycle
            entry = dict(self.queue.popleft() if self.queue else next(self.background))
            rst_n = entry.get("rst_n", 1)
            data = entry.get("data")
            data = np.zeros(LANES, dtype=np.int64) if data is None else np.asarray(data)
            if callable(self.tready):
                ready = int(self.tready(c))
            else:
                ready = 1 if self.tready >= 1.0 else int(self.rng.random() < self.tready)
            dut.i_rst_n.value = rst_n
            dut.i_adc_valid.value = entry["valid"]
            dut.i_adc_data.value = pack_lanes(data, 8)
            dut.i_tready.value = ready
            for watcher in list(self.watchers):
                watcher(c, entry)

            await ReadOnly()
            port = {"rst_n": rst_n, "adc_valid": entry["valid"], "adc_data": data,
                    "tready": ready}
            for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
                port[name] = self.sample(getattr(dut, "i_" + name)) or 0
            busy = self.model.regs.apply_busy
            regs_out, stream, events, demap = self.model.step(port)
            if busy:
                self.busy_run += 1
            elif self.busy_run:
                self.busy_runs.append(self.busy_run)
                self.busy_run = 0
            if self.armed:
                self.compare(c, regs_out, stream)
                self.account(c, ready, events, demap)
            if regs_out.access:
                self.accesses[c] = (bool(port["pwrite"]), port["paddr"] & 0xFFC,
                                    regs_out.prdata, regs_out.pslverr)
                self.accesses.pop(c - 200, None)
            if not rst_n:
                self.armed = True
            await RisingEdge(dut.i_clk)
            self.cycle = c + 1
            self.cycle_event.set()
            self.cycle_event = Event()

    # COMPARISON
    def mismatch(self, cycle, text):
        self.mismatches.append((cycle, text))
        if len(self.mismatches) <= MISMATCH_LOG:
            self.dut._log.error(f"{self.name}: cycle {cycle}: {text}")

    def compare(self, c, regs_out, stream):
        dut = self.dut
        tvalid = self.sample(dut.o_tvalid)
        if tvalid != stream.tvalid:
            self.mismatch(c, f"o_tvalid {tvalid} expected {stream.tvalid}")
        elif stream.tvalid:
            wrong = []
            for port, want in (("o_tdata", stream.tdata), ("o_tkeep", stream.tkeep),
                               ("o_tuser", stream.tuser), ("o_tlast", 1)):
                seen = self.sample(getattr(dut, port))
                if seen is None:
                    wrong.append(f"{port} has unknown bits")
                elif seen != want and port == "o_tdata":
                    bit = ((seen ^ want) & -(seen ^ want)).bit_length() - 1
                    width = 30 if stream.head.qam64 else 20
                    symbol, llr = bit // width, bit % width // 5
                    wrong.append(f"o_tdata first differs in LLR {llr} of symbol {symbol}: seen "
                                 f"{to_signed(seen >> (5 * (bit // 5)), 5)} expected "
                                 f"{to_signed(want >> (5 * (bit // 5)), 5)}")
                elif seen != want:
                    wrong.append(f"{port} seen 0x{seen:x} expected 0x{want:x}")
            if wrong:
                block = self.written.get(stream.head.number)
                self.mismatch(c, f"beat of FFE block {block}: " + ", ".join(wrong))
            self.checked_beats += 1
        irq = self.sample(dut.o_irq)
        if irq != regs_out.irq:
            self.mismatch(c, f"o_irq {irq} expected {regs_out.irq}")
        pready = self.sample(dut.o_pready)
        if pready != regs_out.pready:
            self.mismatch(c, f"o_pready {pready} expected {regs_out.pready}")
        if regs_out.access:
            error = self.sample(dut.o_pslverr)
            if error != regs_out.pslverr:
                self.mismatch(c, f"o_pslverr {error} expected {regs_out.pslverr} "
                                 f"at 0x{self.sample(dut.i_paddr) or 0:03x}")

    def account(self, c, ready, events, demap):
        outputs = self.model.recon.outputs
        if outputs["ingress"].valid:
            self.last["gain"] = outputs["ingress"].extra["gain"]
        if outputs["carrier"].valid:
            self.last["level"] = outputs["carrier"].extra["level"]
        if events.written is not None:
            self.written[events.written.number] = demap.block
        if events.accepted is not None:
            self.beats += 1
            self.tuser["disc"] += events.accepted.disc
            self.tuser["slip"] += events.accepted.slip
            block = self.written.pop(events.accepted.number, None)
            if block is not None and ready:
                self.latencies.append(c - block + self.model.front_latency)

    # TIME
    async def cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await self.cycle_event.wait()

    async def drain(self, extra=None):
        await self.cycles(extra or self.model.front_latency + 40)

    async def reset(self, cycles=4):
        self.queue.extend([{"valid": 0, "data": None, "rst_n": 0}] * cycles)
        await self.cycles(cycles + 2)

    # REGISTER ACCESS
    def access_at(self, cycle):
        return self.accesses.get(cycle)

    async def write(self, address, data, strobe=0xF, aligned=False):
        return await self.apb.write(address, data, strobe, aligned=aligned)

    async def read(self, address, strict=None):
        """Read through APB and compare with the register model; monitors and
        counters are compared only with ``strict``."""
        data = await self.apb.read(address)
        access = self.access_at(self.edge_cycle_now())
        if strict is None:
            strict = (address & 0xFFC) not in LOOSE_READS
        if access is None:
            self.mismatch(self.cycle, f"read of 0x{address:03x} not seen by the model")
        elif strict and data != access[2]:
            self.mismatch(self.cycle, f"read of 0x{address:03x}: 0x{data:08x}, "
                                      f"model 0x{access[2]:08x}")
        return data

    async def wait_not_busy(self, limit=400):
        for _ in range(limit):
            if not await self.read(rm.STATUS) & rm.STATUS_APPLY_BUSY:
                return
        raise AssertionError("STATUS.APPLY_BUSY stayed set")

    async def apply(self, settings):
        await self.wait_not_busy()
        for address, value in settings.items():
            await self.write(address, value)
        await self.write(rm.CMD, rm.CMD_APPLY)

    async def tap_write(self, bank, index, data):
        await self.write(rm.TAP_INDEX, bank << 8 | index)
        result = await self.apb.transfer(True, rm.TAP_WDATA, data)
        return not result.error

    async def load_bank(self, bank, taps, p=0):
        await self.wait_not_busy()
        for index in range(eq.TAPS):
            accepted = await self.tap_write(bank, index, tap_word(taps[index].real,
                                                                  taps[index].imag))
            assert accepted, f"tap write to bank {bank} index {index} refused"
        assert await self.tap_write(bank, eq.TAP_INDEX_P, p), "write of p refused"

    async def check_monitors(self):
        """AGC_GAIN and CARRIER_EST against the gain and level in use, which
        an idle pipeline no longer changes."""
        gain = await self.read(rm.AGC_GAIN, strict=False)
        level = await self.read(rm.CARRIER_EST, strict=False)
        want = (self.model.recon.ingress.gain(), self.model.recon.carrier.level() & 0x3FF)
        self.dut._log.info(f"{self.name}: AGC_GAIN 0x{gain:03x}, CARRIER_EST 0x{level:03x}, "
                           f"model in use 0x{want[0]:03x}, 0x{want[1]:03x}, on the last valid "
                           f"block 0x{self.last['gain']:03x}, 0x{self.last['level'] & 0x3FF:03x}")
        assert (gain, level) == want, "AGC_GAIN or CARRIER_EST differs from the model"

    async def check_counters(self, names=None):
        """Counters against the register model; the pipeline must be idle."""
        seen, want = {}, {}
        for address, name in COUNTER_NAMES.items():
            if names is not None and name not in names:
                continue
            seen[name] = await self.read(address, strict=True)
            want[name] = self.model.regs.counters[address]
        self.dut._log.info(f"{self.name}: counters {seen}, model {want}")
        assert seen == want, f"counters {seen}, model {want}"
        return seen

    # RESULT
    def finish(self, minimum=20):
        self.stopped = True
        seconds = time.monotonic() - self.started
        statistics = {key: value for key, value in self.model.equalizer.statistics.items()
                      if value}
        self.dut._log.info(
            f"{self.name}: cycles {self.cycle}, beats {self.beats} ({self.checked_beats} "
            f"compared), TUSER {self.tuser}, model {statistics}, ADC-to-beat latencies "
            f"{sorted(set(self.latencies))}, mismatches {len(self.mismatches)}, "
            f"{seconds:.1f} s wall")
        assert not self.mismatches, (f"{len(self.mismatches)} mismatches, first at cycle "
                                     f"{self.mismatches[0][0]}: {self.mismatches[0][1]}")
        assert self.checked_beats >= minimum, f"only {self.checked_beats} beats compared"


# STIMULUS
def link_codes(rng, symbols, **options):
    options.setdefault("cspr_db", CSPR_DB)
    return stimulus.make_link(rng, symbols, stimulus.LinkConfig(**options))


def base_settings(link_word, gain=0x400):
    return {
        rm.AGC_CTRL: 0x02 | 0x80,
        rm.AGC_GAIN_SET: gain,
        rm.CARRIER_CTRL: rm.CARRIER_LOOP_SHIFT_MIN << 4,
        rm.NCO_FREQ: link_word,
    }


async def link_env(dut, name, symbols, tready=1.0, settings=None, valid_probability=1.0,
                   **options):
    env = TopEnv(dut, name, tready=tready)
    await env.start()
    await env.reset()
    link = link_codes(env.rng, symbols, **options)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes, valid_probability)
    first = base_settings(env.word)
    first.update(settings or {})
    await env.apply(first)
    return env


# TESTS
@cocotb.test()
async def test_traffic(dut):
    """Link traffic with random TREADY and ADC gaps, loop settings and LMS
    modes changed mid-stream; every beat against the model, counters and
    monitors at the end."""
    cycles = 1000 if SHORT else 3200
    env = await link_env(dut, "traffic", cycles * SYMBOLS + 2000, tready=0.8,
                         valid_probability=0.995)
    await env.write(rm.IRQ_ENABLE, 0x7F)
    await env.cycles(cycles // 4)

    # AGC tracking at the smallest loop shift, written below it
    await env.apply({rm.CPR_CTRL: 0x0903, rm.MSE_CTRL: 4, rm.AGC_CTRL: 0x10,
                     rm.LMS_CTRL: lms_ctrl(step_k=8, force=1)})
    shadow = await env.read(rm.AGC_CTRL)
    assert shadow == rm.AGC_LOOP_SHIFT_MIN << 4, f"AGC_CTRL read 0x{shadow:02x} after a clamp"
    await env.cycles(cycles // 4)

    # automatic switch to decision-directed mode
    await env.apply({rm.CPR_CTRL: 0x0A04, rm.MSE_CTRL: 6, rm.CARRIER_CTRL: 0x30,
                     rm.LMS_CTRL: lms_ctrl(step_k=11), rm.LMS_MSE_ENTER: 0xFFF0,
                     rm.LMS_MSE_EXIT: 0xFFFF})
    await env.cycles(cycles // 4)
    await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=11, force=1)})
    await env.cycles(cycles // 4)
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()
    await env.check_monitors()
    assert counts["mode_change"] >= 2, "the LMS did not change mode both ways"
    env.finish(minimum=100)


@cocotb.test()
async def test_latency(dut):
    """ADC-to-o_tdata latency with TREADY held high, one fixed number."""
    env = await link_env(dut, "latency", 400 * SYMBOLS)
    await env.cycles(100)

    # STATUS is polled back to back and compared with the model in every
    # read, once from each cycle parity, so the cycle APPLY_BUSY clears is
    # read in one of the two applies
    for offset in (0, 1):
        await env.cycles(1 + offset)
        await env.apply({rm.MSE_CTRL: 6})
        await env.wait_not_busy()
    await env.cycles(50)
    env.background = env.idle_source()
    await env.drain()
    seen = sorted(set(env.latencies))
    build = "low-CSPR" if LOW_CSPR else "2-sps"
    dut._log.info(f"{build} build, {LANES} lanes: ADC port to o_tdata {seen} cycles with "
                  f"TREADY high, ADC port to FFE input {env.model.front_latency} cycles, "
                  f"APPLY_BUSY high for {sorted(set(env.busy_runs))} cycles")
    env.finish(minimum=50)
    assert len(seen) == 1, f"latency is not fixed: {seen}"
    expected = out_model.top_latency(LANES, LOW_CSPR)
    assert seen == [expected], f"ADC-to-o_tdata latency {seen}, specified {expected}"


async def pulse_rst_n(env, length, setup_in_reset):
    """Hold i_rst_n low for ``length`` cycles under traffic and make an APB
    write whose access phase is in the first or second cycle after it."""
    released = Event()

    def watch(cycle, entry, state={"low": False}):
        if not entry.get("rst_n", 1):
            state["low"] = True
        elif state["low"]:
            state["low"] = False
            released.set()
    env.watchers.append(watch)
    blocks = stimulus.blocks(env.link.codes, LANES)
    env.queue.extend([{"valid": 1, "data": blocks[0], "rst_n": 0}] * length)
    if setup_in_reset:
        # setup phase in the last reset cycle, access phase in the first
        # cycle after it, which takes one wait state
        while env.queue:
            await env.cycle_event.wait()
        waits = 1
    else:
        await released.wait()
        waits = 0
    result = await env.apb.transfer(True, rm.NCO_FREQ, env.word, aligned=True)
    env.watchers.remove(watch)
    return result, waits


@cocotb.test()
async def test_hard_reset_under_traffic(dut):
    """i_rst_n alone in mid-traffic with stale history in every window, and
    an APB write in the first cycle after each pulse."""
    env = await link_env(dut, "i_rst_n under traffic", 1200 * SYMBOLS, tready=0.9)
    rng = np.random.default_rng(SEED + 30)
    for length, setup_in_reset in ((1, False), (3, True), (2, False)):
        await env.cycles(int(rng.integers(60, 120)))
        result, waits = await pulse_rst_n(env, length, setup_in_reset)
        dut._log.info(f"write after a {length}-cycle i_rst_n: error {int(result.error)}, "
                      f"{result.wait_states} wait states")
        assert not result.error and result.wait_states == waits, (
            f"APB write after i_rst_n: error {result.error}, {result.wait_states} wait "
            f"states, {waits} expected")
        readback = await env.read(rm.NCO_FREQ)
        assert readback == env.word, f"NCO_FREQ read back 0x{readback:08x}"
        await env.apply(base_settings(env.word))
    await env.cycles(120)
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    env.finish(minimum=100)


@cocotb.test()
async def test_soft_reset_under_traffic(dut):
    """CTRL.SOFT_RST alone in mid-traffic with TREADY random and the AGC
    tracking, an APPLY of loop settings during it, and an APB write set up in
    the first cycle after it ends."""
    env = await link_env(dut, "soft reset under traffic", 1200 * SYMBOLS, tready=0.6,
                         settings={rm.AGC_CTRL: 0x50})
    rng = np.random.default_rng(SEED + 31)
    await env.cycles(120)
    for hold in (0, 4, 40):
        await env.write(rm.CTRL, 1)
        if hold == 40:
            # the tag reaches both loops before the soft reset ends
            await env.apply({rm.CPR_CTRL: 0x0903, rm.NCO_FREQ: env.word ^ 0x2000,
                             rm.AGC_CTRL: 0x41, rm.CARRIER_CTRL: 0x32,
                             rm.CARRIER_SET: 0x070})
        await env.cycles(hold)
        await env.write(rm.CTRL, 0)
        result = await env.write(rm.LMS_MSE_ENTER, 0x0800)
        assert result.wait_states == 0, "a soft reset must not stall the APB port"
        status = await env.read(rm.STATUS)
        assert not status & rm.STATUS_SOFT_RST, "STATUS.SOFT_RST still set"
        await env.cycles(int(rng.integers(60, 120)))
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    env.finish(minimum=100)


@cocotb.test()
async def test_adc_gaps(dut):
    """Gaps in i_adc_valid of one cycle and longer, so the interpolator,
    Hilbert and decimator windows hold stale samples; each gap counts once."""
    env = await link_env(dut, "ADC gaps", 1000 * SYMBOLS, tready=0.95)
    rng = np.random.default_rng(SEED + 32)
    await env.cycles(60)
    blocks = stimulus.blocks(env.link.codes, LANES)
    gaps = (1, 2, 1, 9, 1, 3, 25, 1)
    for gap in gaps:
        env.queue.extend([{"valid": 0, "data": blocks[3]}] * gap)
        await env.cycles(gap + int(rng.integers(2, 24)))
    await env.cycles(40)
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()
    assert counts["lost"] == len(gaps) + 1, f"LOST_VALID_COUNT {counts['lost']}"
    env.finish(minimum=100)


@cocotb.test()
async def test_floor(dut):
    """Dark level above the codes, so that input and interpolated intensities
    reach zero and below; floor hits counted over every reconstruction lane."""
    rng = np.random.default_rng(SEED + 33)
    env = TopEnv(dut, "floor", tready=0.9)
    await env.start()
    await env.reset()
    link = link_codes(rng, 800 * SYMBOLS, adc_scale=20.0, snr_db=12.0)
    env.link = link
    env.background = env.stream_source(link.codes)
    cover = {"input at or below 0": 0, "interpolated at or below 0": 0,
             "interpolated clamped": 0}

    def watch(cycle, entry):
        outputs = env.model.recon.outputs
        source = outputs["interp" if LOW_CSPR else "ingress"]
        if source.valid and source.data is not None:
            values = np.asarray(source.data)
            inputs = values[0::2] if LOW_CSPR else values
            cover["input at or below 0"] += int(np.sum(inputs <= 0))
            if LOW_CSPR:
                cover["interpolated at or below 0"] += int(np.sum(values[1::2] <= 0))
                floor = max(env.model.recon.log.floor, 1)
                cover["interpolated clamped"] += int(np.sum(values[1::2] <= floor))
    env.watchers.append(watch)
    await env.apply({rm.AGC_CTRL: 0x92, rm.AGC_GAIN_SET: 0x800, rm.DARK_LEVEL: 18,
                     rm.LOG_FLOOR: 1, rm.NCO_FREQ: stimulus.offset_word(link.offset_hz,
                                                                          negate=False)})
    await env.cycles(60)
    for floor in (0, 64, 2047, 300, 1):
        await env.apply({rm.LOG_FLOOR: floor, rm.DARK_LEVEL: int(rng.integers(10, 40))})
        await env.cycles(50)
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()
    dut._log.info(f"intensity cover {cover}")
    assert counts["floor"] > 0, "no sample reached the floor"
    missing = [name for name, count in cover.items()
               if not count and (LOW_CSPR or name.startswith("input"))]
    assert not missing, f"intensity cases not reached: {missing}"
    env.finish(minimum=50)


def seam_codes(count, gain):
    """Smoothed log steps around the block seams, as ADC codes for the given
    gain (4.8), that drive the phase through half a turn at the seam.

    The interpolator widens every step to at least two reconstruction
    samples, so the steps are sharper and taller than a 2-sps build needs and
    their positions sweep 8 samples to either side of the seam."""
    codes = []
    low, high = -3.0, 1.0
    widths = (0.5, 0.75, 1.0)
    for block in range(count):
        width = widths[block % len(widths)]
        offset = block % 17 - 8
        index = np.arange(4 * LANES) - 2 * LANES - offset
        level = low + (high - low) / (1 + np.exp(-index / width))
        if block % 2:
            level = level[::-1]
        intensity = 256 * np.exp(2 * level)
        codes.append(np.clip(np.round(intensity * 256 / gain), 0, 255))
    return np.concatenate(codes).astype(np.int64)


@cocotb.test()
async def test_phase_wrap_at_seam(dut):
    """Log steps at the block seam that take the Hilbert phase through half a
    turn between lane RLANES-1 of one block and lane 0 of the next."""
    env = TopEnv(dut, "phase wrap at the seam", tready=0.9)
    await env.start()
    await env.reset()
    gain = 0x800
    count = 34 if SHORT else 60
    env.background = env.stream_source(seam_codes(count, gain))
    crossings = []
    last = {}

    def watch(cycle, entry):
        phase = env.model.recon.outputs["hilbert"]
        if phase.valid:
            if last.get("cycle") == cycle - 1:
                before, after = int(last["data"][RLANES - 1]), int(phase.data[0])
                if abs(before - 2048) < 1024 and abs(after - 2048) < 1024 and \
                        (before < 2048) != (after < 2048):
                    crossings.append(cycle)
            last["cycle"], last["data"] = cycle, phase.data
    env.watchers.append(watch)
    # The seam steps pass through intensities that the reset floor would clamp
    await env.apply({rm.AGC_CTRL: 0x92, rm.AGC_GAIN_SET: gain, rm.LOG_FLOOR: 1})
    await env.cycles(count * 4 + 40)
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    dut._log.info(f"half-turn crossings from lane {RLANES - 1} to lane 0: {len(crossings)}")
    assert crossings, "the stimulus did not cross half a turn at the seam"
    env.finish(minimum=20)


@cocotb.test()
async def test_nco_word_change(dut):
    """NCO word changes mid-stream through a shadow write and CMD.APPLY."""
    env = await link_env(dut, "NCO word change", 900 * SYMBOLS, tready=0.9)
    rng = np.random.default_rng(SEED + 34)
    await env.cycles(40)
    for change in range(4 if SHORT else 8):
        await env.cycles(int(rng.integers(5, 40)))
        word = int(rng.integers(0, 1 << 32)) if change % 2 else env.word
        await env.apply({rm.NCO_FREQ: word})
    await env.cycles(60)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=100)


@cocotb.test()
async def test_bank_swap_and_slip(dut):
    """A preloaded bank swapped in with the discontinuity bit, then guard
    shifts from off-centre spikes in the four (s, p) cases; TUSER slip bits,
    SLIP_COUNT and IRQ_STATUS.SLIP."""
    env = await link_env(dut, "bank swap and slip", 1500 * SYMBOLS, tready=0.9)
    await env.cycles(40)

    # swap with the LMS running
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[eq.CENTRE] = 10.0
    taps += env.rng.uniform(-0.3, 0.3, eq.TAPS) + 1j * env.rng.uniform(-0.3, 0.3, eq.TAPS)
    await env.load_bank(1, taps, p=1)
    disc = env.tuser["disc"]
    await env.apply({rm.FFE_CTRL: 1})
    await env.wait_not_busy()
    await env.cycles(40)
    status = await env.read(rm.STATUS)
    assert status & rm.STATUS_ACTIVE_BANK, "STATUS.ACTIVE_BANK did not follow BANK_SEL"
    assert env.model.equalizer.statistics["swaps"] == 1, "the model saw no swap"
    assert env.tuser["disc"] > disc, "no discontinuity bit after the swap"

    # guard shifts with frozen taps
    await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1, guard=1),
                     rm.GUARD_CTRL: eq.D_LMS << 16 | 64})
    bank = 0
    statistics = env.model.equalizer.statistics
    for position, p in ((eq.CENTRE + 2, 0), (eq.CENTRE + 2, 1), (eq.CENTRE - 2, 0),
                        (eq.CENTRE - 2, 1)):
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[position] = 10.5
        await env.load_bank(bank, taps, p=p)
        shifts = statistics["shifts"]
        await env.apply({rm.FFE_CTRL: bank})
        await env.wait_not_busy()
        await env.cycles(70)
        assert statistics["shifts"] > shifts, f"no guard shift from a spike at {position}"
        bank ^= 1
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()
    irq = await env.read(rm.IRQ_STATUS)
    dut._log.info(f"slips {counts['slip']}, TUSER slip bits {env.tuser['slip']}, "
                  f"IRQ_STATUS 0x{irq:02x}")
    assert counts["slip"] >= 2, "fewer than two slips in the four cases"
    assert env.tuser["slip"] == counts["slip"], "TUSER slip bits differ from SLIP_COUNT"
    assert irq >> rm.IRQ_SLIP & 1, "IRQ_STATUS.SLIP not set"
    env.finish(minimum=100)


@cocotb.test()
async def test_rails(dut):
    """Rail codes with a large gain saturate the interpolator's odd phase,
    and a carrier override with an NCO tone drives the decimator past full
    scale; clips, floor hits and every beat against the model."""
    env = TopEnv(dut, "rails", tready=0.9)
    await env.start()
    await env.reset()

    # random codes, a third of them at a rail, around a dark level of 128
    count = (120 if SHORT else 400) * LANES
    codes = env.rng.integers(0, 256, count)
    rails = env.rng.random(count) < 0.33
    codes[rails] = env.rng.choice([0, 255], int(rails.sum()))
    env.background = env.stream_source(codes)
    await env.apply({rm.AGC_CTRL: 0x92, rm.AGC_GAIN_SET: 0xFFF, rm.DARK_LEVEL: 128,
                     rm.LOG_FLOOR: 40})
    await env.cycles(count // LANES)

    # a constant field of 1.0 with the carrier set to -4.0 puts I at +511,
    # and an NCO tone of about 0.3 rad per reconstruction sample then peaks
    # above full scale in the decimator's passband ripple
    env.background = env.stream_source(np.full(LANES, 128))
    tone = int(round(0.3 / (2 * np.pi) * (RLANES // LANES) * 2 ** 32))
    await env.apply({rm.AGC_CTRL: 0x92, rm.AGC_GAIN_SET: 0x200, rm.DARK_LEVEL: 0,
                     rm.CARRIER_CTRL: 0x72, rm.CARRIER_SET: 0x200, rm.NCO_FREQ: tone})
    await env.cycles(120)
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()
    saturated = {unit: getattr(env.model.recon, unit).saturated
                 for unit in ("interp", "decim") if getattr(env.model.recon, unit)}
    dut._log.info(f"samples saturated by the half-band outputs: {saturated}")
    assert counts["clip"] > 0 and counts["floor"] > 0, "no clip or floor hit"
    missing = [unit for unit, value in saturated.items() if not value]
    assert not missing, f"no saturation reached in {missing}"
    env.finish(minimum=50)
