import os

import cocotb
import numpy as np

from model import recon, stimulus
from model import regs as rm
from model.fixed import to_signed
from model.recon import Cycle, ReconConfig
from test_equalizer import EqEnv

LANES = int(os.environ.get("BQK_LANES", "140"))
LOW_CSPR = int(os.environ.get("BQK_LOW_CSPR", "0"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SYMBOLS = LANES // 2

# LIMITS FROM THE SPECIFICATION
AGC_SHIFTS = (rm.AGC_LOOP_SHIFT_MIN, 15)
CARRIER_SHIFTS = (rm.CARRIER_LOOP_SHIFT_MIN, 15)
AGC_ACC_MAX = (1 << 28) - 1
CARRIER_ACC_LIMIT = 1 << 25
GAIN_MAX = 0xFFF
LEVEL_LIMIT = 512
INT_LIMIT = 2047
LOOP_DELAY = {"agc": 7, "carrier": 5}

STEP_DB = -3.0
ADC_SCALE = 64.0
# A loop counts as settled when its last eight readings, about 110 blocks,
# are within this fraction of the target (of the level before the step for
# the carrier). The band leaves room for the block-to-block noise of the
# link, which the carrier loop at shift 2 amplifies with its 10 dB of peaking.
SETTLE_FRACTION = {"agc": 0.02, "carrier": 0.04}
SETTLE_LSB = 4
# Blocks run after the step at the largest shift. Its time constant is about
# 2^15 blocks, far beyond a suite's time, so only the start of the response
# is compared with the first-order loop. The low-CSPR build simulates more
# slowly and runs fewer blocks to keep its suite near five minutes.
SLOW_BLOCKS = {"agc": 1200, "carrier": 2400} if LOW_CSPR else {"agc": 2000, "carrier": 3000}
SLOW_TOLERANCE = 0.3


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


class LoopsEnv(EqEnv):
    """The equalizer environment with the reconstruction model run beside
    it. The reconstruction model takes the ADC stream and is compared with
    the units up to the FFE input, and the equalizer model takes the FFE
    input and is compared up to the stream, so every LLR block is checked
    against the chained model."""

    def __init__(self, dut, name):
        super().__init__(dut, name, input_unit="decim" if LOW_CSPR else "nco")
        self.recon = recon.Recon(LANES, low_cspr=LOW_CSPR)
        self.recon_units = {}
        for unit in self.recon.outputs:
            try:
                self.recon_units[unit] = self.find_unit("u_" + unit)
            except AttributeError:
                self.missing.append(unit)
        self.recon_expected = None
        self.recon_pending = ReconConfig()
        self.recon_applies = {}
        self.recon_checked = {unit: 0 for unit in self.recon.outputs}
        self.last_rst_n = 1
        self.stepped = False
        self.step_cycle = None
        self.gain_log = {}  # cycle: gain of the latest valid block at the ingress output
        self.level_log = {}
        self.gain = 0x100
        self.level = 0
        self.limits = []
        self.saturated = 0
        self.observers.append(self.recon_cycle)

    def find_unit(self, name):
        """A unit of the top, also one inside a generate block of the build."""
        try:
            return getattr(self.dut, name)
        except AttributeError:
            pass
        for scope in self.dut:
            try:
                handle = getattr(scope, name)
            except (AttributeError, TypeError):
                continue
            self.dut._log.info(f"{name} found in {scope._name}")
            return handle
        raise AttributeError(name)

    # SOURCE WITH AN INTENSITY STEP
    def step_source(self, before, after):
        blocks = {False: stimulus.blocks(before, LANES), True: stimulus.blocks(after, LANES)}
        index = 0
        while True:
            if self.stepped and self.step_cycle is None:
                self.step_cycle = self.cycle
            chosen = blocks[self.stepped]
            yield {"valid": 1, "data": chosen[index % len(chosen)]}
            index += 1

    # RECONSTRUCTION MODEL
    def note_write(self, cycle, address, data, strobe, error):
        super().note_write(cycle, address, data, strobe, error)
        if (address & 0xFFC) == rm.CMD and strobe & 1 and data & rm.CMD_APPLY:
            self.recon_applies[cycle] = recon_config(self.shadows)

    def recon_cycle(self, c, entry, rst_n, data):
        if self.armed and self.recon_expected is not None:
            self.recon_compare(c)
        apply = 0
        if not self.last_rst_n:
            self.recon_pending = ReconConfig()
            self.recon_applies.clear()
        elif c - 1 in self.recon_applies:
            self.recon_pending = self.recon_applies.pop(c - 1)
            apply = 1
        inputs = Cycle(rst_n=rst_n, soft_rst=self.ctrl, adc_valid=entry["valid"],
                       adc_data=np.asarray(data, dtype=np.int64), apply=apply,
                       pending=self.recon_pending)
        self.recon_expected = self.recon.step(inputs)
        self.last_rst_n = rst_n
        self.loop_state(c + 1)

    def loop_state(self, c):
        ingress = self.recon_expected["ingress"]
        carrier = self.recon_expected["carrier"]
        if ingress.valid:
            self.gain = ingress.extra["gain"]
            self.saturated += int(np.sum(np.abs(np.asarray(ingress.data)) >= INT_LIMIT))
        if carrier.valid:
            self.level = carrier.extra["level"]
        self.gain_log[c] = self.gain
        self.level_log[c] = self.level
        self.gain_log.pop(c - 64, None)
        self.level_log.pop(c - 64, None)
        acc = self.recon.ingress.acc
        if acc <= 0 or acc >= AGC_ACC_MAX:
            self.limits.append((c, "AGC accumulator", acc))
        acc = self.recon.carrier.acc
        if acc <= -CARRIER_ACC_LIMIT or acc >= CARRIER_ACC_LIMIT - 1:
            self.limits.append((c, "carrier accumulator", acc))

    def recon_compare(self, c):
        last = list(self.recon_expected)[-1]
        for unit, want in self.recon_expected.items():
            handle = self.recon_units[unit]
            for port, value in (("o_valid", want.valid), ("o_apply", want.apply)):
                seen = self.read_int(getattr(handle, port))
                if seen != value:
                    self.mismatch(unit, c, f"{port} {seen} expected {value}")
            if not want.valid:
                continue
            if unit == "ingress":
                self.same_scalar(unit, c, handle.o_gain, want.extra["gain"], "o_gain")
            if unit == "carrier":
                self.same_scalar(unit, c, handle.o_level, want.extra["level"] & 0x3FF, "o_level")
            if unit == last:
                for port, lanes in (("o_i", want.data[0]), ("o_q", want.data[1])):
                    lanes = np.asarray(lanes)
                    seen = self.read_array(getattr(handle, port), lanes.size, 10, True)
                    if seen is None:
                        self.mismatch(unit, c, f"{port} has unknown bits")
                        continue
                    wrong = np.nonzero(seen != lanes)[0]
                    if wrong.size:
                        lane = int(wrong[0])
                        self.mismatch(unit, c, f"{port} differs in {wrong.size} lanes, lane "
                                               f"{lane}: seen {int(seen[lane])} expected "
                                               f"{int(lanes[lane])}")
            self.recon_checked[unit] += 1

    def same_scalar(self, unit, c, handle, want, port):
        seen = self.read_int(handle)
        if seen != want:
            self.mismatch(unit, c, f"{port} {seen} expected {want}")

    # MONITORS
    async def monitor(self, blocks, spacing=8):
        """AGC_GAIN and CARRIER_EST read every ``spacing`` cycles for
        ``blocks`` cycles, each checked against the model's values of the
        last 16 cycles; returns (cycle, gain, level) per reading."""
        readings = []
        end = self.cycle + blocks
        while self.cycle < end:
            gain = await self.read(rm.AGC_GAIN)
            gain_cycle = self.edge_cycle_now()
            level = to_signed(await self.read(rm.CARRIER_EST), 10)
            level_cycle = self.edge_cycle_now()
            recent_gain = {self.gain_log.get(cycle) for cycle in range(gain_cycle - 16, gain_cycle + 1)}
            recent_level = {to_signed(self.level_log.get(cycle, 0) & 0x3FF, 10)
                            for cycle in range(level_cycle - 16, level_cycle + 1)}
            if gain not in recent_gain:
                self.mismatch("regs", gain_cycle, f"AGC_GAIN 0x{gain:03x} not among the model's "
                                                  f"gains {sorted(g for g in recent_gain if g is not None)}")
            if level not in recent_level:
                self.mismatch("regs", level_cycle, f"CARRIER_EST {level} not among the model's "
                                                   f"levels {sorted(recent_level)}")
            readings.append((gain_cycle, gain, level))
            await self.cycles(spacing)
        return readings


# STIMULUS
def step_link(name):
    rng = np.random.default_rng(SEED + sum(map(ord, name)))
    link = stimulus.make_link(rng, 1200 * SYMBOLS, stimulus.LinkConfig(adc_scale=ADC_SCALE))
    after = stimulus.quantize(link.intensity * 10 ** (STEP_DB / 10), ADC_SCALE,
                              link.config.dark_level)
    return link, link.codes, after


def target_gain(codes):
    """Gain (unsigned 4.8) that brings the mean intensity to IREF."""
    return 256 * recon.IREF / float(np.mean(codes))


async def loops_env(dut, name, settings):
    """Environment on a link with its step; ``settings`` maps the codes
    before the step to the first shadow values."""
    env = LoopsEnv(dut, name)
    await env.start()
    await env.reset()
    link, before, after = step_link(name)
    env.background = env.step_source(before, after)
    word = stimulus.offset_word(link.offset_hz, negate=False)
    await env.apply({rm.NCO_FREQ: word, **settings(before)})
    await env.wait_not_busy()
    return env, before, after


def settled(readings, column, target, tolerance):
    """The last eight readings all within tolerance."""
    last = [reading[column] for reading in readings[-8:]]
    return max(abs(value - target) for value in last) <= tolerance, last


def limit_report(env, readings, loop):
    values = [reading[1 if loop == "agc" else 2] for reading in readings]
    at_limit = [value for value in values if
                (loop == "agc" and value in (0, GAIN_MAX)) or
                (loop == "carrier" and abs(value) >= LEVEL_LIMIT - 1)]
    return at_limit, list(env.limits), env.saturated


async def slow_case(env, loop, shift, start, target, column):
    """Step at the largest shift: direction, no limit, and the distance
    moved against the first-order loop with gain 2^-shift (divided by the
    gain for the AGC)."""
    readings = await env.monitor(SLOW_BLOCKS[loop])
    deviation = start - target
    seen = readings[-1][column]
    blocks = max(readings[-1][0] - env.step_cycle - LOOP_DELAY[loop], 0)
    gain = 2.0 ** -shift * (256 / target if loop == "agc" else 1.0)
    predicted = target + deviation * (1 - gain) ** blocks
    moved, expected = start - seen, start - predicted
    toward = np.sign(moved) == np.sign(deviation) if moved else False
    close = abs(moved - expected) <= max(2.0, SLOW_TOLERANCE * abs(expected))
    return readings, seen, predicted, blocks, bool(toward and close)


# TESTS
@cocotb.test()
async def test_agc_step(dut):
    """AGC loop at LOOP_SHIFT 3 and 15 after a 3 dB intensity step: settles
    (shift 3) or moves as the first-order loop (shift 15), never reaches a
    limit, and every block is bit-exact with the model."""
    low, high = AGC_SHIFTS
    env, before, after = await loops_env(dut, "AGC step", lambda codes: {
        rm.AGC_CTRL: 0x02 | low << 4, rm.AGC_GAIN_SET: int(round(target_gain(codes))),
        rm.CARRIER_CTRL: 4 << 4})
    gain_before = target_gain(before)
    gain_after = target_gain(after)
    failures = []

    # smallest shift, written as 0 and stored as the smallest stable shift
    await env.apply({rm.AGC_CTRL: 0})
    await env.wait_not_busy()
    stored = await env.read(rm.AGC_CTRL) >> 4 & 0xF
    if stored != low:
        failures.append(f"LOOP_SHIFT 0 stored as {stored}")
    await env.cycles(60)
    env.stepped = True
    readings = await env.monitor(480)
    ok, last = settled(readings, 1, gain_after, SETTLE_FRACTION["agc"] * gain_after)
    at_limit, limits, saturated = limit_report(env, readings, "agc")
    peak = max(reading[1] for reading in readings)
    dut._log.info(f"AGC shift {low}: gain 0x{int(round(gain_before)):03x} to target "
                  f"{gain_after:.1f} (0x{int(round(gain_after)):03x}), peak 0x{peak:03x}, last "
                  f"readings {[hex(value) for value in last]}, settled {ok}, limits "
                  f"{at_limit + limits}, saturated samples {saturated}")
    if not ok or at_limit or limits or saturated:
        failures.append(f"shift {low}")

    # largest shift, from the gain of the first level again
    await env.apply({rm.AGC_CTRL: 0x02 | high << 4, rm.AGC_GAIN_SET: int(round(gain_before))})
    await env.wait_not_busy()
    env.stepped = False
    env.step_cycle = None
    await env.cycles(20)
    await env.apply({rm.AGC_CTRL: high << 4})
    await env.wait_not_busy()
    await env.cycles(30)
    start = await env.read(rm.AGC_GAIN)
    env.stepped = True
    readings, seen, predicted, blocks, ok = await slow_case(env, "agc", high, start, gain_after, 1)
    at_limit, limits, saturated = limit_report(env, readings, "agc")
    dut._log.info(f"AGC shift {high}: from 0x{start:03x} toward {gain_after:.1f}, after {blocks} "
                  f"blocks 0x{seen:03x}, first-order loop {predicted:.1f}, as expected {ok}, "
                  f"limits {at_limit + limits}, saturated samples {saturated}; the loop's time "
                  f"constant is about {2 ** high * gain_after / 256:.0f} blocks, so it is not "
                  f"run to settling")
    if not ok or at_limit or limits or saturated:
        failures.append(f"shift {high}")

    env.background = env.idle_source()
    await env.drain()
    dut._log.info(f"reconstruction units compared: {env.recon_checked}")
    env.finish(minimum=200)
    assert not failures, f"AGC loop failed at {failures}"


@cocotb.test()
async def test_carrier_step(dut):
    """Carrier loop at LOOP_SHIFT 2 and 15 after a 3 dB intensity step with
    the AGC gain held: settles (shift 2) or moves as the first-order loop
    (shift 15), never reaches a limit, and every block is bit-exact with the
    model."""
    low, high = CARRIER_SHIFTS
    env, before, after = await loops_env(dut, "carrier step", lambda codes: {
        rm.AGC_CTRL: 0x02 | 9 << 4, rm.AGC_GAIN_SET: int(round(target_gain(codes))),
        rm.CARRIER_CTRL: 4 << 4})
    failures = []
    ratio = 10 ** (STEP_DB / 20)  # the field follows the square root of the intensity

    # level before the step, from a fast loop
    await env.cycles(200)
    readings = await env.monitor(64)
    level_before = float(np.mean([reading[2] for reading in readings]))

    # smallest shift, written as 0 and stored as the smallest stable shift
    await env.apply({rm.CARRIER_CTRL: 0})
    await env.wait_not_busy()
    stored = await env.read(rm.CARRIER_CTRL) >> 4 & 0xF
    if stored != low:
        failures.append(f"LOOP_SHIFT 0 stored as {stored}")
    await env.cycles(30)
    env.stepped = True
    level_after = ratio * level_before
    readings = await env.monitor(250)
    ok, last = settled(readings, 2, level_after,
                       max(SETTLE_LSB, SETTLE_FRACTION["carrier"] * level_before))
    at_limit, limits, saturated = limit_report(env, readings, "carrier")
    low_peak = min(reading[2] for reading in readings)
    dut._log.info(f"carrier shift {low}: level {level_before:.1f} to {level_after:.1f}, lowest "
                  f"{low_peak}, last readings {last}, settled {ok}, limits "
                  f"{at_limit + limits}, saturated samples {saturated}")
    if not ok or at_limit or limits or saturated:
        failures.append(f"shift {low}")

    # largest shift, from the level before the step again
    await env.apply({rm.CARRIER_CTRL: 0x02 | high << 4,
                     rm.CARRIER_SET: int(round(level_before)) & 0x3FF})
    await env.wait_not_busy()
    env.stepped = False
    env.step_cycle = None
    await env.cycles(20)
    await env.apply({rm.CARRIER_CTRL: high << 4})
    await env.wait_not_busy()
    await env.cycles(30)
    start = to_signed(await env.read(rm.CARRIER_EST), 10)
    env.stepped = True
    readings, seen, predicted, blocks, ok = await slow_case(env, "carrier", high, start,
                                                            level_after, 2)
    at_limit, limits, saturated = limit_report(env, readings, "carrier")
    dut._log.info(f"carrier shift {high}: from {start} toward {level_after:.1f}, after {blocks} "
                  f"blocks {seen}, first-order loop {predicted:.1f}, as expected {ok}, limits "
                  f"{at_limit + limits}, saturated samples {saturated}; the loop's time "
                  f"constant is about {2 ** high} blocks, so it is not run to settling")
    if not ok or at_limit or limits or saturated:
        failures.append(f"shift {high}")

    env.background = env.idle_source()
    await env.drain()
    dut._log.info(f"reconstruction units compared: {env.recon_checked}")
    env.finish(minimum=200)
    assert not failures, f"carrier loop failed at {failures}"
