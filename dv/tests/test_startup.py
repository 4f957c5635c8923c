import os

import cocotb
import numpy as np

# The 2-sps suites pass no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_lowcspr as top  # noqa: E402
from model import regs as rm  # noqa: E402
from model import stimulus, targets  # noqa: E402

LANES = top.LANES
SYMBOLS = LANES // 2
ES_16QAM = 10

# LMS SETTINGS
LMS_CTRL_RESET = rm.SHADOWS[rm.LMS_CTRL][0]
WINDOW_RESET = rm.SHADOWS[rm.LMS_POWER_WINDOW][0]
CARRIER_CTRL_RESET = rm.SHADOWS[rm.CARRIER_CTRL][0]
MSE_NEVER = 0xFFFF  # ENTER always met once the MSE has settled, EXIT never
POWER_V = round(2 ** 16 / SYMBOLS)
LONG_SPAN = 4000  # symbols of the running means of K in 16-QAM
SHORT_SPAN = 1000
E64 = 1  # added to both span shifts in 64-QAM

# RUN LENGTHS IN BLOCKS
SETTLE_BLOCKS = 200
CALIBRATION_BLOCKS = 400
STATISTICS_BLOCKS = 250  # forced RD and frozen, so W and the MSE see the new taps
DD_LIMIT_BLOCKS = 4000
SETTLE_WINDOWS = 6  # blocks in decision-directed mode before the last window, in windows
MEASURE_BLOCKS = 300
FORCED_RD_BLOCKS = 2000
FORCED_RD_WINDOW = 300

# LIMITS
START_ABOVE_DB = 10.0  # float output MSE of the start taps over that of the float taps
START_GAIN = 0.35
GAIN_LIMIT_DB = 1.0  # start-up: output gain against the float taps' gain
FORCED_RD_MSE_DB = 1.0
FORCED_RD_GAIN_DB = 0.5


def lms_ctrl(step_k=10, freeze=0, force=0):
    return step_k | freeze << 8 | force << 9


def window(low, high):
    return (high & 0xFF) << 8 | (low & 0xFF)


def span_shifts(qam64):
    """NL and NS of the running means of K in an order."""
    return tuple(int(round(np.log2(span / SYMBOLS))) + qam64 * E64
                 for span in (LONG_SPAN, SHORT_SPAN))


def equalizer_settings(shadows):
    """The shared bench's settings with the power window of the pending set."""
    config = PLAIN_SETTINGS(shadows)
    value = shadows[rm.LMS_POWER_WINDOW]
    config.lms.power_low = value & 0xFF
    config.lms.power_high = value >> 8 & 0xFF
    return config


def regs_inputs(self, port):
    """The shared bench's register inputs, keeping the LMS outputs of the
    cycle for the port comparison."""
    self.lms_now = self.equalizer.current.lms
    return PLAIN_REGS_INPUTS(self, port)


# The shared bench maps no LMS_POWER_WINDOW into the model's settings, so a
# write of it would reach the design alone.
PLAIN_SETTINGS = top.equalizer_settings
top.equalizer_settings = equalizer_settings
PLAIN_REGS_INPUTS = top.TopModel.regs_inputs
top.TopModel.regs_inputs = regs_inputs


class StartupEnv(top.TopEnv):
    """Top-level bench that also records the LMS sample input and the phase
    tracker output of the design, sampled with the model comparison."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.recording = {}

    def log(self, text):
        self.dut._log.info(f"{self.name}: {text}")

    def compare(self, c, regs_out, stream):
        super().compare(c, regs_out, stream)
        self.compare_lms(c)
        for name, (valid, ports, records) in self.recording.items():
            if self.sample(valid):
                records.append((c, [handle.value.to_unsigned() for handle in ports]))

    def compare_lms(self, c):
        """Mode, mode change pulse, 64-QAM stage and running means on the LMS
        ports in every cycle."""
        lms = self.dut.u_lms
        want = self.model.lms_now
        for port, value in (("o_dd_mode", want.dd_mode), ("o_mode_change", want.mode_change),
                            ("o_cm_stage", want.cm_stage), ("o_z2_mean", want.z2_mean),
                            ("o_z4_mean", want.z4_mean)):
            seen = self.sample(getattr(lms, port))
            if seen != value:
                self.mismatch(c, f"u_lms.{port} {seen} expected {value}")

    def record(self, name, valid, *ports):
        self.recording[name] = (valid, ports, [])

    def stop(self, name):
        return self.recording.pop(name)[2]

    async def dd_mode(self):
        return bool(await self.read(rm.STATUS) & rm.STATUS_DD_MODE)


def unpack(records, count, width):
    cycles = np.array([cycle for cycle, _ in records])
    assert cycles.size and np.all(np.diff(cycles) == 1), "recorded blocks not consecutive"
    parts = [targets.unpack_words([words[index] for _, words in records], count, width)
             for index in range(2)]
    return cycles, parts[0] + 1j * parts[1]


async def ffe_input(env, blocks):
    """FFE input of the design over ``blocks`` consecutive blocks, field units."""
    lms = env.dut.u_lms
    env.record("x", lms.i_x_valid, lms.i_x_i, lms.i_x_q)
    await env.cycles(blocks + 2)
    _, x = unpack(env.stop("x"), LANES, 10)
    return x.ravel() / targets.FIELD_SCALE


async def output_symbols(env, blocks):
    """Phase tracker output of the design over ``blocks`` blocks,
    constellation units."""
    cpr = env.dut.u_cpr
    env.record("z", cpr.o_valid, cpr.o_z_i, cpr.o_z_q)
    await env.cycles(blocks)
    _, z = unpack(env.stop("z"), SYMBOLS, 12)
    return z / targets.SOFT_SCALE


def firmware_taps(baseband, link):
    """Least-squares taps and window phase from the recorded FFE input, in
    constellation units, as firmware would compute them from known symbols."""
    offset, _ = targets.find_lag(baseband, link.baseband)
    padded = np.zeros(link.baseband.size, dtype=complex)
    padded[offset:offset + baseband.size] = baseband
    first = offset // 2 + 16
    count = (baseband.size - 60) // 2
    reference = np.sqrt(10.0) * link.symbols
    snr, delay, taps = targets.best_float_ffe(padded, reference, first, count)
    matrix = targets.window_matrix(padded, first, count, delay)
    return {"taps": taps, "p": (delay - offset) % 2, "snr": snr, "matrix": matrix,
            "reference": reference[first:first + count]}


def float_figures(fit, taps):
    """Output gain and MSE (relative to Es) of taps on the calibration record."""
    z = fit["matrix"] @ taps
    reference = fit["reference"]
    gain = abs(np.vdot(reference, z) / np.vdot(reference, reference))
    return gain, np.mean(np.abs(z - reference) ** 2) / ES_16QAM


def dispersed_taps(fit, above_db):
    """Float taps followed by the inverse of a residual fibre dispersion,
    with the length chosen so that the float output MSE is closest to
    ``above_db`` over that of the float taps. The excess is in-band ISI, as
    a preload computed for the wrong length leaves it."""
    _, base = float_figures(fit, fit["taps"])
    best = None
    for length in np.arange(1.0, 80.0, 1.0):
        residual = targets.dispersion_taps(length, gain=1.0)
        taps = np.convolve(fit["taps"], residual)[targets.CENTRE:targets.CENTRE + targets.TAPS]
        error = abs(targets.db(float_figures(fit, taps)[1] / base) - above_db)
        if best is None or error < best[0]:
            best = (error, length, taps)
    return best[2]


def output_figures(z, link):
    """Output gain and MSE of soft symbols against the sent symbols, after
    the best of the four phase tracker rotations."""
    soft = z.ravel()
    reference = np.sqrt(10.0) * link.symbols
    lag, _ = targets.find_lag(soft[:min(soft.size, 4000)], reference)
    sent = reference[lag:lag + soft.size]
    gains = [np.vdot(sent * 1j ** turn, soft) / np.vdot(sent, sent) for turn in range(4)]
    gain = max(gains, key=abs)
    mse = np.mean(targets.data_mse(z, sent.reshape(z.shape)))
    return abs(gain), mse


async def reference_env(dut, name, blocks):
    """Bench on the reference link of the build, LMS frozen in forced RD,
    with float taps trained on the recorded FFE input."""
    env = StartupEnv(dut, name)
    await env.start()
    await env.reset()
    link = top.link_codes(env.rng, (blocks + 2 * SETTLE_BLOCKS) * SYMBOLS)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await env.apply({**top.base_settings(env.word), rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    await env.cycles(SETTLE_BLOCKS // 2)
    await env.apply({rm.CARRIER_CTRL: CARRIER_CTRL_RESET})
    await env.cycles(SETTLE_BLOCKS)
    fit = firmware_taps(await ffe_input(env, CALIBRATION_BLOCKS), link)
    gain, mse = float_figures(fit, fit["taps"])
    env.log(f"float taps: SNR {fit['snr']:.2f} dB, output gain {gain:.3f}, MSE "
            f"{targets.db(mse):.2f} dB, p {fit['p']}")
    return env, link, fit


async def swap_frozen(env, taps, p):
    """Load the inactive bank and swap it in with the LMS frozen in forced
    RD, then let the running power and MSE settle on the new taps."""
    bank = 1 - env.model.equalizer.active_bank()
    await env.load_bank(bank, taps, p)
    await env.apply({rm.FFE_CTRL: bank, rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    await env.cycles(STATISTICS_BLOCKS)
    assert not await env.dd_mode(), "decision-directed mode while forced RD"


async def wait_dd(env, limit, poll=32):
    """Blocks until STATUS.DD_MODE is set, or None within ``limit``."""
    start = env.cycle
    while env.cycle - start < limit:
        if await env.dd_mode():
            return env.cycle - start
        await env.cycles(poll)
    return None


async def startup_case(dut, name, taps_of):
    env, link, fit = await reference_env(dut, name, 2 * STATISTICS_BLOCKS + DD_LIMIT_BLOCKS
                                         + SETTLE_WINDOWS * MEASURE_BLOCKS + 2 * MEASURE_BLOCKS)
    float_gain, float_mse = float_figures(fit, fit["taps"])
    taps = taps_of(fit)
    start_gain, start_mse = float_figures(fit, taps)
    await swap_frozen(env, taps, fit["p"])
    z = await output_symbols(env, MEASURE_BLOCKS // 3)
    measured_gain, measured_mse = output_figures(z, link)
    env.log(f"start taps: float gain {start_gain:.3f}, MSE {targets.db(start_mse):.2f} dB "
            f"({targets.db(start_mse / float_mse):.2f} dB above the float taps); design output "
            f"gain {measured_gain:.3f}, MSE {targets.db(measured_mse):.2f} dB")

    # every LMS register back at its reset value from the tagged block on
    changes_start = await env.read(rm.MODE_CHANGE_COUNT)
    await env.apply({rm.LMS_CTRL: LMS_CTRL_RESET})
    blocks = await wait_dd(env, DD_LIMIT_BLOCKS)
    trace = []
    for _ in range(SETTLE_WINDOWS if blocks is not None else 0):
        trace.append(output_figures(await output_symbols(env, MEASURE_BLOCKS), link))
    dd_before = await env.dd_mode()
    changes_before = await env.read(rm.MODE_CHANGE_COUNT)
    z = await output_symbols(env, MEASURE_BLOCKS)
    dd_after = await env.dd_mode()
    changes_after = await env.read(rm.MODE_CHANGE_COUNT)
    end_gain, end_mse = output_figures(z, link)
    gain_db = 20 * np.log10(end_gain / float_gain)
    settled = dd_before and dd_after and changes_after == changes_before
    env.log(f"decision-directed mode after {blocks} blocks, mode changes "
            f"{changes_after - changes_start}; then per {MEASURE_BLOCKS} blocks "
            + ", ".join(f"{gain:.3f}/{targets.db(mse):.2f}" for gain, mse in trace)
            + f" (gain/MSE dB); last {MEASURE_BLOCKS} blocks: DD at start {dd_before} and end "
            f"{dd_after}, mode changes {changes_after - changes_before}, output gain "
            f"{end_gain:.3f} ({gain_db:+.2f} dB against the float taps), MSE "
            f"{targets.db(end_mse):.2f} dB (float taps {targets.db(float_mse):.2f} dB)")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert blocks is not None, f"no decision-directed mode within {DD_LIMIT_BLOCKS} blocks"
    assert settled, "not held in decision-directed mode over the last blocks"
    assert abs(gain_db) <= GAIN_LIMIT_DB, f"output gain {gain_db:+.2f} dB off the float taps'"


# TESTS
@cocotb.test()
async def test_startup_above_steady_state(dut):
    """Reference link, LMS at its reset settings from taps with residual
    dispersion that puts the float output MSE 10 dB above that of the float
    taps, swapped in through the inactive bank: decision-directed mode and
    the right output gain."""
    await startup_case(dut, "start-up 10 dB above steady state",
                       lambda fit: dispersed_taps(fit, START_ABOVE_DB))


@cocotb.test()
async def test_startup_low_gain(dut):
    """Reference link, LMS at its reset settings from the float taps scaled
    by 0.35, where the nearest-ring error alone has a stable collapsed
    gain: decision-directed mode and the right output gain."""
    await startup_case(dut, "start-up at gain 0.35", lambda fit: START_GAIN * fit["taps"])


@cocotb.test()
async def test_forced_rd(dut):
    """Reference link, forced RD at k = 10 from the float taps: the output
    MSE stays within 1 dB of the frozen taps' and the output gain within
    0.5 dB (the 140-lane target runs 8,000 blocks)."""
    env, link, fit = await reference_env(dut, "forced RD", FORCED_RD_BLOCKS + 3 * FORCED_RD_WINDOW)
    await swap_frozen(env, fit["taps"], fit["p"])
    frozen_gain, frozen_mse = output_figures(await output_symbols(env, FORCED_RD_WINDOW), link)
    await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_TAP_SAT)
    await env.apply({rm.LMS_CTRL: lms_ctrl(force=1)})
    z = await output_symbols(env, FORCED_RD_BLOCKS)
    irq = await env.read(rm.IRQ_STATUS)
    trace = [output_figures(z[first:first + FORCED_RD_WINDOW], link)
             for first in range(0, z.shape[0] - FORCED_RD_WINDOW + 1, FORCED_RD_WINDOW)]
    end_gain, end_mse = trace[-1]
    mse_db = targets.db(end_mse / frozen_mse)
    gain_db = 20 * np.log10(end_gain / frozen_gain)
    saturated = bool(irq >> rm.IRQ_TAP_SAT & 1)
    env.log(f"frozen: gain {frozen_gain:.3f}, MSE {targets.db(frozen_mse):.2f} dB; adapting per "
            f"{FORCED_RD_WINDOW} blocks: "
            + ", ".join(f"{gain:.3f}/{targets.db(mse):.2f}" for gain, mse in trace)
            + f" (gain/MSE dB); last window {mse_db:+.2f} dB MSE, {gain_db:+.2f} dB gain, "
            f"TAP_SAT {saturated}")
    assert not await env.dd_mode(), "decision-directed mode while forced RD"
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=100)
    assert abs(mse_db) <= FORCED_RD_MSE_DB, f"output MSE moved {mse_db:+.2f} dB"
    assert abs(gain_db) <= FORCED_RD_GAIN_DB, f"output gain moved {gain_db:+.2f} dB"
    assert not saturated, "a tap saturated"


# POWER WINDOW
# A constant ADC code at the AGC target, with the carrier overridden and the
# NCO at zero, gives the same field on every lane, so every FFE output symbol
# of a spike bank is the same and the running power W is exactly 16 Pn from
# the first block after a reset.
CONSTANT_CODE = 64
CONSTANT_GAIN = 0x400  # 4.0, code 64 to the table scale 256
CARRIER_LEVEL = 64  # 0.5 subtracted from I
TAP_RANGE = 768  # tap words searched, signed 6.6


def block_power(symbol_power):
    """Pn of a block whose symbols all have a² + b² = ``symbol_power``."""
    return (SYMBOLS * symbol_power * POWER_V + (1 << 15)) >> 16


def threshold(field):
    return field * ES_16QAM << 12


def entry_level(field):
    """Lowest W at the entry level of a window whose LOW is ``field``."""
    return -(-5 * threshold(field) // 4)


def window_rule(running, low, high):
    """Below the window and at the entry level, as the mode switch judges
    them."""
    below = running < threshold(low)
    entry = 4 * running >= 5 * threshold(low) and running <= threshold(high)
    return below, entry


def running_path(running, level):
    """W after each block of a constant Pn until it stops moving. Every W
    from 8 LSB below to 7 above 16 Pn is a fixed point of the update, so W
    that rises to a level stops 8 LSB short of 16 Pn."""
    path = [running]
    while (following := path[-1] - ((path[-1] + 8) >> 4) + level) != path[-1]:
        path.append(following)
    return path


def reachable_powers(x_i, x_q):
    """Pn of every spike tap (c + jd)/64 with |c|, |d| < TAP_RANGE on the
    constant FFE input x, as {Pn: (c, d)}, smallest taps first."""
    taps = np.arange(-TAP_RANGE, TAP_RANGE, dtype=np.int64)
    c, d = taps[:, None], taps[None, :]
    a = np.clip((c * x_i - d * x_q + 32) >> 6, -2048, 2047)
    b = np.clip((c * x_q + d * x_i + 32) >> 6, -2048, 2047)
    power = block_power(a * a + b * b)
    size = np.abs(c) + np.abs(d)
    order = np.argsort(size, axis=None, kind="stable")
    values, first = np.unique(power.ravel()[order], return_index=True)
    flat = order[first]
    return {int(value): (int(taps[index // taps.size]), int(taps[index % taps.size]))
            for value, index in zip(values, flat)}


def spike_taps(word):
    taps = np.zeros(targets.TAPS, dtype=complex)
    taps[targets.CENTRE] = (word[0] + 1j * word[1]) / 64
    return taps


class WindowCases:
    """Power levels and the soft-reset restarts of the window test. W is
    followed by the update rule from the last reset, so every case checks it
    exactly."""

    def __init__(self, env, powers):
        self.env = env
        self.powers = powers
        self.running = None
        self.path = []

    async def restart(self, level, setting):
        """Soft reset with the level's bank swapped in and the window applied
        during it, so W loads from a block of that level. The short span of
        K takes no decision until it has been filled after the reset, so the
        entry is awaited that long."""
        env = self.env
        await env.write(rm.CTRL, 1)
        await self.swap(level, {rm.LMS_POWER_WINDOW: setting})
        await env.write(rm.CTRL, 0)
        self.running, self.path = 16 * level, []
        await env.cycles(100 + (1 << span_shifts(0)[1]))

    async def swap(self, level, settings=None):
        env = self.env
        bank = 1 - env.model.equalizer.active_bank()
        await env.load_bank(bank, spike_taps(self.powers[level]), 0)
        await env.apply({**(settings or {}), rm.FFE_CTRL: bank})
        await env.wait_not_busy()
        if self.running is not None:
            self.path = running_path(self.running, level)
            self.running = self.path[-1]

    async def check(self, label, level, setting, expect_dd, changes=0):
        """Mode against the expected one, W against the update rule, and the
        mode changes since ``self.count``."""
        env = self.env
        await env.cycles(40 + len(self.path))
        low, high = setting & 0xFF, setting >> 8
        running = env.model.equalizer.running
        below, entry = window_rule(running, low, high)
        dd = await env.dd_mode()
        count = await env.read(rm.MODE_CHANGE_COUNT)
        seen = count - self.count
        self.count = count
        env.log(f"{label}: Pn {level}, W {running} (LOW {threshold(low)}, entry "
                f"{entry_level(low)}, HIGH {threshold(high)}), below {below}, entry {entry}; DD "
                f"{dd}, mode changes {seen}")
        failures = []
        if running != self.running:
            failures.append(f"W {running}, expected {self.running}")
        if dd != expect_dd:
            failures.append(f"DD mode {dd}, expected {expect_dd}")
        if seen != changes:
            failures.append(f"{seen} mode changes, expected {changes}")
        return [f"{label}: " + ", ".join(failures)] if failures else []


@cocotb.test()
async def test_power_window(dut):
    """Automatic rule with the MSE thresholds always met: W exactly on LOW,
    on the entry level 1.25 LOW and on HIGH and the nearest levels outside
    them, W that rises to the entry level and stops short of it, the reset
    window either side of its edges, a window with no entry level in it, and
    DD mode kept between LOW and the entry level and left one step below LOW,
    counted in MODE_CHANGE_COUNT and IRQ_STATUS.MODE_CHANGE."""
    env = StartupEnv(dut, "power window")
    await env.start()
    await env.reset()
    env.background = env.stream_source(np.full(LANES, CONSTANT_CODE))
    await env.apply({rm.AGC_CTRL: 0x82, rm.AGC_GAIN_SET: CONSTANT_GAIN,
                     rm.CARRIER_CTRL: CARRIER_CTRL_RESET | 0x2, rm.CARRIER_SET: CARRIER_LEVEL,
                     rm.LMS_CTRL: lms_ctrl(freeze=1), rm.LMS_MSE_ENTER: MSE_NEVER,
                     rm.LMS_MSE_EXIT: MSE_NEVER, rm.MSE_CTRL: 2})
    await env.cycles(60)
    front = env.model.recon.outputs[env.model.front]
    x_i, x_q = (np.asarray(part, dtype=np.int64) for part in front.data)
    assert front.valid and np.all(x_i == x_i[0]) and np.all(x_q == x_q[0]), \
        "the FFE input is not constant"
    reachable = reachable_powers(int(x_i[0]), int(x_q[0]))

    # W exactly on LOW and on the entry level for a window field k, and the
    # nearest levels either side of them
    def on_level(running):
        return running % 16 == 0 and running // 16 in reachable

    values = sorted(reachable)
    field = next(k for k in range(40, 128) if on_level(threshold(k)) and on_level(entry_level(k)))
    edge = threshold(field) // 16
    under = max(value for value in values if value < edge)
    over = min(value for value in values if value > edge)
    entry = entry_level(field) // 16
    entry_under = max(value for value in values if value < entry)
    entry_over = min(value for value in values if value > entry)
    between = min(values, key=lambda value: abs(2 * value - edge - entry))
    no_entry_high = max(k for k in range(field, 0x100) if threshold(k) < entry_level(field))
    low_reset, high_reset = WINDOW_RESET & 0xFF, WINDOW_RESET >> 8
    low_in = min(value for value in values if 16 * value >= threshold(low_reset))
    low_out = max(value for value in values if 16 * value < threshold(low_reset))
    entry_in = min(value for value in values if 16 * value >= entry_level(low_reset))
    entry_out = max(value for value in values if 16 * value < entry_level(low_reset))
    high_in = max(value for value in values if 16 * value <= threshold(high_reset))
    high_out = min(value for value in values if 16 * value > threshold(high_reset))
    env.log(f"FFE input {int(x_i[0])} + j{int(x_q[0])}; window field {field}, edge Pn {edge} "
            f"between levels {under} and {over}, entry Pn {entry} between levels {entry_under} "
            f"and {entry_over}, level {between} between them, HIGH field {no_entry_high} under "
            f"the entry level; reset window levels {low_out}, {low_in} around LOW, "
            f"{entry_out}, {entry_in} around the entry level and {high_in}, {high_out} around HIGH")
    cases = WindowCases(env, reachable)
    cases.count = await env.read(rm.MODE_CHANGE_COUNT)
    failures = []
    open_high = window(field, 0xFF)
    open_low = window(1, field)
    empty = window(field, field - 1)
    no_entry = window(field, no_entry_high)

    # LOW edge, below the entry level
    await cases.restart(edge, open_high)
    failures += await cases.check("W on LOW", edge, open_high, False)
    await cases.restart(under, open_high)
    failures += await cases.check("W just below LOW", under, open_high, False)
    await cases.restart(between, open_high)
    failures += await cases.check("W between LOW and the entry level", between, open_high, False)

    # entry level
    await cases.restart(entry, open_high)
    failures += await cases.check("W on the entry level", entry, open_high, True, changes=1)
    await cases.restart(entry_under, open_high)
    failures += await cases.check("W just below the entry level", entry_under, open_high, False)
    await cases.swap(entry)
    failures += await cases.check("W rising to the entry level", entry, open_high, False)

    # HIGH edge
    await cases.restart(edge, open_low)
    failures += await cases.check("W on HIGH", edge, open_low, True, changes=1)
    await cases.swap(over)
    failures += await cases.check("DD, W rising above HIGH", over, open_low, True)
    await cases.restart(over, open_low)
    failures += await cases.check("W just above HIGH", over, open_low, False)

    # reset window
    for level, expect, label in ((low_in, False, "reset window, just above LOW"),
                                 (low_out, False, "reset window, just below LOW"),
                                 (entry_in, True, "reset window, just above the entry level"),
                                 (entry_out, False, "reset window, just below the entry level"),
                                 (high_in, True, "reset window, just below HIGH"),
                                 (high_out, False, "reset window, just above HIGH")):
        await cases.restart(level, WINDOW_RESET)
        failures += await cases.check(label, level, WINDOW_RESET, expect, changes=int(expect))

    # DD kept down to LOW, then the return to RD when the power falls below it
    await cases.restart(entry, open_high)
    failures += await cases.check("W on the entry level again", entry, open_high, True, changes=1)
    await env.write(rm.IRQ_STATUS, 0x7F)
    await cases.swap(entry_over)
    failures += await cases.check("DD, W rising", entry_over, open_high, True)
    await cases.swap(between)
    failures += await cases.check("DD, W between LOW and the entry level", between, open_high,
                                  True)
    await cases.swap(edge)
    failures += await cases.check("DD, W falling onto LOW", edge, open_high, True)
    irq_before = await env.read(rm.IRQ_STATUS)
    await cases.swap(under)
    crossing = next(index for index, running in enumerate(cases.path)
                    if running < threshold(field))
    env.log(f"W falls {cases.path[crossing - 1]}, {cases.path[crossing]} across LOW "
            f"{threshold(field)}")
    failures += await cases.check("DD, W falling below LOW", under, open_high, False, changes=1)
    irq_after = await env.read(rm.IRQ_STATUS)
    env.log(f"IRQ_STATUS 0x{irq_before:02x} before the fall, 0x{irq_after:02x} after it")
    if irq_before >> rm.IRQ_MODE_CHANGE & 1 or not irq_after >> rm.IRQ_MODE_CHANGE & 1:
        failures.append(f"IRQ_STATUS.MODE_CHANGE {irq_before >> rm.IRQ_MODE_CHANGE & 1} "
                        f"before and {irq_after >> rm.IRQ_MODE_CHANGE & 1} after the fall")

    # HIGH under the entry level: never entered
    await cases.restart(entry, no_entry)
    failures += await cases.check("HIGH under the entry level, W on the entry level", entry,
                                  no_entry, False)

    # LOW above HIGH: stored as written, never entered, a fall still returns
    await cases.restart(edge, empty)
    stored = await env.read(rm.LMS_POWER_WINDOW)
    if stored != empty:
        failures.append(f"LMS_POWER_WINDOW read 0x{stored:04x}, written 0x{empty:04x}")
    failures += await cases.check("empty window, W on LOW", edge, empty, False)
    await cases.restart(over, empty)
    failures += await cases.check("empty window, W above LOW", over, empty, False)
    await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1, force=2)})
    await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    failures += await cases.check("empty window, DD kept after forcing", over, empty, True,
                                  changes=1)
    await cases.swap(under)
    failures += await cases.check("empty window, W falling below LOW", under, empty, False,
                                  changes=1)

    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert not failures, "; ".join(failures)
