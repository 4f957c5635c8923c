import os
import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from apb import ApbMaster
from model import equalizer as eq
from model import out as out_model
from model import regs as rm
from model import stimulus, targets
from test_equalizer import EqEnv

LANES = int(os.environ.get("BQK_LANES", "14"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SYMBOLS = LANES // 2
PERIOD_PS = 2500
RESULTS = Path("review.tsv")
SHORT = LANES > 14  # the full-size suite runs only the stability case, which needs 140

# STREAM FLAGS
TUSER_DISC = 1
TUSER_SLIP = 2

# LIMITS FROM THE SPECIFICATION
MSE_ENTER_RESET = rm.SHADOWS[rm.LMS_MSE_ENTER][0]  # -16 dB
CARRIER_SHIFT_RESET = rm.SHADOWS[rm.CARRIER_CTRL][0] >> 4
BUFFER_DEPTH = 8
LATENCY_14 = out_model.top_latency(14)  # ADC port to o_tdata at 14 lanes

# Blocks allowed from the end of a soft reset to decision-directed mode. The
# phase tracker settles in tens of blocks and the running MSE needs a few of
# its 64-block time constants, so 1,000 blocks leaves a wide margin.
DD_BLOCK_LIMIT = 1000

# The reference link (16-QAM, 10 dB CSPR, 20 dB SNR, roll-off 0.1) gives an
# output SNR near 11.6 dB because the ADC band cuts the top of the
# signal-signal beat, so its MSE never falls below the -16 dB reset enter
# level. Cases that must reach decision-directed mode with the reset
# thresholds use this cleaner back-to-back link instead.
CLEAN_LINK = {"cspr_db": 14.0, "rolloff": 0.01, "snr_db": 30.0}
REFERENCE_LINK = {"cspr_db": 10.0, "rolloff": 0.1, "snr_db": 20.0}


def lms_ctrl(step_k=10, freeze=0, force_mode=0, guard_en=0, leak_shift=0):
    return step_k | freeze << 8 | force_mode << 9 | guard_en << 12 | leak_shift << 16


def db(value):
    return 10 * np.log10(max(value, 1e-12))


def mse_db(register):
    return db(max(register, 1) / 65536)


def record(test, quantity, measured, limit, passed):
    new = not RESULTS.exists()
    with RESULTS.open("a") as results:
        if new:
            results.write("test\tlanes\tquantity\tmeasured\tlimit\tresult\n")
        results.write(f"{test}\t{LANES}\t{quantity}\t{measured}\t{limit}\t"
                      f"{'pass' if passed else 'FAIL'}\n")


class ReviewEnv:
    """Clock, ADC source, AXI4-Stream sink and register access for bqk_top.

    The ADC source is a function of the cycle: the word of cycle ``c`` is
    ``words[c - origin]``, so a restart of the stream is tied to a clock
    edge and does not depend on the order in which coroutines wake up.
    """

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.apb = ApbMaster(dut)
        self.segments = []  # (first cycle, origin, words), latest first
        self.valid = 0
        self.tready = 1
        self.cycle = 0
        self.start_ps = None
        self.beats = []  # (cycle, tuser, tdata) of every accepted beat
        self.presented = None  # beat held since its first presentation
        self.stability_errors = []
        self.probes = {}
        self.flags = {}
        self.started = time.monotonic()
        self.stopped = False

    def log(self, text):
        self.dut._log.info(f"{self.name} [{time.monotonic() - self.started:.1f} s]: {text}")

    # CLOCK, SOURCE AND SINK
    async def start(self, words):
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
        self.play(words, self.cycle_now())
        self.valid = 1
        cocotb.start_soon(self.clock_loop())
        await RisingEdge(self.dut.i_clk)

    def cycle_now(self):
        return round((get_sim_time("ps") - self.start_ps) / PERIOD_PS)

    def play(self, words, origin, first=None):
        """From cycle ``first`` on, drive words[cycle - origin]."""
        first = origin if first is None else first
        self.segments.insert(0, (first, origin, words))

    def word(self, cycle):
        for first, origin, words in self.segments:
            if cycle >= first:
                return words[(cycle - origin) % len(words)]
        return 0

    async def clock_loop(self):
        dut = self.dut
        while not self.stopped:
            cycle = self.cycle_now()
            self.cycle = cycle
            dut.i_adc_data.value = self.word(cycle)
            dut.i_adc_valid.value = self.valid
            ready = self.tready(cycle) if callable(self.tready) else self.tready
            dut.i_tready.value = ready
            await ReadOnly()
            tvalid = dut.o_tvalid.value
            if tvalid.is_resolvable and int(tvalid):
                beat = (int(dut.o_tuser.value), dut.o_tdata.value.to_unsigned())
                if self.presented is not None and self.presented != beat:
                    self.stability_errors.append(cycle)
                if ready:
                    self.beats.append((cycle, beat[0], beat[1]))
                    self.presented = None
                else:
                    self.presented = beat
            for handle, valid, records in self.probes.values():
                if valid.value.is_resolvable and int(valid.value):
                    value = handle.value
                    records.append((cycle, value.to_unsigned() if hasattr(value, "to_unsigned")
                                    else int(value)))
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
        """Write shadows and APPLY; returns the cycle of the tagged ADC slot,
        the one presented in the cycle that starts where the write ends."""
        await self.wait_not_busy()
        for address, value in settings.items():
            await self.write(address, value)
        return await self.write(rm.CMD, rm.CMD_APPLY)

    async def load_bank(self, bank, taps, p):
        await self.wait_not_busy()
        for index, word in enumerate(targets.tap_words(taps)):
            await self.write(rm.TAP_INDEX, index | bank << 8)
            await self.write(rm.TAP_WDATA, word)
        await self.write(rm.TAP_INDEX, targets.TAPS | bank << 8)
        await self.write(rm.TAP_WDATA, p)

    async def active_bank(self):
        return await self.read(rm.STATUS) >> 4 & 1

    async def swap_to(self, taps, p, settings=None):
        """Preload the inactive bank and make it active; returns the tag cycle."""
        bank = 1 - await self.active_bank()
        await self.load_bank(bank, taps, p)
        tag = await self.apply({**(settings or {}), rm.FFE_CTRL: bank})
        await self.wait_not_busy()
        return tag

    async def restart(self, taps, p, settings=None, words=None):
        """Soft reset, swap to the given taps during it, and restart the ADC
        stream from its first word at a fixed distance from the release.

        The NCO phase and every tracker restart with the soft reset, so every
        restart sees the same baseband rotation and differs only in the taps.
        """
        await self.write(rm.CTRL, 1)
        await self.swap_to(taps, p, settings)
        release = await self.write(rm.CTRL, 0)
        origin = release + 4
        self.play(words or self.segments[-1][2], origin)
        return origin

    async def mse_reading(self, reads=8, spacing=8):
        values = []
        for _ in range(reads):
            values.append(await self.read(rm.MSE))
            await self.cycles(spacing)
        return float(np.mean(values))

    def finish(self):
        self.stopped = True
        return time.monotonic() - self.started


# STIMULUS AND FIRMWARE TAPS
def make_link(seed, symbols, **options):
    rng = np.random.default_rng(seed)
    return stimulus.make_link(rng, symbols, stimulus.LinkConfig(**options))


def base_settings(link, carrier_shift=None):
    """Gain override to the table scale, carrier tracking, NCO at the offset."""
    if carrier_shift is None:
        carrier_shift = 4 if LANES <= 28 else 2
    gain = int(round(256 * 256 / np.mean(link.codes)))
    return {
        rm.AGC_CTRL: 0x82,
        rm.AGC_GAIN_SET: gain,
        rm.CARRIER_CTRL: carrier_shift << 4,
        rm.NCO_FREQ: stimulus.offset_word(link.offset_hz, negate=False),
    }


def spike(position=targets.CENTRE, gain=10.5):
    taps = np.zeros(targets.TAPS, dtype=complex)
    taps[position] = gain
    return taps


def unpack_stream(records, count, width):
    cycles = np.array([cycle for cycle, _ in records])
    values = targets.unpack_words([word for _, word in records], count, width)
    return cycles, values


async def record_baseband(env, blocks):
    """NCO output over ``blocks`` consecutive valid blocks, in field units."""
    dut = env.dut
    env.probe("nco_i", dut.u_nco.o_i, dut.u_nco.o_valid)
    env.probe("nco_q", dut.u_nco.o_q, dut.u_nco.o_valid)
    await env.cycles(blocks + 2)
    cycles, i = unpack_stream(env.stop_probe("nco_i"), LANES, 10)
    _, q = unpack_stream(env.stop_probe("nco_q"), LANES, 10)
    assert cycles.size >= blocks and np.all(np.diff(cycles) == 1), "NCO output not continuous"
    return ((i + 1j * q) / targets.FIELD_SCALE).ravel()


def firmware_taps(baseband, link):
    """Least-squares taps and window phase from the recorded NCO output, in
    constellation units, as firmware would compute them from known symbols."""
    offset, gain = targets.find_lag(baseband, link.baseband)
    padded = np.zeros(link.baseband.size, dtype=complex)
    padded[offset:offset + baseband.size] = baseband
    first = offset // 2 + 16
    count = (baseband.size - 60) // 2
    snr, delay, taps = targets.best_float_ffe(padded, np.sqrt(10.0) * link.symbols, first, count)
    p = (delay - offset) % 2
    return taps, p, snr, offset, np.degrees(np.angle(gain))


async def symbol_stream(env, unit, port_i, port_q, blocks):
    """Soft symbols of one unit over ``blocks`` valid blocks, constellation units."""
    handle = getattr(env.dut, unit)
    env.probe(port_i, getattr(handle, port_i), handle.o_valid)
    env.probe(port_q, getattr(handle, port_q), handle.o_valid)
    await env.cycles(blocks)
    cycles, i = unpack_stream(env.stop_probe(port_i), SYMBOLS, 12)
    _, q = unpack_stream(env.stop_probe(port_q), SYMBOLS, 12)
    assert cycles.size and np.all(np.diff(cycles) == 1), f"{unit} output not continuous"
    return cycles, (i + 1j * q) / targets.SOFT_SCALE


def rotation_against(z, link):
    """Angle in degrees of z against the transmitted symbols and the aligned
    reference in constellation units."""
    soft = z.ravel()
    lag, gain = targets.find_lag(soft, np.sqrt(10.0) * link.symbols)
    reference = np.sqrt(10.0) * link.symbols[lag:lag + soft.size]
    return float(np.degrees(np.angle(gain))), reference.reshape(z.shape)


def wrap_quadrant(angle):
    """Angle folded into [-45, 45) degrees."""
    return (angle + 45.0) % 90.0 - 45.0


async def wait_dd(env, origin, limit_blocks, poll=16):
    """Blocks from the stream restart until STATUS.DD_MODE, or None."""
    while env.cycle_now() - origin < limit_blocks:
        if await env.read(rm.STATUS) & rm.STATUS_DD_MODE:
            return env.cycle_now() - origin
        await env.cycles(poll)
    return None


async def calibrated_env(dut, name, link_options, symbols, settings=None):
    """Environment on a fresh link with firmware taps trained after a restart."""
    link = make_link(SEED + sum(map(ord, name)), symbols, **link_options)
    env = ReviewEnv(dut, name)
    await env.start(targets.pack_blocks(link.codes, LANES))
    await env.apply({**base_settings(link), **(settings or {})})
    await env.wait_not_busy()
    origin = await env.restart(spike(), 0)
    await env.cycles(max(0, origin - env.cycle_now()) + 150)
    baseband = await record_baseband(env, max(30, 2800 // LANES))
    taps, p, snr, offset, angle = firmware_taps(baseband, link)
    env.log(f"firmware taps: float SNR {snr:.2f} dB, p {p}, baseband offset {offset}, "
            f"NCO output at {angle:.1f} deg")
    return env, link, taps, p


async def start_at_phase(env, link, taps, p, angle, settings=None):
    """Restart with the taps turned by ``angle`` degrees; returns (origin,
    blocks to decision-directed mode or None, measured start angle)."""
    turned = taps * np.exp(1j * np.radians(angle))
    origin = await env.restart(turned, p, settings)
    env.probe("y_i", env.dut.u_ffe.o_y_i, env.dut.u_ffe.o_valid)
    env.probe("y_q", env.dut.u_ffe.o_y_q, env.dut.u_ffe.o_valid)
    await env.cycles(max(0, origin - env.cycle_now()) + 100)
    _, i = unpack_stream(env.stop_probe("y_i"), SYMBOLS, 12)
    _, q = unpack_stream(env.stop_probe("y_q"), SYMBOLS, 12)
    z = (i + 1j * q)[-20:] / targets.SOFT_SCALE
    measured, _ = rotation_against(z, link)
    blocks = await wait_dd(env, origin, DD_BLOCK_LIMIT)
    return origin, blocks, measured


# TESTS
@cocotb.test(skip=SHORT)
async def test_startup_phases(dut):
    """DR-1: start-up at 0, 20, 45 degrees and a random phase reaches
    decision-directed mode with the reset thresholds."""
    env, link, taps, p = await calibrated_env(dut, "startup phases", CLEAN_LINK, 40_000)
    rng = np.random.default_rng(SEED)
    phases = [0.0, 20.0, 45.0, float(rng.uniform(0.0, 360.0))]
    failures = []
    for angle in phases:
        _, blocks, measured = await start_at_phase(env, link, taps, p, angle)
        mse = await env.mse_reading()
        theta = await env.read(rm.CPR_PHASE) * 360.0 / 4096
        env.log(f"start {angle:.1f} deg (measured {measured:.1f}, {wrap_quadrant(measured):.1f} "
                f"in the quadrant): DD mode after {blocks} blocks, MSE {mse_db(mse):.2f} dB, "
                f"theta {theta:.1f} deg")
        passed = blocks is not None
        record("startup_phases", f"blocks to DD mode from {angle:.1f} deg "
               f"(measured {measured:.1f} deg)", blocks, f"<= {DD_BLOCK_LIMIT}", passed)
        record("startup_phases", f"MSE register after DD, {angle:.1f} deg",
               f"{mse_db(mse):.2f} dB", "-", True)
        if not passed:
            failures.append(angle)
    seconds = env.finish()
    record("startup_phases", "wall time", f"{seconds:.1f} s", "-", True)
    assert not failures, f"no decision-directed mode within {DD_BLOCK_LIMIT} blocks from {failures}"


@cocotb.test(skip=SHORT)
async def test_false_lock_30deg(dut):
    """Review case: equalized 16-QAM 30 degrees from theta must not stay in
    the decision-directed false lock near 28 degrees."""
    env, link, taps, p = await calibrated_env(dut, "false lock", CLEAN_LINK, 40_000)
    origin, blocks, measured = await start_at_phase(env, link, taps, p, 30.0)
    await env.cycles(300)
    mse = await env.mse_reading(reads=16)
    theta = await env.read(rm.CPR_PHASE) * 360.0 / 4096
    _, z = await symbol_stream(env, "u_cpr", "o_z_i", "o_z_q", 200)
    _, reference = rotation_against(z, link)
    data = db(float(np.mean(targets.data_mse(z, reference))))
    residual = float(np.degrees(np.angle(np.vdot(reference.ravel(), z.ravel()))))
    seconds = env.finish()
    env.log(f"start measured {measured:.1f} deg: DD mode after {blocks} blocks, MSE register "
            f"{mse_db(mse):.2f} dB, MSE against the data {data:.2f} dB, theta {theta:.1f} deg, "
            f"residual rotation {residual:.1f} deg, {seconds:.1f} s wall")
    dd_ok = blocks is not None
    mse_ok = mse <= MSE_ENTER_RESET
    record("false_lock_30deg", f"blocks to DD mode (start {measured:.1f} deg)", blocks,
           f"<= {DD_BLOCK_LIMIT}", dd_ok)
    record("false_lock_30deg", "MSE register", f"{mse_db(mse):.2f} dB", "<= -16 dB", mse_ok)
    record("false_lock_30deg", "MSE against transmitted symbols", f"{data:.2f} dB", "-", True)
    record("false_lock_30deg", "theta", f"{theta:.1f} deg", "-", True)
    record("false_lock_30deg", "wall time", f"{seconds:.1f} s", "-", True)
    assert dd_ok, "no decision-directed mode from 30 degrees"
    assert mse_ok, f"MSE {mse_db(mse):.2f} dB above the -16 dB enter level"


@cocotb.test(skip=SHORT)
async def test_power_step_frozen_agc(dut):
    """Review case: with the AGC frozen, power steps of 0.4 dB and 2 dB must
    not destroy good taps (MSE within 1 dB, DD mode held)."""
    env, link, taps, p = await calibrated_env(dut, "power step", CLEAN_LINK, 60_000)
    origin, blocks, _ = await start_at_phase(env, link, taps, p, 0.0)
    assert blocks is not None, "no decision-directed mode before the power steps"
    await env.cycles(300)
    await env.apply({rm.AGC_CTRL: 0x81})
    await env.wait_not_busy()
    await env.cycles(100)
    before = await env.mse_reading(reads=16)
    changes_before = await env.read(rm.MODE_CHANGE_COUNT)
    env.log(f"AGC frozen, DD mode, MSE {mse_db(before):.2f} dB")

    failures = []
    for label, scale in (("+0.4 dB", 10 ** 0.04), ("+2 dB", 10 ** 0.2)):
        codes = stimulus.quantize(link.intensity * scale, link.config.adc_scale,
                                  link.config.dark_level)
        step = env.cycle_now() + 2
        env.play(targets.pack_blocks(codes, LANES), origin, first=step)
        worst = 0.0
        dd_held = True
        readings = []
        for _ in range(40):
            await env.cycles(12)
            mse = await env.read(rm.MSE)
            status = await env.read(rm.STATUS)
            worst = max(worst, mse)
            dd_held &= bool(status & rm.STATUS_DD_MODE)
            readings.append(mse)
        after = await env.mse_reading(reads=16)
        changes = await env.read(rm.MODE_CHANGE_COUNT) - changes_before
        blocks_run = env.cycle_now() - step
        growth = mse_db(after) - mse_db(before)
        passed = dd_held and changes == 0 and growth <= 1.0
        env.log(f"{label}: MSE {mse_db(before):.2f} dB before, worst {mse_db(worst):.2f} dB, "
                f"{mse_db(after):.2f} dB after {blocks_run} blocks, DD held {dd_held}, "
                f"mode changes {changes}")
        record("power_step", f"MSE growth {label} after {blocks_run} blocks", f"{growth:.2f} dB",
               "<= 1.0 dB", growth <= 1.0)
        record("power_step", f"worst MSE register {label}", f"{mse_db(worst):.2f} dB", "-", True)
        record("power_step", f"DD mode held {label}", f"{dd_held}, {changes} mode changes",
               "held, 0", dd_held and changes == 0)
        if not passed:
            failures.append(label)
    seconds = env.finish()
    record("power_step", "wall time", f"{seconds:.1f} s", "-", True)
    assert not failures, f"taps lost or DD mode left after {failures}"


def label_bits(link, lag, count):
    """Gray label bits (symbol, bit) of the transmitted symbols, 16-QAM."""
    index = link.labels[lag:lag + count]
    levels = stimulus.qam_points(16)[index]
    bits = np.zeros((count, 4), dtype=np.int64)
    for dimension, values in ((0, levels.real), (2, levels.imag)):
        bits[:, dimension] = values > 0
        bits[:, dimension + 1] = np.abs(values) < 2
    return bits


def beat_llrs(beats):
    words = [data for _, _, data in beats]
    llr = targets.unpack_words(words, SYMBOLS * 4, 5)
    return llr.reshape(len(words) * SYMBOLS, 4)


def llr_symbols(llr):
    """Hard decisions from LLR signs as 16-QAM points, for alignment."""
    bits = (llr < 0).astype(np.int64)
    i = np.where(bits[:, 0] == 1, 1, -1) * np.where(bits[:, 1] == 1, 1, 3)
    q = np.where(bits[:, 2] == 1, 1, -1) * np.where(bits[:, 3] == 1, 1, 3)
    return i + 1j * q


@cocotb.test(skip=SHORT)
async def test_rotation_steps(dut):
    """Review case: locked 90 degrees off, exactly one DEMAP_CTRL.ROTATION
    gives LLR signs that match the transmitted Gray labels."""
    env, link, taps, p = await calibrated_env(dut, "rotation", REFERENCE_LINK, 40_000)
    # At the reference link's 11.6 dB output SNR the Gray bit error rate is
    # about 3 %, so the matching setting is expected near 97 % and the others
    # near 50 %.
    tilt = 90.0 + 7.0
    await start_at_phase(env, link, taps, p, tilt)
    await env.cycles(200)
    theta = await env.read(rm.CPR_PHASE) * 360.0 / 4096
    # j^r undoes a lock at tilt - theta when r * 90 + tilt - theta is a whole turn
    predicted = int(np.round((theta - tilt) / 90.0)) % 4
    agreements = []
    for rotation in range(4):
        tag = await env.apply({rm.DEMAP_CTRL: rotation << 8})
        await env.wait_not_busy()
        await env.cycles(20)
        first = len(env.beats)
        await env.cycles(150)
        beats = [beat for beat in env.beats[first:] if beat[0] > tag + 60]
        llr = beat_llrs(beats)
        decided = llr_symbols(llr)
        lag, _ = targets.find_lag(decided, np.sqrt(10.0) * link.symbols)
        bits = label_bits(link, lag, decided.size)
        agree = float(np.mean((llr < 0) == (bits == 1)))
        agreements.append(agree)
        env.log(f"ROTATION {rotation}: {len(beats)} beats, LLR signs agree with the labels "
                f"on {100 * agree:.2f} % of bits")
        record("rotation_steps", f"label agreement, ROTATION {rotation}", f"{100 * agree:.2f} %",
               "one setting >= 90 %, others <= 75 %", True)
    seconds = env.finish()
    matching = [rotation for rotation, agree in enumerate(agreements) if agree >= 0.90]
    others_low = all(agree <= 0.75 for rotation, agree in enumerate(agreements)
                     if rotation not in matching)
    passed = len(matching) == 1 and others_low and matching[0] == predicted
    env.log(f"theta {theta:.1f} deg, tilt {tilt:.1f} deg, predicted ROTATION {predicted}, "
            f"matching {matching}, {seconds:.1f} s wall")
    record("rotation_steps", "matching settings (predicted from theta)",
           f"{matching} ({predicted})", f"exactly [{predicted}]", passed)
    record("rotation_steps", "wall time", f"{seconds:.1f} s", "-", True)
    assert passed, f"matching settings {matching}, predicted {predicted}, agreement {agreements}"


@cocotb.test(skip=SHORT)
async def test_swap_discontinuity(dut):
    """Review case: the discontinuity bit is on the first block equalized
    after every bank swap, and moves to the next written block when a stall
    past the buffer depth drops the swapped block."""
    env, link, taps, p = await calibrated_env(dut, "swap discontinuity", REFERENCE_LINK, 30_000)
    await env.cycles(100)
    failures = []

    # swaps with TREADY high
    for turn in range(3):
        mark = len(env.beats)
        tag = await env.swap_to(taps * (1.0 + 0.01 * turn), p)
        await env.cycles(80)
        disc = [cycle for cycle, user, _ in env.beats[mark:] if user & TUSER_DISC]
        latency = [cycle - tag for cycle in disc]
        ok = latency == [LATENCY_14] if LANES == 14 else len(latency) == 1
        env.log(f"swap {turn}: tag cycle {tag}, discontinuity beats at {latency} cycles "
                f"after the tag")
        record("swap_discontinuity", f"discontinuity beats after swap {turn}, cycles from tag",
               latency, f"[{LATENCY_14}]", ok)
        if not ok:
            failures.append(f"swap {turn}: {latency}")

    # swap inside a stall past the buffer depth
    drops_before = await env.read(rm.DROP_COUNT)
    await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_DROP)
    bank = 1 - await env.active_bank()
    await env.load_bank(bank, taps, p)
    await env.wait_not_busy()
    mark = len(env.beats)
    tag = await env.apply({rm.FFE_CTRL: bank})
    arrival = tag + LATENCY_14 - out_model.LATENCY  # the swapped block reaches the buffer
    stall_cycles = 30
    fewest, most = (stall_cycles - BUFFER_DEPTH + out_model.LATENCY + extra for extra in (-4, 1))
    stall_start = arrival - 15
    env.tready = lambda cycle: 0 if stall_start <= cycle < stall_start + stall_cycles else 1
    await env.cycles(stall_start + stall_cycles + 60 - env.cycle_now())
    env.tready = 1
    drops = await env.read(rm.DROP_COUNT) - drops_before
    irq = await env.read(rm.IRQ_STATUS)
    after = [(cycle, user) for cycle, user, _ in env.beats[mark:] if cycle >= stall_start]
    users = [user for _, user in after]
    first_disc = users.index(next(u for u in users if u & TUSER_DISC)) if any(
        u & TUSER_DISC for u in users) else None
    disc_count = sum(1 for user in users if user & TUSER_DISC)
    ok = (first_disc == BUFFER_DEPTH and disc_count == 1
          and fewest <= drops <= most
          and irq & (1 << rm.IRQ_DROP) and not env.stability_errors)
    env.log(f"stall cycles {stall_start}..{stall_start + stall_cycles - 1}, swap tag {tag}, "
            f"swapped block reaches the buffer near {arrival}; drops {drops}; beats after the "
            f"stall with discontinuity at positions "
            f"{[n for n, user in enumerate(users) if user & TUSER_DISC]}; held-beat changes "
            f"{env.stability_errors[:4]}")
    record("swap_discontinuity", "position of the discontinuity beat after the stall",
           first_disc, BUFFER_DEPTH, first_disc == BUFFER_DEPTH)
    record("swap_discontinuity", "discontinuity beats after the stall", disc_count, 1,
           disc_count == 1)
    record("swap_discontinuity", f"DROP_COUNT for a {stall_cycles}-cycle stall", drops,
           f"{fewest}..{most}",
           fewest <= drops <= most)
    if not ok:
        failures.append("stall")
    seconds = env.finish()
    record("swap_discontinuity", "wall time", f"{seconds:.1f} s", "-", True)
    assert not failures, f"discontinuity errors: {failures}"


@cocotb.test(skip=not SHORT)
async def test_lms_stability(dut):
    """DR-8: from converged taps at 10 dB CSPR, k = 6 and k = 16 keep the
    MSE of the last 50 of 320 adapting blocks within 1 dB of frozen taps on
    the same symbols, and never saturate a tap. The MSE of the reference
    link moves by about 1 dB between 50-block windows, so the frozen blocks
    before the adaptation are only reported."""
    env, link, taps, p = await calibrated_env(dut, "LMS stability", REFERENCE_LINK,
                                              max(60_000, 1100 * SYMBOLS))
    blocks = 320

    def block_mse(blocks_z):
        lag, _ = targets.find_lag(blocks_z.ravel(), np.sqrt(10.0) * link.symbols)
        reference = np.sqrt(10.0) * link.symbols[lag:lag + blocks_z.size]
        return lag, targets.data_mse(blocks_z, reference.reshape(blocks_z.shape))

    # The reference link stays above the reset enter level, so the
    # decision-directed loop is forced to test its gain. Every restart
    # replays the stream from its first word, and adaptation starts only
    # after the hold that follows the soft reset of the restart.
    async def restart_frozen(step_k):
        origin = await env.restart(taps, p, {rm.LMS_CTRL: lms_ctrl(step_k=step_k, freeze=1,
                                                                   force_mode=2)})
        await env.cycles(max(0, origin - env.cycle_now()) + eq.RESET_HOLD + 60)

    # frozen taps over the whole window, for the same symbols
    await restart_frozen(10)
    _, z_reference = await symbol_stream(env, "u_cpr", "o_z_i", "o_z_q", blocks + 200)
    reference_lag, reference_mse = block_mse(z_reference)

    failures = []
    for step_k in (6, 16):
        await restart_frozen(step_k)
        _, z_frozen = await symbol_stream(env, "u_cpr", "o_z_i", "o_z_q", 80)
        await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_TAP_SAT)
        await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=step_k, force_mode=2)})
        _, z = await symbol_stream(env, "u_cpr", "o_z_i", "o_z_q", blocks)
        irq = await env.read(rm.IRQ_STATUS)

        _, frozen_mse = block_mse(z_frozen[-50:])
        lag, mse = block_mse(z)
        offset, rest = divmod(lag - reference_lag, SYMBOLS)
        aligned = rest == 0 and 0 <= offset and offset + mse.size <= reference_mse.size
        same = reference_mse[offset:offset + mse.size] if aligned else np.full(mse.size, np.nan)
        trace = [db(float(np.mean(mse[first:first + 50]))) for first in range(0, mse.size, 50)]
        frozen_trace = [db(float(np.mean(same[first:first + 50])))
                        for first in range(0, mse.size, 50)]
        late = db(float(np.mean(mse[-50:])))
        growth = late - db(float(np.mean(same[-50:])))
        window_growth = late - db(float(np.mean(frozen_mse)))
        saturated = bool(irq & (1 << rm.IRQ_TAP_SAT))
        passed = aligned and growth <= 1.0 and not saturated
        env.log(f"k = {step_k}: per 50 blocks adapting "
                + ", ".join(f"{value:.2f}" for value in trace)
                + " dB, frozen taps on the same symbols "
                + ", ".join(f"{value:.2f}" for value in frozen_trace)
                + f" dB; {window_growth:.2f} dB above the 50 frozen blocks before the "
                f"adaptation; TAP_SAT {saturated}")
        record("lms_stability", f"MSE growth at k = {step_k} over {mse.size} blocks, last 50 "
               "blocks against frozen taps on the same symbols",
               f"{growth:.2f} dB" if aligned else "streams not aligned", "<= 1.0 dB",
               aligned and growth <= 1.0)
        record("lms_stability", f"MSE per 50 blocks at k = {step_k}",
               " ".join(f"{value:.2f}" for value in trace), "-", True)
        record("lms_stability", "MSE per 50 blocks with frozen taps, same symbols",
               " ".join(f"{value:.2f}" for value in frozen_trace), "-", True)
        record("lms_stability", f"MSE growth at k = {step_k}, last 50 blocks against the 50 "
               "frozen blocks before the adaptation", f"{window_growth:.2f} dB", "-", True)
        record("lms_stability", f"TAP_SAT at k = {step_k}", saturated, False, not saturated)
        if not passed:
            failures.append(step_k)
    seconds = env.finish()
    record("lms_stability", "wall time", f"{seconds:.1f} s", "-", True)
    assert not failures, f"unstable or saturated at k = {failures}"


@cocotb.test(skip=SHORT)
async def test_guard_cases(dut):
    """DR-3: spike taps two places off centre at p = 0 and 1 make two guard
    shifts each, and SLIP_COUNT and the slip bit follow (s=+1, p=0) and
    (s=-1, p=1) only."""
    env, link, taps, p = await calibrated_env(dut, "guard cases", REFERENCE_LINK, 40_000)
    # no guard shift is decided in the hold after the soft reset of the calibration
    await env.cycles(eq.RESET_HOLD)
    holdoff = 255
    settings = {rm.LMS_CTRL: lms_ctrl(freeze=1, guard_en=1),
                rm.GUARD_CTRL: rm.GUARD_THRESH_MIN | holdoff << 16}
    env.flag("shift", env.dut.u_lms.o_shift_valid)
    env.probe("shift_dir", env.dut.u_lms.o_shift_dir, env.dut.u_lms.o_shift_valid)
    failures = []
    for position, window in ((14, 0), (14, 1), (10, 0), (10, 1)):
        direction = 1 if position > targets.CENTRE else -1
        shifts_before = len(env.flags["shift"][1])
        await env.swap_to(spike(position), window, settings)
        expected_p = window
        for shift in range(2):
            slips_before = await env.read(rm.SLIP_COUNT)
            mark = len(env.beats)
            deadline = env.cycle_now() + holdoff + 60
            while len(env.flags["shift"][1]) < shifts_before + shift + 1 and \
                    env.cycle_now() < deadline:
                await env.cycles(8)
            seen = len(env.flags["shift"][1]) >= shifts_before + shift + 1
            await env.cycles(60)
            slips = await env.read(rm.SLIP_COUNT) - slips_before
            slip_beats = sum(1 for _, user, _ in env.beats[mark:] if user & TUSER_SLIP)
            expected = int((direction == 1 and expected_p == 0) or
                           (direction == -1 and expected_p == 1))
            directions = [word for _, word in env.probes["shift_dir"][2]]
            direction_ok = seen and directions[-1] == (0 if direction == 1 else 1)
            ok = seen and direction_ok and slips == expected and slip_beats == expected
            env.log(f"spike at {position}, p {window}, shift {shift + 1} (s = {direction:+d}, "
                    f"p = {expected_p}): shift seen {seen}, direction ok {direction_ok}, "
                    f"SLIP_COUNT +{slips}, slip beats {slip_beats}, expected {expected}")
            record("guard_cases", f"SLIP_COUNT increment and slip beats, s = {direction:+d}, "
                   f"p = {expected_p} (spike {position}, shift {shift + 1})",
                   f"{slips}, {slip_beats}" if seen else "no shift", f"{expected}, {expected}",
                   ok)
            if not ok:
                failures.append((position, window, shift + 1))
            expected_p = (expected_p - direction) % 2
        await env.cycles(holdoff + 40)
        extra = len(env.flags["shift"][1]) - shifts_before - 2
        record("guard_cases", f"shifts beyond two, spike {position}, p {window}", extra, 0,
               extra == 0)
        if extra:
            failures.append((position, window, "extra shifts"))
    seconds = env.finish()
    record("guard_cases", "wall time", f"{seconds:.1f} s", "-", True)
    assert not failures, f"guard cases failed: {failures}"


# ADAPTATION ACROSS A SOFT RESET
def nco_recorder(env, store):
    """Observer that keeps the NCO output blocks while ``store['on']``."""
    nco = env.units["nco"]

    def observe(cycle, entry, rst_n, data):
        if store["on"] and env.read_bit(nco.o_valid):
            store["blocks"].append((cycle, env.read_array(nco.o_i, LANES, 10, True),
                                    env.read_array(nco.o_q, LANES, 10, True)))
    return observe


def view_words(view):
    """TAP_WDATA words of a model bank view, p last."""
    words = []
    for tap in range(eq.TAPS):
        low = int(view.acc_i[tap] >> 12) & 0xFFFF
        high = int(view.acc_q[tap] >> 12) & 0xFFFF
        words.append(high << 16 | low)
    return words + [view.p]


async def register_mse(env, reads=16, spacing=8):
    values = []
    for _ in range(reads):
        values.append(await env.read(rm.MSE))
        await env.cycles(spacing)
    return float(np.mean(values))


@cocotb.test(skip=SHORT)
async def test_soft_reset_adaptation(dut):
    """Forced decision-directed adaptation at k = 6 across a soft reset, with
    the carrier loop at its reset shift: the update presented in the first
    soft-reset cycle is dropped, no tap moves during the hold, and the MSE
    after the hold is within 1 dB of its level before the reset. Every unit
    from the FFE on is compared with the model."""
    name = "soft reset adaptation"
    link = make_link(SEED + sum(map(ord, name)), 2600 * SYMBOLS, **REFERENCE_LINK)
    env = EqEnv(dut, name)
    await env.start()
    await env.reset()
    env.background = env.stream_source(link.codes)
    await env.apply(base_settings(link))
    await env.wait_not_busy()
    failures = []

    # firmware taps from the NCO output
    store = {"on": False, "blocks": []}
    env.observers.append(nco_recorder(env, store))
    await env.cycles(150)
    store["on"] = True
    await env.cycles(max(30, 2800 // LANES) + 2)
    store["on"] = False
    cycles = np.array([cycle for cycle, _, _ in store["blocks"]])
    assert cycles.size and np.all(np.diff(cycles) == 1), "NCO output not continuous"
    baseband = np.concatenate([i + 1j * q for _, i, q in store["blocks"]]) / targets.FIELD_SCALE
    taps, p, snr, offset, angle = firmware_taps(baseband, link)
    env.dut._log.info(f"{name}: firmware taps, float SNR {snr:.2f} dB, p {p}")
    for index, word in enumerate(targets.tap_words(taps)):
        await env.tap_write(1, index, word)
    await env.tap_write(1, targets.TAPS, p)
    await env.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: CARRIER_SHIFT_RESET << 4,
                     rm.LMS_CTRL: lms_ctrl(step_k=6, freeze=1, force_mode=2)})
    await env.wait_not_busy()
    await env.cycles(150)

    # steady state at k = 6
    await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=6, force_mode=2)})
    await env.wait_not_busy()
    await env.cycles(300)
    before = await register_mse(env)

    # soft reset with an update on the port in its first cycle
    await env.write(rm.CTRL, 1)
    last_before = env.edge_cycle_now()
    updates = env.model.statistics["updates"]
    words_before = view_words(env.model.views[last_before])
    await env.cycles(6)
    first = env.history.get(last_before + 1)
    presented = bool(first is not None and first.lms.upd_valid
                     and (np.any(first.lms.upd_delta_i) or np.any(first.lms.upd_delta_q)))
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(6)
    snapshot = []
    for index in range(targets.TAPS + 1):
        await env.write(rm.SNAP_INDEX, index)
        snapshot.append(await env.read(rm.SNAP_DATA))
    wanted = [env.model.snapshot_word(index) for index in range(targets.TAPS + 1)]
    await env.write(rm.CTRL, 0)
    release = env.edge_cycle_now() + 1
    kept = snapshot == words_before
    env.dut._log.info(f"{name}: update with a nonzero increment on the port in the first "
                      f"soft-reset cycle {presented}, snapshot equals the taps before the reset "
                      f"{kept}, equals the model {snapshot == wanted}")
    record("soft_reset_adaptation", "update in the first soft-reset cycle presented and dropped",
           f"{presented}, {kept}", "True, True", presented and kept)
    if not (presented and kept and snapshot == wanted):
        failures.append("update in the soft-reset cycle")

    # hold after the soft reset
    held = env.model.statistics["held"]
    while env.model.reset_hold:
        await env.cycles(1)
        assert env.cycle - release < 4 * eq.RESET_HOLD, "the hold never ended"
    quiet = env.model.statistics["updates"] == updates
    ended = env.cycle - release

    # adaptation resumes
    await env.cycles(300)
    blocks_held = env.model.statistics["held"] - held
    env.dut._log.info(f"{name}: {blocks_held} blocks held, hold ended {ended} cycles after the "
                      f"release, taps unchanged until then {quiet}")
    record("soft_reset_adaptation", "blocks held after the soft reset", blocks_held,
           eq.RESET_HOLD, blocks_held == eq.RESET_HOLD)
    if blocks_held != eq.RESET_HOLD or not quiet:
        failures.append("hold")

    after = await register_mse(env)
    growth = mse_db(after) - mse_db(before)
    env.dut._log.info(f"{name}: MSE register {mse_db(before):.2f} dB before the soft reset, "
                      f"{mse_db(after):.2f} dB after the hold and 300 blocks")
    record("soft_reset_adaptation", "MSE growth across the soft reset at k = 6",
           f"{growth:.2f} dB", "<= 1.0 dB", growth <= 1.0)
    if growth > 1.0:
        failures.append("MSE growth")
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=50)
    assert not failures, f"soft reset adaptation failed: {failures}"


@cocotb.test(skip=SHORT)
async def test_soft_reset_cancels_shift(dut):
    """A guard shift that leaves in the first cycle of a soft reset is
    cancelled: no shift on the port, no slip, and the bank keeps its taps and
    p, read back by snapshot and compared with the model."""
    name = "soft reset cancels shift"
    link = make_link(SEED + sum(map(ord, name)), 600 * SYMBOLS, **REFERENCE_LINK)
    env = EqEnv(dut, name)
    await env.start()
    await env.reset()
    env.background = env.stream_source(link.codes)
    holdoff = 64
    await env.apply({**base_settings(link), rm.LMS_CTRL: lms_ctrl(freeze=1, guard_en=1),
                     rm.GUARD_CTRL: rm.GUARD_THRESH_MIN | holdoff << 16})
    await env.wait_not_busy()
    for index, word in enumerate(targets.tap_words(spike(targets.CENTRE + 2))):
        await env.tap_write(1, index, word)
    await env.tap_write(1, targets.TAPS, 0)
    await env.apply({rm.FFE_CTRL: 1})
    await env.wait_not_busy()

    # The hold-off loaded by the swap runs out first, so the decision cycle
    # is known from the model one cycle ahead; the write's access phase is
    # placed in that cycle, and the shift leaves in the first soft-reset cycle.
    while env.model.hold != 1:
        await env.cycles(1)
        assert env.cycle < 4000, "no guard hold-off to wait for"
    result = await env.apb.transfer(True, rm.CTRL, 1, aligned=True)
    env.note_write(env.edge_cycle_now(), rm.CTRL, 1, 0xF, result.error)
    last_before = env.edge_cycle_now()
    words_before = view_words(env.model.views[last_before])
    await env.cycles(8)
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(6)
    snapshot = []
    for index in range(targets.TAPS + 1):
        await env.write(rm.SNAP_INDEX, index)
        snapshot.append(await env.read(rm.SNAP_DATA))
    wanted = [env.model.snapshot_word(index) for index in range(targets.TAPS + 1)]
    await env.write(rm.CTRL, 0)
    await env.cycles(60)
    slips = await env.read(rm.SLIP_COUNT)
    cancelled = env.model.statistics["cancelled"]
    shifts = env.model.statistics["shifts"]
    env.dut._log.info(f"{name}: shifts cancelled by the soft reset {cancelled}, shifts made "
                      f"{shifts}, SLIP_COUNT {slips}, snapshot equals the taps before the reset "
                      f"{snapshot == words_before}, equals the model {snapshot == wanted}")
    record("soft_reset_cancels_shift", "shifts cancelled, shifts made, SLIP_COUNT",
           f"{cancelled}, {shifts}, {slips}", "1, 0, 0", (cancelled, shifts, slips) == (1, 0, 0))
    record("soft_reset_cancels_shift", "snapshot equals the taps before the soft reset",
           snapshot == words_before, True, snapshot == words_before)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=20)
    assert cancelled == 1, "the case was not reached: no shift left in the soft-reset cycle"
    assert shifts == 0 and slips == 0, f"{shifts} shifts and {slips} slips after the cancel"
    assert snapshot == words_before == wanted, "the bank changed in the soft reset"
