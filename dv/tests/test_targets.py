import os
import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from apb import ApbMaster
from model import float_rx, stimulus, targets
from model import out as out_model
from model import regs as rm

LANES = int(os.environ.get("BQK_LANES", "140"))
LOW_CSPR = int(os.environ.get("BQK_LOW_CSPR", "0"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SYMBOLS = LANES // 2
RLANES = 2 * LANES if LOW_CSPR else LANES
PERIOD_PS = 2500
RESULTS = Path("targets.tsv")

# REQUIREMENTS
LATENCY_LIMIT = 64  # cycles, ADC to LLR, 2-sps build only
THROUGHPUT_CYCLES = 10_000
ACCURACY_BOUND_DB = 0.5
ACCURACY_CSPR_DB = 6.0 if LOW_CSPR else 10.0
CONVERGENCE_SYMBOLS = 30_000
CONVERGENCE_BOUND_DB = 1.0

# STREAM FLAGS
TUSER_DISC = 1
TUSER_SLIP = 2


def lms_ctrl(step_k=10, freeze=0, force_mode=0, guard_en=0, leak_shift=0):
    return step_k | freeze << 8 | force_mode << 9 | guard_en << 12 | leak_shift << 16


def record_result(test, quantity, measured, requirement, unit, passed):
    """One line of the results file in the suite's build folder."""
    new = not RESULTS.exists()
    with RESULTS.open("a") as results:
        if new:
            results.write("test\tquantity\tmeasured\trequirement\tunit\tresult\n")
        results.write(f"{test}\t{quantity}\t{measured}\t{requirement}\t{unit}\t"
                      f"{'pass' if passed else 'FAIL'}\n")


class TopEnv:
    """Clock, ADC driver, output monitor and register access for bqk_top."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.apb = ApbMaster(dut)
        self.words = []
        self.position = 0
        self.valid = 0
        self.cycle = 0
        self.start_ps = None
        self.first_adc_cycle = None
        self.tvalid = []  # o_tvalid of every cycle
        self.tuser = {}  # o_tuser of every beat
        self.probes = {}  # name -> (handle, valid handle, list of (cycle, word))
        self.flags = {}  # name -> (handle, list of cycles with the flag high)
        self.started = time.monotonic()
        self.stopped = False

    def log(self, text):
        self.dut._log.info(f"{self.name} [{time.monotonic() - self.started:.1f} s]: {text}")

    # CLOCK AND DRIVER
    async def start(self, words):
        self.words = words
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_adc_valid.value = 0
        self.dut.i_adc_data.value = 0
        self.dut.i_tready.value = 1
        await RisingEdge(self.dut.i_clk)
        self.start_ps = get_sim_time("ps")
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.valid = 1
        cocotb.start_soon(self.clock_loop())
        await RisingEdge(self.dut.i_clk)

    def cycle_now(self):
        return round((get_sim_time("ps") - self.start_ps) / PERIOD_PS)

    async def clock_loop(self):
        dut = self.dut
        while not self.stopped:
            cycle = self.cycle_now()
            self.cycle = cycle
            if self.valid:
                if self.first_adc_cycle is None:
                    self.first_adc_cycle = cycle
                dut.i_adc_data.value = self.words[self.position % len(self.words)]
                self.position += 1
            dut.i_adc_valid.value = self.valid
            await ReadOnly()
            tvalid = dut.o_tvalid.value
            beat = int(tvalid) if tvalid.is_resolvable else 0
            self.tvalid.append((cycle, beat))
            if beat:
                self.tuser[cycle] = int(dut.o_tuser.value)
            for handle, valid, records in self.probes.values():
                if valid.value.is_resolvable and int(valid.value):
                    records.append((cycle, handle.value.to_unsigned()))
            for handle, cycles in self.flags.values():
                if handle.value.is_resolvable and int(handle.value):
                    cycles.append(cycle)
            await RisingEdge(dut.i_clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    # PROBES
    def probe(self, name, handle, valid):
        self.probes[name] = (handle, valid, [])

    def stop_probe(self, name):
        return self.probes.pop(name)[2]

    def flag(self, name, handle):
        self.flags[name] = (handle, [])

    # REGISTERS
    async def write(self, address, data):
        await self.apb.write(address, data)
        return self.cycle_now()

    async def read(self, address):
        return await self.apb.read(address)

    async def wait_not_busy(self, limit=200):
        for _ in range(limit):
            if not await self.read(rm.STATUS) & rm.STATUS_APPLY_BUSY:
                return
        raise AssertionError("STATUS.APPLY_BUSY stayed set")

    async def apply(self, settings):
        """Write shadows and APPLY; returns the cycle of the tagged ADC slot."""
        await self.wait_not_busy()
        for address, value in settings.items():
            await self.write(address, value)
        # The tag joins the slot presented in the cycle after the APPLY
        # access, which is the cycle that starts at the edge the write ends on.
        return await self.write(rm.CMD, rm.CMD_APPLY)

    async def load_bank(self, bank, taps, p):
        await self.wait_not_busy()
        for index, word in enumerate(targets.tap_words(taps)):
            await self.write(rm.TAP_INDEX, index | bank << 8)
            await self.write(rm.TAP_WDATA, word)
        await self.write(rm.TAP_INDEX, targets.TAPS | bank << 8)
        await self.write(rm.TAP_WDATA, p)

    def finish(self):
        self.stopped = True
        return time.monotonic() - self.started


def base_settings(word, codes, carrier_shift=3):
    """Gain override to the table scale, NCO at the link offset.

    The NCO rotates by exp(-j 2 pi F n), so its word is the offset itself,
    while the float receiver takes the negated word.
    """
    gain = int(round(256 * 256 / np.mean(codes)))
    return {
        rm.AGC_CTRL: 0x82,
        rm.AGC_GAIN_SET: gain,
        rm.CARRIER_CTRL: carrier_shift << 4,
        rm.NCO_FREQ: (-word) % (1 << 32),
    }


def make_codes(rng, symbols, delay=0.0, **options):
    link = stimulus.make_link(rng, symbols, stimulus.LinkConfig(**options))
    codes = link.codes
    if delay:
        delayed = targets.fractional_delay(link.intensity, delay)
        codes = stimulus.quantize(delayed, link.config.adc_scale, link.config.dark_level)
    return link, codes


def float_receiver(codes, word, fir=None, floor=1e-6):
    """Float receiver of the build under test on ADC codes."""
    intensity = targets.float_intensity(codes)
    if not LOW_CSPR:
        return float_rx.receive(intensity, word, floor=floor, fir=fir)
    interpolator, decimator = targets.upsampler_filters()
    return float_rx.receive_upsampled(intensity, word, interpolator, decimator, floor=floor,
                                      fir=fir)


async def measure_alignment(env, codes, word, fir, blocks=24, floor=1e-6):
    """Offset of the DUT baseband against the float baseband.

    Returns (offset, gain, field error in dB): DUT sample n of the block at the
    FFE input in cycle c is float sample offset + LANES * (c - c_first) + n,
    where c_first is the cycle of the first recorded block. The low-CSPR
    build is probed at the LMS sample input, after the decimator.
    """
    dut = env.dut
    if LOW_CSPR:
        ffe_input = (dut.u_lms.i_x_i, dut.u_lms.i_x_q, dut.u_lms.i_x_valid)
    else:
        ffe_input = (dut.u_nco.o_i, dut.u_nco.o_q, dut.u_nco.o_valid)
    env.probe("nco_i", ffe_input[0], ffe_input[2])
    env.probe("nco_q", ffe_input[1], ffe_input[2])
    env.probe("field_i", dut.u_field.o_i, dut.u_field.o_valid)
    env.probe("field_q", dut.u_field.o_q, dut.u_field.o_valid)
    await env.cycles(blocks + 2)
    records = {name: env.stop_probe(name) for name in ("nco_i", "nco_q", "field_i", "field_q")}
    received = float_receiver(codes, word, fir, floor)

    def stream(name_i, name_q, lanes):
        cycles = [cycle for cycle, _ in records[name_i]]
        assert cycles and cycles[-1] - cycles[0] == len(cycles) - 1, "probe blocks not consecutive"
        i = targets.unpack_words([word for _, word in records[name_i]], lanes, 10)
        q = targets.unpack_words([word for _, word in records[name_q]], lanes, 10)
        return cycles[0], (i + 1j * q).ravel() / targets.FIELD_SCALE

    first, baseband = stream("nco_i", "nco_q", LANES)
    offset, gain = targets.find_lag(baseband, received["baseband"])
    _, field = stream("field_i", "field_q", RLANES)
    field_offset, field_gain = targets.find_lag(field, received["field"])
    reference = received["field"][field_offset:field_offset + field.size]
    field_error = float_rx.error_db(field, reference)
    expected = gain * received["baseband"][offset:offset + baseband.size]
    env.log(f"baseband offset {offset} (block cycle {first}), gain {abs(gain):.3f} at "
            f"{np.degrees(np.angle(gain)):.1f} deg, baseband error "
            f"{float_rx.error_db(baseband, expected):.1f} dB; field offset {field_offset}, "
            f"field error {field_error:.1f} dB")
    return first, offset, gain, field_error


def float_taps_for_dut(taps, delay, gain, offset):
    """Float taps and decision delay as DUT taps and window phase p."""
    dut_taps = np.sqrt(10.0) * taps / gain
    p = (delay - offset) % 2
    return dut_taps, p


def cpr_symbols(records_i, records_q):
    """Phase tracker output blocks in constellation units, with their cycles."""
    cycles = np.array([cycle for cycle, _ in records_i])
    i = targets.unpack_words([word for _, word in records_i], SYMBOLS, 12)
    q = targets.unpack_words([word for _, word in records_q], SYMBOLS, 12)
    return cycles, (i + 1j * q) / targets.SOFT_SCALE


async def block_mse(env, link, blocks):
    """Output MSE per block against the transmitted symbols over ``blocks``
    consecutive phase tracker blocks."""
    dut = env.dut
    env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
    env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
    await env.cycles(blocks)
    cycles, z = cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
    assert cycles.size and np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
    lag, _ = targets.find_lag(z.ravel()[:4000], link.symbols)
    reference = np.sqrt(10.0) * link.symbols[lag:lag + z.size]
    return targets.data_mse(z, reference.reshape(z.shape))


# TESTS
FLOOR_LINKS = (("10 dB CSPR", 10.0, 20.0), ("10 dB CSPR no noise", 10.0, 200.0),
               ("6 dB CSPR", 6.0, 20.0))


@cocotb.test()
async def test_reference_floor(dut):
    """Float only: output SNR and decision-directed MSE of the float receivers
    on the reference link, without noise and at 6 dB CSPR, with one step of
    the receiver or the ADC changed per row."""
    started = time.monotonic()
    figures = [targets.floor_figures(SEED + 5, 30_000, cspr_db, snr_db)
               for _, cspr_db, snr_db in FLOOR_LINKS]
    width = max(len(label) for _, label in targets.FLOOR_ROWS)
    lines = [f"{'receiver or ADC, 16-QAM, roll-off 0.1':{width}s}  "
             + "  ".join(f"{name:>21s}" for name, _, _ in FLOOR_LINKS),
             f"{'':{width}s}  " + "  ".join(f"{'SNR':>10s} {'DD MSE':>10s}" for _ in FLOOR_LINKS)]
    finite = True
    for key, label in targets.FLOOR_ROWS:
        cells = []
        for (name, _, _), link_figures in zip(FLOOR_LINKS, figures):
            snr, dd_mse = link_figures[key]
            finite = finite and np.isfinite(snr) and np.isfinite(dd_mse)
            cells.append(f"{snr:10.2f} {dd_mse:10.2f}")
            record_result("reference_floor", f"{label}, {name}", f"{snr:.2f} / {dd_mse:.2f}",
                          "-", "dB SNR / dB DD MSE", True)
        lines.append(f"{label:{width}s}  " + "  ".join(cells))
    seconds = time.monotonic() - started
    dut._log.info("reference floor, dB:\n" + "\n".join(lines) + f"\n{seconds:.1f} s wall")
    record_result("reference_floor", "wall time", f"{seconds:.1f}", "-", "s", True)
    assert finite, "a float figure is not finite"


@cocotb.test()
async def test_throughput_latency(dut):
    """10,000 cycles with valid and TREADY high through swaps, mode switches,
    freeze and guard slips: one beat every cycle and a fixed latency."""
    rng = np.random.default_rng(SEED)
    env = TopEnv(dut, "throughput and latency")
    link, codes = make_codes(rng, 140_000)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("mode_change", dut.u_lms.o_mode_change)
    env.flag("lms_slip", dut.u_lms.o_slip)
    env.flag("ffe_swap", dut.u_ffe.o_swap)
    env.flag("ffe_slip", dut.u_ffe.o_slip)

    # settings and float taps
    tags = {}
    tags["base"] = await env.apply(base_settings(word, codes))
    await env.cycles(120)
    _, offset, gain, _ = await measure_alignment(env, codes, word, fir)
    baseband = float_receiver(codes, word, fir)["baseband"]
    snr, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)
    dut_taps, p = float_taps_for_dut(taps, delay, gain, offset)
    env.log(f"float FFE {snr:.2f} dB at delay {delay}, p {p}")

    # Automatic switching needs thresholds above the MSE this link reaches.
    thresholds = {rm.LMS_MSE_ENTER: 0x2000, rm.LMS_MSE_EXIT: 0x3000}
    events = []
    swaps = []
    bank = 0

    async def swap(taps_to_load, settings, label):
        nonlocal bank
        bank ^= 1
        await env.load_bank(bank, taps_to_load, p)
        settings = dict(settings)
        settings[rm.FFE_CTRL] = bank
        tag = await env.apply(settings)
        swaps.append((label, tag))
        events.append((tag, label))

    await swap(dut_taps, {rm.CARRIER_CTRL: 0x60, **thresholds}, "swap to float taps")
    await env.cycles(600)
    float_taps_mse = await env.read(rm.MSE)
    env.log(f"MSE register with the float taps {targets.db(max(float_taps_mse, 1) / 65536):.2f} dB, "
            f"DD mode {bool(await env.read(rm.STATUS) & rm.STATUS_DD_MODE)}")
    events.append((await env.apply({rm.AGC_GAIN_SET: (await env.read(rm.AGC_GAIN_SET)) + 2}),
                   "shadow apply without swap"))
    await env.cycles(200)
    events.append((await env.apply({rm.LMS_CTRL: lms_ctrl(force_mode=1)}), "force RD"))
    await env.cycles(200)
    events.append((await env.apply({rm.LMS_CTRL: lms_ctrl()}), "automatic"))
    await env.cycles(400)
    events.append((await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1)}), "freeze"))
    await env.cycles(300)
    events.append((await env.apply({rm.LMS_CTRL: lms_ctrl()}), "unfreeze"))
    await env.cycles(200)
    await swap(targets.shift_taps(dut_taps, 3), {rm.LMS_CTRL: lms_ctrl(guard_en=1)},
               "swap to taps 3 places late, guard on")
    await env.cycles(700)
    await swap(targets.shift_taps(dut_taps, -3), {rm.CPR_CTRL: 0x0A05},
               "swap to taps 3 places early, guard on")
    await env.cycles(700)
    events.append((await env.apply({rm.LMS_CTRL: lms_ctrl(force_mode=2, guard_en=1)}), "force DD"))
    await env.cycles(300)
    events.append((await env.apply({rm.LMS_CTRL: lms_ctrl(force_mode=0, guard_en=1),
                                    rm.CPR_CTRL: 0x0A04}), "automatic"))
    await env.cycles(300)
    await swap(dut_taps, {rm.MSE_CTRL: 5}, "swap to float taps")
    while env.cycle < env.first_adc_cycle + THROUGHPUT_CYCLES - 400:
        await env.cycles(300)
        await swap(targets.shift_taps(dut_taps, int(rng.integers(-3, 4))),
                   {rm.LMS_CTRL: lms_ctrl(freeze=int(rng.integers(0, 2)), guard_en=1)},
                   "swap to shifted taps")
    last_adc = env.first_adc_cycle + THROUGHPUT_CYCLES
    while env.cycle < last_adc + 80:
        await env.cycles(10)
    env.valid = 0
    await env.cycles(4)
    counters = {name: await env.read(address) for name, address in
                (("LOST_VALID_COUNT", rm.LOST_VALID_COUNT), ("DROP_COUNT", rm.DROP_COUNT),
                 ("SLIP_COUNT", rm.SLIP_COUNT), ("MODE_CHANGE_COUNT", rm.MODE_CHANGE_COUNT))}
    seconds = env.finish()

    # THROUGHPUT
    window = [(cycle, beat) for cycle, beat in env.tvalid
              if env.first_adc_cycle <= cycle < last_adc]
    first_beat = next(cycle for cycle, beat in window if beat)
    bubbles = [cycle for cycle, beat in window if cycle > first_beat and not beat]
    beats = sum(beat for _, beat in window)
    fill = first_beat - env.first_adc_cycle
    env.log(f"{beats} beats in {THROUGHPUT_CYCLES} cycles, first beat {fill} cycles "
            f"after the first ADC block, {len(bubbles)} bubbles after it"
            + (f" (first at cycles {bubbles[:8]})" if bubbles else ""))

    # LATENCY
    disc_beats = sorted(cycle for cycle, user in env.tuser.items() if user & TUSER_DISC)
    latencies = []
    for label, tag in swaps:
        after = [cycle for cycle in disc_beats if cycle >= tag]
        latencies.append(after[0] - tag if after else None)
        env.log(f"{label}: tag at ADC cycle {tag}, latency "
                f"{latencies[-1] if after else 'no discontinuity beat'}")
    extra_disc = [cycle for cycle in disc_beats
                  if cycle != first_beat and not any(cycle - tag == latency
                                                     for (_, tag), latency in zip(swaps, latencies))]
    slip_beats = sorted(cycle for cycle, user in env.tuser.items() if user & TUSER_SLIP)
    ffe_swaps = env.flags["ffe_swap"][1]
    front = [next((cycle - tag for cycle in ffe_swaps if cycle >= tag), None) for _, tag in swaps]
    ffe_slips = env.flags["ffe_slip"][1]
    back = [next((beat - cycle for beat in slip_beats if beat >= cycle), None) for cycle in ffe_slips]
    env.log(f"ADC to FFE output (o_swap): {sorted(set(front))} cycles; FFE output to beat "
            f"(o_slip to tuser slip): {sorted(set(back))} cycles")
    env.log(f"mode changes at cycles {env.flags['mode_change'][1]}, guard slips at "
            f"{env.flags['lms_slip'][1]}")
    env.log(f"mode changes {len(env.flags['mode_change'][1])}, guard slips "
            f"{len(env.flags['lms_slip'][1])}, slip beats {len(slip_beats)}, "
            f"discontinuity beats {len(disc_beats)}; counters {counters}")
    env.log("events: " + "; ".join(f"{tag} {label}" for tag, label in sorted(events)))
    env.log(f"{seconds:.1f} s wall")

    measured = sorted(set(latency for latency in latencies if latency is not None))
    specified = out_model.top_latency(LANES, LOW_CSPR)
    latency_ok = measured == [specified] and None not in latencies
    if not LOW_CSPR:
        latency_ok = latency_ok and measured[0] <= LATENCY_LIMIT
    throughput_ok = not bubbles and beats == last_adc - first_beat
    record_result("throughput_latency", "bubbles after fill", len(bubbles), 0, "cycles",
                  throughput_ok)
    record_result("throughput_latency", "beats per cycle after fill",
                  f"{beats}/{last_adc - first_beat}", "1", "beats", throughput_ok)
    record_result("throughput_latency", "ADC-to-LLR latency", ",".join(map(str, measured)) or "none",
                  f"fixed, {specified}" + ("" if LOW_CSPR else f", <= {LATENCY_LIMIT}"), "cycles",
                  latency_ok)
    record_result("throughput_latency", "MSE register with the float taps",
                  f"{targets.db(max(float_taps_mse, 1) / 65536):.2f}", "-", "dB", True)
    record_result("throughput_latency", "wall time", f"{seconds:.1f}", "-", "s", True)

    assert len(env.flags["mode_change"][1]) >= 3, "fewer than three LMS mode changes"
    assert env.flags["lms_slip"][1], "the guard made no slip"
    assert throughput_ok, f"{len(bubbles)} bubbles, {beats} beats"
    assert latency_ok, f"latencies {latencies}"
    assert not extra_disc, f"discontinuity beats without a swap at {extra_disc[:8]}"
    assert counters["LOST_VALID_COUNT"] == 1 and counters["DROP_COUNT"] == 0, counters


@cocotb.test()
async def test_accuracy(dut):
    """16-QAM, CSPR 10 dB (6 dB in the low-CSPR build), 20 dB SNR: output SNR
    within 0.5 dB of the float receiver with a 63-tap Hilbert FIR, the
    upsampler's tap counts and a 25-tap T/2 FFE."""
    rng = np.random.default_rng(SEED + 1)
    env = TopEnv(dut, "accuracy")
    link, codes = make_codes(rng, 260_000, cspr_db=ACCURACY_CSPR_DB, snr_db=20.0)
    word = stimulus.offset_word(link.offset_hz)
    firs = dict(targets.hilbert_firs())
    firs["scipy.signal.hilbert"] = None
    # At 6 dB CSPR the log floor moves the float SNR by about 2 dB, so the
    # float receivers of the low-CSPR build clamp at the LOG_FLOOR in use.
    floor = targets.LOG_FLOOR_RESET if LOW_CSPR else 1e-6
    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply(base_settings(word, codes))
    await env.cycles(120)
    _, offset, gain, field_error = await measure_alignment(env, codes, word,
                                                           firs["least-squares 63"], floor=floor)

    # float receivers on the same codes
    basebands = {name: float_receiver(codes, word, fir, floor)["baseband"]
                 for name, fir in firs.items()}
    if LOW_CSPR:
        intensity = targets.float_intensity(codes)
        basebands["scipy.signal.hilbert, ideal rate changes"] = float_rx.receive_upsampled(
            intensity, word, floor=floor)["baseband"]
        basebands["least-squares 63, floor 1e-6"] = float_receiver(
            codes, word, firs["least-squares 63"])["baseband"]
    trained = {name: targets.best_float_ffe(baseband, link.symbols, 100, 60_000)
               for name, baseband in basebands.items()}
    _, delay, taps = trained["least-squares 63"]
    dut_taps, p = float_taps_for_dut(taps, delay, gain, offset)
    await env.load_bank(1, dut_taps, p)

    async def measure(cycles):
        env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
        env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
        await env.cycles(cycles)
        block_cycles, z = cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
        assert np.all(np.diff(block_cycles) == 1), "phase tracker output not continuous"
        soft = z.ravel()
        lag, _ = targets.find_lag(soft[:4000], link.symbols)
        reference = link.symbols[lag:lag + soft.size]
        floats = {}
        for name, baseband in basebands.items():
            _, float_delay, float_taps = trained[name]
            z_float = targets.window_matrix(baseband, lag, soft.size, float_delay) @ float_taps
            floats[name] = targets.gain_snr_db(z_float, reference)
        registers = (await env.read(rm.MSE), await env.read(rm.SNR_DB), await env.read(rm.STATUS))
        return targets.gain_snr_db(soft, reference), floats, soft.size, registers

    await env.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60, rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await env.cycles(500)
    frozen = await measure(600)
    await env.apply({rm.LMS_CTRL: lms_ctrl()})
    await env.cycles(700)
    adapting = await measure(1000)
    seconds = env.finish()

    passed = True
    for label, (fixed_snr, floats, count, registers) in (("LMS frozen at float taps", frozen),
                                                         ("LMS adapting", adapting)):
        mse_register, snr_register, status = registers
        reference_snr = max(floats["least-squares 63"], floats["truncated ideal 63"])
        difference = reference_snr - fixed_snr
        env.log(f"{label}: fixed-point SNR {fixed_snr:.2f} dB over {count} symbols; float "
                + ", ".join(f"{name} {value:.2f} dB" for name, value in floats.items())
                + f"; MSE register 0x{mse_register:04x}, SNR_DB {snr_register / 256:.2f} dB, "
                f"DD mode {bool(status & rm.STATUS_DD_MODE)}")
        record_result("accuracy", f"fixed-point output SNR, {label}", f"{fixed_snr:.2f}", "-",
                      "dB", True)
        for name, value in floats.items():
            record_result("accuracy", f"float SNR, {name}, {label}", f"{value:.2f}", "-", "dB",
                          True)
        ok = difference <= ACCURACY_BOUND_DB
        record_result("accuracy", f"float (63 taps) minus fixed, {label}", f"{difference:.2f}",
                      f"<= {ACCURACY_BOUND_DB}", "dB", ok)
        if label == "LMS adapting":
            passed = ok
    record_result("accuracy", "field error against float, same FIR", f"{field_error:.1f}", "-",
                  "dB", True)
    record_result("accuracy", "wall time", f"{seconds:.1f}", "-", "s", True)
    env.log(f"{seconds:.1f} s wall")
    assert passed, f"fixed point {adapting[0]:.2f} dB against float {adapting[1]}"


@cocotb.test(skip=not LOW_CSPR)
async def test_lms_stability(dut):
    """16-QAM at 6 dB CSPR from float taps: k = 6 and k = 16, forced
    radius-directed and forced decision-directed, keep the output MSE within
    1 dB of the frozen taps' over 320 blocks and saturate no tap. The review
    suite runs the 2-sps build at 10 dB CSPR."""
    rng = np.random.default_rng(SEED + 4)
    env = TopEnv(dut, "LMS stability")
    link, codes = make_codes(rng, 300_000, cspr_db=ACCURACY_CSPR_DB, snr_db=20.0)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    floor = targets.LOG_FLOOR_RESET
    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply(base_settings(word, codes))
    await env.cycles(120)
    _, offset, gain, _ = await measure_alignment(env, codes, word, fir, floor=floor)
    baseband = float_receiver(codes, word, fir, floor)["baseband"]
    snr, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)
    dut_taps, p = float_taps_for_dut(taps, delay, gain, offset)
    env.log(f"float FFE {snr:.2f} dB at delay {delay}, p {p}")

    blocks = 320
    bank = 0
    failures = []
    for mode, force_mode in (("RD", 1), ("DD", 2)):
        for step_k in (6, 16):
            bank ^= 1
            await env.load_bank(bank, dut_taps, p)
            await env.apply({rm.FFE_CTRL: bank, rm.CARRIER_CTRL: 0x60,
                             rm.LMS_CTRL: lms_ctrl(step_k=step_k, freeze=1, force_mode=force_mode)})
            await env.cycles(160)
            frozen = await block_mse(env, link, 80)
            await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_TAP_SAT)
            await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=step_k, force_mode=force_mode)})
            mse = await block_mse(env, link, blocks)
            saturated = bool(await env.read(rm.IRQ_STATUS) & (1 << rm.IRQ_TAP_SAT))
            reference = targets.db(np.mean(frozen[-50:]))
            late = targets.db(np.mean(mse[-50:]))
            growth = late - reference
            trace = [targets.db(np.mean(mse[first:first + 40])) for first in range(0, mse.size, 40)]
            passed = growth <= 1.0 and not saturated
            env.log(f"{mode} k = {step_k}: MSE {reference:.2f} dB frozen, then per 40 blocks "
                    + " ".join(f"{value:.2f}" for value in trace)
                    + f" dB adapting, growth {growth:.2f} dB, TAP_SAT {saturated}")
            name = f"{mode}, k = {step_k}"
            record_result("lms_stability", f"MSE growth over {mse.size} blocks, {name}",
                          f"{growth:.2f}", "<= 1.0", "dB", growth <= 1.0)
            record_result("lms_stability", f"MSE frozen and last 50 blocks, {name}",
                          f"{reference:.2f} {late:.2f}", "-", "dB", True)
            record_result("lms_stability", f"TAP_SAT, {name}", saturated, False, "-",
                          not saturated)
            if not passed:
                failures.append(name)
    seconds = env.finish()
    record_result("lms_stability", "wall time", f"{seconds:.1f}", "-", "s", True)
    env.log(f"{seconds:.1f} s wall")
    assert not failures, f"unstable or saturated: {failures}"


@cocotb.test()
async def test_convergence(dut):
    """40 km at a random sampling phase (6 dB CSPR in the low-CSPR build),
    firmware taps from the inverse dispersion, step 2^-10: MSE within 1 dB of
    steady state in 30,000 symbols."""
    rng = np.random.default_rng(SEED + 2)
    env = TopEnv(dut, "convergence")
    sampling_phase = float(rng.uniform(0.0, 2.0))
    options = {"cspr_db": ACCURACY_CSPR_DB} if LOW_CSPR else {}
    preload_gain = targets.firmware_gain(ACCURACY_CSPR_DB) if LOW_CSPR else 10.5
    link, codes = make_codes(rng, 460_000, delay=sampling_phase, length_km=40.0, **options)
    word = stimulus.offset_word(link.offset_hz)
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("ffe_swap", dut.u_cpr.o_swap)
    await env.apply({**base_settings(word, codes), rm.LMS_CTRL: lms_ctrl(freeze=1), rm.MSE_CTRL: 4})
    await env.cycles(150)

    # firmware search over the sampling phase, LMS frozen
    bank = 0
    candidates = []
    for p in (0, 1):
        for quarter in range(4):
            taps = targets.dispersion_taps(40.0, delay=quarter / 4, gain=preload_gain)
            bank ^= 1
            await env.load_bank(bank, taps, p)
            await env.apply({rm.FFE_CTRL: bank, rm.CARRIER_CTRL: 0x60})
            await env.cycles(160)
            readings = []
            for _ in range(4):
                readings.append(await env.read(rm.MSE))
                await env.cycles(10)
            candidates.append((np.mean(readings), p, quarter, taps))
            env.log(f"preload p {p}, delay {quarter}/4 sample: MSE register "
                    f"{targets.db(np.mean(readings) / 65536):.1f} dB")
    start_mse, p, quarter, taps = min(candidates, key=lambda item: item[0])
    bank ^= 1
    await env.load_bank(bank, taps, p)
    env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
    env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
    start = await env.apply({rm.FFE_CTRL: bank, rm.LMS_CTRL: lms_ctrl(step_k=10), rm.MSE_CTRL: 6})
    run_blocks = 3000
    await env.cycles(run_blocks + 60)
    records_i, records_q = env.stop_probe("z_i"), env.stop_probe("z_q")
    status = await env.read(rm.STATUS)
    mse_register = await env.read(rm.MSE)
    seconds = env.finish()

    # output MSE per block from the tagged block on
    cycles, z = cpr_symbols(records_i, records_q)
    swap_cycles = [cycle for cycle in env.flags["ffe_swap"][1] if cycle >= start]
    assert swap_cycles, "no phase tracker block flagged with the swap"
    keep = cycles >= swap_cycles[0]
    cycles, z = cycles[keep], z[keep]
    assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
    soft = z.ravel()
    tail = soft[-1000 * SYMBOLS:]
    lag, fit = targets.find_lag(tail[:6000], link.symbols)
    lag -= soft.size - tail.size
    reference = np.sqrt(10.0) * link.symbols[lag:lag + soft.size].reshape(z.shape)
    mse = targets.data_mse(z, reference)
    steady = np.mean(mse[-1000:])
    window = 10
    smooth = np.convolve(mse, np.ones(window) / window, mode="valid")  # entry i ends at block i+window-1
    limit = steady * 10 ** (CONVERGENCE_BOUND_DB / 10)
    target_block = CONVERGENCE_SYMBOLS // SYMBOLS  # last block inside 30,000 symbols
    at_target = smooth[target_block - window + 1]
    reached = np.nonzero(smooth <= limit)[0]
    first_symbols = (int(reached[0]) + window) * SYMBOLS if reached.size else None
    dd = targets.dd_mse(z)
    np.savez("convergence.npz", cycles=cycles, z=z, lag=lag, symbols=link.symbols[:lag + soft.size])
    env.log(f"symbol lag {lag}, gain on the last blocks {abs(fit):.3f} at "
            f"{np.degrees(np.angle(fit)):.0f} deg, SNR there "
            f"{targets.gain_snr_db(tail, link.symbols[lag + soft.size - tail.size:lag + soft.size]):.2f} dB")
    passed = at_target <= limit
    env.log(f"sampling phase {sampling_phase:.3f} samples; preload p {p}, delay {quarter}/4; "
            f"MSE at start {targets.db(np.mean(mse[:window])):.2f} dB, at "
            f"{CONVERGENCE_SYMBOLS} symbols {targets.db(at_target):.2f} dB, steady state "
            f"{targets.db(steady):.2f} dB (blocks {run_blocks - 1000} to {run_blocks}); "
            f"within 1 dB after {first_symbols} symbols; decision-directed MSE steady "
            f"{targets.db(np.mean(dd[-1000:])):.2f} dB; MSE register "
            f"{targets.db(max(mse_register, 1) / 65536):.2f} dB, DD mode "
            f"{bool(status & rm.STATUS_DD_MODE)}; {seconds:.1f} s wall")
    record_result("convergence", "output MSE at start", f"{targets.db(np.mean(mse[:window])):.2f}",
                  "-", "dB", True)
    record_result("convergence", "steady-state output MSE", f"{targets.db(steady):.2f}", "-", "dB",
                  True)
    record_result("convergence", f"MSE above steady state at {CONVERGENCE_SYMBOLS} symbols",
                  f"{targets.db(at_target / steady):.2f}", f"<= {CONVERGENCE_BOUND_DB}", "dB", passed)
    record_result("convergence", "symbols to within 1 dB", first_symbols, f"<= {CONVERGENCE_SYMBOLS}",
                  "symbols", passed)
    record_result("convergence", "wall time", f"{seconds:.1f}", "-", "s", True)
    assert passed, (f"MSE {targets.db(at_target / steady):.2f} dB above steady state at "
                    f"{CONVERGENCE_SYMBOLS} symbols")


# The reference link stays in radius-directed mode at 40 km, so convergence
# from above steady state is measured on the cleaner link that reaches
# decision-directed mode.
DD_LINK = {"order": 16, "cspr_db": 14.0, "rolloff": 0.01, "snr_db": 30.0, "length_km": 40.0}
DISPERSION_ERROR = 0.15  # firmware dispersion estimate, relative error
START_ABOVE_MIN_DB = 3.0
DD_ENTER = 0x2000  # -9.0 dB
DD_EXIT = 0x3000  # -7.3 dB


# The low-CSPR suite leaves this run out to stay inside the runner's suite
# time-out; its convergence target is measured at 6 dB CSPR above.
@cocotb.test(skip=bool(LOW_CSPR))
async def test_convergence_from_above(dut):
    """40 km, 16-QAM, CSPR 14 dB, roll-off 0.01, 30 dB SNR, decision-directed:
    preload from a dispersion estimate 15 % high, searched over the eight
    candidates, with the link sampled half way between two candidate phases.
    From at least 3 dB above steady state, step 2^-10, the output MSE must come
    within 1 dB of steady state in 30,000 symbols."""
    rng = np.random.default_rng(SEED + 3)
    env = TopEnv(dut, "convergence from above")
    link = stimulus.make_link(rng, 520_000, stimulus.LinkConfig(**DD_LINK))
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    gain = targets.firmware_gain(DD_LINK["cspr_db"])
    reference = np.sqrt(10.0) * link.symbols
    length_km = DD_LINK["length_km"]
    estimate_km = length_km * (1.0 + DISPERSION_ERROR)

    # Delay the link so that the best preload delay falls half way between
    # two candidates, the worst case the search leaves.
    head = float_receiver(link.codes[:40_000], word, fir)["baseband"]
    delay, best_delay = targets.worst_grid_delay(head, reference, length_km, gain, 200, 8000)
    codes = stimulus.quantize(targets.fractional_delay(link.intensity, delay),
                              link.config.adc_scale, link.config.dark_level)

    # float figures on the delayed link
    baseband = float_receiver(codes[:60_000], word, fir)["baseband"]
    _, _, float_taps = targets.best_float_ffe(baseband, reference, 100, 20_000, delays=range(8, 24))
    float_best = targets.preload_mse(baseband, reference, float_taps, 200, 20_000)
    float_preloads = [targets.preload_mse(baseband, reference,
                                          targets.dispersion_taps(estimate_km, delay=quarter / 4,
                                                                  gain=gain), 200, 8000)
                      for quarter in range(4)]
    env.log(f"link: 16-QAM, {length_km:.0f} km, CSPR {DD_LINK['cspr_db']} dB, roll-off "
            f"{DD_LINK['rolloff']}, SNR {DD_LINK['snr_db']} dB, delayed {delay:.3f} samples "
            f"(best preload delay {best_delay:.3f} before the delay); preload for {estimate_km:.0f} km "
            f"at gain {gain:.2f}; float MSE with least-squares taps {targets.db(float_best):.2f} dB, "
            f"with the preload at delay 0/4 to 3/4 "
            + ", ".join(f"{targets.db(value):.2f}" for value in float_preloads) + " dB")

    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("cpr_apply", dut.u_cpr.o_apply)
    env.flag("mode_change", dut.u_lms.o_mode_change)
    thresholds = {rm.LMS_MSE_ENTER: DD_ENTER, rm.LMS_MSE_EXIT: DD_EXIT}
    await env.apply({**base_settings(word, codes), **thresholds, rm.LMS_CTRL: lms_ctrl(freeze=1),
                     rm.MSE_CTRL: 4})
    await env.cycles(150)

    async def mse_register():
        readings = []
        for _ in range(4):
            readings.append(await env.read(rm.MSE))
            await env.cycles(10)
        return float(np.mean(readings))

    # firmware search over the sampling phase, LMS frozen
    bank = 0
    candidates = []
    for p in (0, 1):
        for quarter in range(4):
            taps = targets.dispersion_taps(estimate_km, delay=quarter / 4, gain=gain)
            bank ^= 1
            await env.load_bank(bank, taps, p)
            await env.apply({rm.FFE_CTRL: bank, rm.CARRIER_CTRL: 0x60})
            await env.cycles(160)
            reading = await mse_register()
            candidates.append((reading, p, quarter, taps))
            env.log(f"preload p {p}, delay {quarter}/4 sample: MSE register "
                    f"{targets.db(reading / 65536):.2f} dB")
    _, p, quarter, taps = min(candidates, key=lambda item: item[0])

    # chosen preload, still frozen, then adaptation from the tagged block
    bank ^= 1
    await env.load_bank(bank, taps, p)
    await env.apply({rm.FFE_CTRL: bank})
    await env.cycles(160)
    start_register = await mse_register()
    dd_at_start = bool(await env.read(rm.STATUS) & rm.STATUS_DD_MODE)
    env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
    env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
    start = await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=10), rm.MSE_CTRL: 6})
    run_blocks = 2500
    await env.cycles(run_blocks + 60)
    records_i, records_q = env.stop_probe("z_i"), env.stop_probe("z_q")
    dd_at_end = bool(await env.read(rm.STATUS) & rm.STATUS_DD_MODE)
    end_register = await env.read(rm.MSE)
    seconds = env.finish()

    # output MSE per block from the tagged block on
    cycles, z = cpr_symbols(records_i, records_q)
    tagged = [cycle for cycle in env.flags["cpr_apply"][1] if cycle >= start]
    assert tagged, "no phase tracker block carried the apply tag"
    keep = cycles >= tagged[0]
    cycles, z = cycles[keep], z[keep]
    assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
    assert cycles.size >= run_blocks, f"only {cycles.size} blocks recorded"
    cycles, z = cycles[:run_blocks], z[:run_blocks]
    soft = z.ravel()
    tail = soft[-1000 * SYMBOLS:]
    lag, fit = targets.find_lag(tail[:6000], link.symbols)
    lag -= soft.size - tail.size
    mse = targets.data_mse(z, reference[lag:lag + soft.size].reshape(z.shape))
    mode_changes = [cycle for cycle in env.flags["mode_change"][1] if cycle >= start]

    start_mse = np.mean(mse[:10])
    steady = np.mean(mse[-1000:])
    window = 10
    smooth = np.convolve(mse, np.ones(window) / window, mode="valid")  # entry i ends at block i+window-1
    limit = steady * 10 ** (CONVERGENCE_BOUND_DB / 10)
    target_block = CONVERGENCE_SYMBOLS // SYMBOLS  # last block inside 30,000 symbols
    at_target = smooth[target_block - window + 1]
    reached = np.nonzero(smooth <= limit)[0]
    first_symbols = (int(reached[0]) + window) * SYMBOLS if reached.size else None
    above = np.nonzero(smooth > limit)[0]
    settled_symbols = (int(above[-1]) + 1 + window) * SYMBOLS if above.size else window * SYMBOLS
    start_above = targets.db(start_mse / steady)
    trace = [targets.db(np.mean(mse[first:first + 100])) for first in range(0, 1000, 100)]

    env.log(f"symbol lag {lag}, gain on the last blocks {abs(fit):.3f} at "
            f"{np.degrees(np.angle(fit)):.0f} deg; preload p {p}, delay {quarter}/4; MSE register "
            f"{targets.db(start_register / 65536):.2f} dB at start and "
            f"{targets.db(max(end_register, 1) / 65536):.2f} dB at the end; DD mode at start "
            f"{dd_at_start}, at end {dd_at_end}, mode changes during the run {len(mode_changes)}")
    env.log(f"output MSE at start {targets.db(start_mse):.2f} dB ({start_above:.2f} dB above steady "
            f"state), at {CONVERGENCE_SYMBOLS} symbols {targets.db(at_target):.2f} dB, steady state "
            f"{targets.db(steady):.2f} dB (blocks {run_blocks - 1000} to {run_blocks}); within 1 dB "
            f"after {first_symbols} symbols, and from {settled_symbols} symbols on; per 100 blocks "
            + " ".join(f"{value:.2f}" for value in trace) + f" dB; {seconds:.1f} s wall")

    start_ok = start_above >= START_ABOVE_MIN_DB
    dd_ok = dd_at_start and dd_at_end and not mode_changes
    passed = (first_symbols is not None and first_symbols <= CONVERGENCE_SYMBOLS
              and at_target <= limit)
    name = "convergence_from_above"
    record_result(name, "link", f"16-QAM {length_km:.0f} km CSPR {DD_LINK['cspr_db']} dB roll-off "
                  f"{DD_LINK['rolloff']} SNR {DD_LINK['snr_db']} dB delay {delay:.3f}", "-", "-", True)
    record_result(name, "preload", f"{estimate_km:.0f} km estimate p {p} delay {quarter}/4", "-",
                  "-", True)
    record_result(name, "float MSE, least-squares taps", f"{targets.db(float_best):.2f}", "-", "dB",
                  True)
    record_result(name, "float MSE, best preload candidate",
                  f"{targets.db(min(float_preloads)):.2f}", "-", "dB", True)
    record_result(name, "decision-directed mode at start and end, mode changes",
                  f"{dd_at_start} {dd_at_end} {len(mode_changes)}", "True True 0", "-", dd_ok)
    record_result(name, "output MSE at start", f"{targets.db(start_mse):.2f}", "-", "dB", True)
    record_result(name, "steady-state output MSE", f"{targets.db(steady):.2f}", "-", "dB", True)
    record_result(name, "start above steady state", f"{start_above:.2f}",
                  f">= {START_ABOVE_MIN_DB}", "dB", start_ok)
    record_result(name, f"output MSE at {CONVERGENCE_SYMBOLS} symbols", f"{targets.db(at_target):.2f}",
                  "-", "dB", True)
    record_result(name, f"MSE above steady state at {CONVERGENCE_SYMBOLS} symbols",
                  f"{targets.db(at_target / steady):.2f}", f"<= {CONVERGENCE_BOUND_DB}", "dB",
                  at_target <= limit)
    record_result(name, "symbols to within 1 dB", first_symbols, f"<= {CONVERGENCE_SYMBOLS}",
                  "symbols", passed)
    record_result(name, "symbols to stay within 1 dB", settled_symbols, "-", "symbols", True)
    record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert start_ok, f"start only {start_above:.2f} dB above steady state"
    assert dd_ok, (f"decision-directed mode at start {dd_at_start}, at end {dd_at_end}, "
                   f"{len(mode_changes)} mode changes")
    assert passed, (f"within 1 dB after {first_symbols} symbols, "
                    f"{targets.db(at_target / steady):.2f} dB above steady state at "
                    f"{CONVERGENCE_SYMBOLS} symbols")
