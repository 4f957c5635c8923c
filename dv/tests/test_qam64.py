import os

import cocotb
import numpy as np

# The 2-sps suites pass no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_startup as startup  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import firmware, float_rx, stimulus, targets  # noqa: E402
from model import regs as rm  # noqa: E402
from test_startup import StartupEnv, lms_ctrl, top  # noqa: E402

LANES = top.LANES
SYMBOLS = LANES // 2
ES = 42
QAM64 = 1  # DEMAP_CTRL

# The clean 40 km link of the tests, in 64-QAM
LINK = {"order": 64, "cspr_db": 14.0, "rolloff": 0.01, "snr_db": 30.0, "length_km": 40.0}

# RUN LENGTHS IN BLOCKS
# The model brings the reset start within the limits after about 16,000
# blocks at 140 lanes and not in 120,000 at 14 (LMS notes, 64-QAM stages),
# so the 14-lane run stays short.
RESET_LIMIT_BLOCKS = 12_000 if LANES < 140 else 20_000
POLL_BLOCKS = 250
MEASURE_BLOCKS = 300
REFERENCE_SETTLE_BLOCKS = 1500 if LANES < 140 else 600
PRELOAD_RUN_BLOCKS = 6000 if LANES < 140 else 2000
STAGE_LIMIT_BLOCKS = 3000 if LANES < 140 else 600
FALSE_DD_SYMBOLS = 21_000  # about three long spans of 64-QAM in forced DD
SPARE_BLOCKS = 3000  # register traffic between the phases; the stimulus must not wrap
STAGE_SHIFT_BLOCKS = 8  # blocks for a stage change to reach STATUS

# LIMITS
GAIN_LIMIT_DB = 1.0  # output gain against the float taps'
MSE_LIMIT_DB = 1.0  # output MSE against the one held from the float taps
FALSE_GAIN = 0.7
FALSE_JUNK = 0.16  # output power of the junk taps, in Es

# The least-squares taps of the short link at 20 dB CSPR can exceed the tap
# format's range of 32, so the reference loads them scaled into it.
TAP_LIMIT = 31.75

# The short 64-QAM link near the highest output SNR the ADC allows
SHORT_LINK = {"order": 64, "cspr_db": 20.0, "rolloff": 0.01, "snr_db": 40.0, "length_km": 2.0}


def short_span_blocks():
    return 1 << (eq.span_shift(eq.SHORT_SPAN, SYMBOLS) + eq.E64)


def long_span_blocks():
    return 1 << (eq.span_shift(eq.LONG_SPAN, SYMBOLS) + eq.E64)


def float_reference(link, word):
    """Output gain of the least-squares float FFE of the build's float
    receiver, with the sent symbols at unit power."""
    fir = targets.hilbert_firs()["least-squares 63"]
    intensity = targets.float_intensity(link.codes[:120_000])
    if top.LOW_CSPR:
        interpolator, decimator = targets.upsampler_filters()
        baseband = float_rx.receive_upsampled(intensity, word, interpolator, decimator,
                                              floor=targets.LOG_FLOOR_RESET, fir=fir)["baseband"]
    else:
        baseband = float_rx.receive(intensity, word, floor=1e-6, fir=fir)["baseband"]
    _, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)
    z = targets.window_matrix(baseband, 100, 30_000, delay) @ taps
    sent = link.symbols[100:30_100]
    return abs(np.vdot(sent, z) / np.vdot(sent, sent))


def output_figures(z, link):
    """Output gain and MSE (relative to Es) of soft symbols against the sent
    symbols, after the best of the four phase tracker rotations."""
    soft = z.ravel()
    reference = np.sqrt(ES) * link.symbols
    lag, _ = targets.find_lag(soft[:min(soft.size, 4000)], reference)
    sent = reference[lag:lag + soft.size]
    best = None
    for turn in range(4):
        gain = np.vdot(sent * 1j ** turn, soft) / np.vdot(sent, sent)
        mse = np.mean(np.abs(soft - gain * sent * 1j ** turn) ** 2) / ES
        if best is None or mse < best[1]:
            best = (abs(gain), mse)
    return best


def reasons(env, since):
    return [reason for cycle, reason in env.model.equalizer.mode_reasons if cycle >= since]


def k_of(z2, z4):
    return z4 * 2 ** 16 / z2 ** 2 if z2 else float("nan")


class StageEnv(StartupEnv):
    """Top-level bench that also keeps the design's changes of the LMS stage
    output, which the shared bench compares with the model in every cycle."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.stage_changes = []  # (cycle, o_cm_stage) of the design
        self.stage_seen = None
        self.dd_seen = None
        self.entries = []  # (cycle, o_cm_stage the cycle before) of each DD entry

    def compare_lms(self, c):
        super().compare_lms(c)
        seen = self.sample(self.dut.u_lms.o_cm_stage)
        dd = self.sample(self.dut.u_lms.o_dd_mode)
        if dd == 1 and self.dd_seen == 0:
            self.entries.append((c, self.stage_seen))
        if seen != self.stage_seen:
            self.stage_changes.append((c, seen))
        self.stage_seen, self.dd_seen = seen, dd

    def stage_after(self, cycle):
        return [(c, value) for c, value in self.stage_changes if c >= cycle]

    async def status(self):
        return await self.read(rm.STATUS)


async def held_figures(env, link):
    """DD mode kept over one measurement window with no mode change, and
    the output gain and MSE of that window."""
    dd_before = await env.dd_mode()
    changes_before = await env.read(rm.MODE_CHANGE_COUNT)
    z = await startup.output_symbols(env, MEASURE_BLOCKS)
    dd_after = await env.dd_mode()
    changes_after = await env.read(rm.MODE_CHANGE_COUNT)
    gain, mse = output_figures(z, link)
    return dd_before and dd_after and changes_after == changes_before, gain, mse


async def settle_frozen(env, qam64):
    """Link settings with the LMS frozen in forced RD, the carrier loop
    settled."""
    await env.apply({**top.base_settings(env.word), rm.DEMAP_CTRL: qam64,
                     rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    await env.cycles(startup.SETTLE_BLOCKS // 2)
    await env.apply({rm.CARRIER_CTRL: startup.CARRIER_CTRL_RESET})
    await env.cycles(startup.SETTLE_BLOCKS)


async def float_taps(env, link):
    """Least-squares taps on the recorded FFE input, on the 64-QAM grid, and
    their output gain."""
    fit = startup.firmware_taps(await startup.ffe_input(env, startup.CALIBRATION_BLOCKS), link)
    gain, _ = startup.float_figures(fit, fit["taps"])
    return fit, fit["taps"] * np.sqrt(ES / startup.ES_16QAM), gain


async def held_reference(env, link):
    """Gain of the least-squares taps of the recorded FFE input, and the
    output gain and MSE that the LMS at its present settings holds from
    them, swapped in through the inactive bank."""
    fit, taps, gain = await float_taps(env, link)
    largest = max(np.max(np.abs(taps.real)), np.max(np.abs(taps.imag)))
    scale = min(1.0, TAP_LIMIT / largest)
    env.log(f"least-squares taps: largest part {largest:.2f}, loaded scaled by {scale:.3f}")
    bank = 1 - env.model.equalizer.active_bank()
    await env.load_bank(bank, scale * taps, fit["p"])
    await env.apply({rm.FFE_CTRL: bank})
    await env.cycles(REFERENCE_SETTLE_BLOCKS)
    held, held_gain, held_mse = await held_figures(env, link)
    return gain, held, held_gain, held_mse


def verdict(windows, float_gain, reference_mse):
    """Failures of the last windows against the float taps' gain and the
    MSE held from the float taps."""
    failed = []
    if not windows or not all(held for held, _, _ in windows):
        failed.append("DD mode not held over the last windows")
    if windows:
        gain_db = 20 * np.log10(windows[-1][1] / float_gain)
        mse_db = targets.db(windows[-1][2] / reference_mse)
        if abs(gain_db) > GAIN_LIMIT_DB:
            failed.append(f"output gain {gain_db:+.2f} dB off the float taps'")
        if mse_db > MSE_LIMIT_DB:
            failed.append(f"output MSE {mse_db:+.2f} dB above the one held from the float taps")
    return failed


def window_text(windows):
    return ", ".join(f"{held} {gain:.3f} {targets.db(mse):.2f}" for held, gain, mse in windows)


async def reset_start(dut, name, link_options):
    """64-QAM start from i_rst_n with only DEMAP_CTRL.QAM64 and NCO_FREQ
    written, then the least-squares taps of the same link swapped in for the
    reference."""
    env = StageEnv(dut, name)
    await env.start()
    await env.reset()
    blocks = (RESET_LIMIT_BLOCKS + 3 * MEASURE_BLOCKS + startup.CALIBRATION_BLOCKS
              + REFERENCE_SETTLE_BLOCKS + SPARE_BLOCKS)
    link = top.link_codes(env.rng, blocks * SYMBOLS, **link_options)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    start = env.cycle
    await env.apply({rm.DEMAP_CTRL: QAM64, rm.NCO_FREQ: env.word})

    dd_block = None
    trace = []
    while env.cycle - start < RESET_LIMIT_BLOCKS:
        await env.cycles(POLL_BLOCKS)
        status = await env.status()
        mse = await env.read(rm.MSE)
        k = k_of(await env.read(rm.LMS_Z2), await env.read(rm.LMS_Z4))
        dd = bool(status & rm.STATUS_DD_MODE)
        if dd and dd_block is None:
            dd_block = env.cycle - start
        trace.append(f"{env.cycle - start} {targets.db(max(mse, 1) / 65536):.2f} {k:.3f} "
                     f"{int(dd)}{int(bool(status & rm.STATUS_CM_STAGE))}")
    windows = [await held_figures(env, link) for _ in range(2)]
    changes = await env.read(rm.MODE_CHANGE_COUNT)
    stage_changes = env.model.equalizer.statistics["stage_changes"]
    float_gain, ref_held, ref_gain, ref_mse = await held_reference(env, link)
    failed = verdict(windows, float_gain, ref_mse)
    env.log(f"every {4 * POLL_BLOCKS} blocks (blocks, MSE register dB, K, DD and CM_STAGE): "
            + "; ".join(trace[3::4]) + f"; first DD mode seen after {dd_block} blocks, mode "
            f"changes {changes} ({', '.join(reasons(env, 0)) or 'none'}), stage changes "
            f"{stage_changes}; last windows (held, gain, MSE dB): {window_text(windows)}; float "
            f"taps' gain {float_gain:.3f}, held from them: {ref_held} {ref_gain:.3f} "
            f"{targets.db(ref_mse):.2f} dB")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert not failed, "; ".join(failed)


# TESTS
@cocotb.test()
async def test_qam64_reset_start(dut):
    """Clean 40 km link in 64-QAM, from i_rst_n with only DEMAP_CTRL.QAM64
    and NCO_FREQ written: the LMS reaches DD mode and holds it over the last
    two windows, with the output gain within 1 dB of the float taps' and the
    output MSE within 1 dB of the one the LMS holds from those taps."""
    await reset_start(dut, "64-QAM start from reset, 40 km", LINK)


@cocotb.test()
async def test_qam64_reset_start_short(dut):
    """The same start on the short 64-QAM link (2 km, 20 dB CSPR, 40 dB
    SNR)."""
    await reset_start(dut, "64-QAM start from reset, 2 km", SHORT_LINK)


@cocotb.test()
async def test_qam64_preload(dut):
    """Clean 40 km link in 64-QAM: the firmware candidates for 40 km tried
    with the LMS frozen and ranked by the running K, the best swapped in
    with the LMS at its reset settings. The LMS reaches DD mode and holds
    it, with the gain and MSE limits of the reset start."""
    env = StageEnv(dut, "64-QAM preload")
    await env.start()
    await env.reset()
    candidates = firmware.preload_candidates(
        LINK["length_km"], firmware.preload_gain(LINK["cspr_db"]) * np.sqrt(ES / startup.ES_16QAM))
    trial = 2 * long_span_blocks() + 64
    blocks = (2 * startup.SETTLE_BLOCKS + len(candidates) * trial + PRELOAD_RUN_BLOCKS
              + 3 * MEASURE_BLOCKS + startup.CALIBRATION_BLOCKS + REFERENCE_SETTLE_BLOCKS
              + 2 * SPARE_BLOCKS)
    link = top.link_codes(env.rng, blocks * SYMBOLS, **LINK)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await settle_frozen(env, QAM64)

    # each candidate for two long spans, so the running K mostly forgets the last
    readings = []
    for label, taps, p in candidates:
        bank = 1 - env.model.equalizer.active_bank()
        await env.load_bank(bank, taps, p)
        await env.apply({rm.FFE_CTRL: bank})
        await env.cycles(trial)
        readings.append((await env.read(rm.LMS_Z2), await env.read(rm.LMS_Z4),
                         await env.read(rm.MSE)))
    best = firmware.rank_candidates(readings)[0]
    label, taps, p = candidates[best]
    bank = 1 - env.model.equalizer.active_bank()
    await env.load_bank(bank, taps, p)
    start = env.cycle
    await env.apply({rm.FFE_CTRL: bank, rm.LMS_CTRL: startup.LMS_CTRL_RESET})
    dd_block = await startup.wait_dd(env, PRELOAD_RUN_BLOCKS)
    await env.cycles(max(PRELOAD_RUN_BLOCKS - (env.cycle - start), 0))
    windows = [await held_figures(env, link) for _ in range(2)]
    changes = await env.read(rm.MODE_CHANGE_COUNT)
    float_gain, ref_held, ref_gain, ref_mse = await held_reference(env, link)
    failed = verdict(windows, float_gain, ref_mse)
    env.log("candidates (K, MSE register dB): " + ", ".join(
        f"{candidate[0]} {k_of(z2, z4):.3f} {targets.db(max(mse, 1) / 65536):.2f}"
        for candidate, (z2, z4, mse) in zip(candidates, readings))
        + f"; best {label}; DD mode after {dd_block} blocks, mode changes {changes}, stage "
        f"changes {env.model.equalizer.statistics['stage_changes']}; last windows (held, gain, "
        f"MSE dB): {window_text(windows)}; float taps' gain {float_gain:.3f}, held from them: "
        f"{ref_held} {ref_gain:.3f} {targets.db(ref_mse):.2f} dB")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert not failed, "; ".join(failed)


@cocotb.test()
async def test_qam64_stage_rules(dut):
    """Stage changes of 64-QAM RD mode on the clean 40 km link from its
    least-squares taps, with the LMS output compared in every cycle: an
    order change to 64-QAM in mid-traffic, a return to automatic, a forced
    exit from DD mode and a soft reset each restart the constant-modulus
    stage; the stage moves to the nearest-ring stage by K outside a hold,
    and DD mode is entered only from the nearest-ring stage."""
    env = StageEnv(dut, "64-QAM stage rules")
    await env.start()
    await env.reset()
    blocks = (2 * startup.SETTLE_BLOCKS + startup.CALIBRATION_BLOCKS + 8 * STAGE_LIMIT_BLOCKS
              + SPARE_BLOCKS)
    link = top.link_codes(env.rng, blocks * SYMBOLS, **LINK)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await settle_frozen(env, 0)
    fit, taps, _ = await float_taps(env, link)
    bank = 1 - env.model.equalizer.active_bank()
    await env.load_bank(bank, taps, fit["p"])
    await env.apply({rm.FFE_CTRL: bank})
    await env.cycles(startup.STATISTICS_BLOCKS)
    failures = []
    notes = []

    def expect(condition, text):
        notes.append(f"{text}: {'ok' if condition else 'FAILED'}")
        if not condition:
            failures.append(text)

    async def stage_bit():
        return bool(await env.status() & rm.STATUS_CM_STAGE)

    async def tagged(settings):
        """Apply and wait until the tag has left the pipeline, then a few
        blocks for the stage to reach STATUS."""
        await env.apply(settings)
        await env.wait_not_busy()
        await env.cycles(STAGE_SHIFT_BLOCKS)

    async def wait_status(mask, value, limit, poll=8):
        since = env.cycle
        while env.cycle - since < limit:
            if bool(await env.status() & mask) == value:
                return env.cycle - since
            await env.cycles(poll)
        return None

    def stage_span(since):
        """Cycles from the design's first rise of o_cm_stage after ``since``
        to its next fall; every slot carries a valid block here."""
        seen = env.stage_after(since)
        rises = [index for index, (_, value) in enumerate(seen) if value == 1]
        if not rises or rises[0] + 1 >= len(seen):
            return None
        return seen[rises[0] + 1][0] - seen[rises[0]][0]

    # order change in mid-traffic, the LMS adapting in forced RD
    since = env.cycle
    await tagged({rm.DEMAP_CTRL: QAM64, rm.LMS_CTRL: lms_ctrl(force=1)})
    expect(await stage_bit(), "constant-modulus stage after the order change")
    await wait_status(rm.STATUS_CM_STAGE, False, STAGE_LIMIT_BLOCKS)
    span = stage_span(since)
    expect(span is not None and span > short_span_blocks(),
           f"nearest-ring stage {span} blocks after the order change, once the short span "
           f"of {short_span_blocks()} blocks is filled")

    # return to automatic: the stage restarts and holds one short span
    since = env.cycle
    await tagged({rm.LMS_CTRL: startup.LMS_CTRL_RESET})
    expect(await stage_bit(), "constant-modulus stage after the return to automatic")
    await wait_status(rm.STATUS_CM_STAGE, False, STAGE_LIMIT_BLOCKS)
    span = stage_span(since)
    expect(span is not None and span > short_span_blocks(),
           f"nearest-ring stage {span} blocks after the return, after its hold")
    entry = await wait_status(rm.STATUS_DD_MODE, True, STAGE_LIMIT_BLOCKS)
    expect(entry is not None, f"DD mode {entry} blocks after the nearest-ring stage")

    # forced exit from DD mode, then automatic again
    tag = env.cycle
    await tagged({rm.LMS_CTRL: lms_ctrl(force=1)})
    seen = env.stage_after(tag)
    expect(any(value == 1 for _, value in seen),
           f"o_cm_stage set after the forced exit from DD mode (changes {seen[:4]})")
    await env.apply({rm.LMS_CTRL: startup.LMS_CTRL_RESET})
    entry = await wait_status(rm.STATUS_DD_MODE, True, 2 * STAGE_LIMIT_BLOCKS)
    expect(entry is not None, f"DD mode {entry} blocks after the second return to automatic")

    # soft reset: RD mode in the constant-modulus stage, the order kept
    await env.write(rm.CTRL, 1)
    await env.cycles(4)
    await env.write(rm.CTRL, 0)
    released = env.cycle
    await env.cycles(STAGE_SHIFT_BLOCKS)
    status = await env.status()
    expect(bool(status & rm.STATUS_CM_STAGE) and not status & rm.STATUS_DD_MODE,
           "RD mode in the constant-modulus stage after the soft reset")
    entry = await wait_status(rm.STATUS_DD_MODE, True, 2 * STAGE_LIMIT_BLOCKS)
    expect(entry is not None, f"DD mode {entry} blocks after the soft reset")

    # every DD entry of the design came from the nearest-ring stage
    model = env.model.equalizer
    from_cm = [cycle for cycle, stage in env.entries if stage]
    expect(env.entries and not from_cm,
           f"no DD entry from the constant-modulus stage ({len(env.entries)} entries)")
    env.log("; ".join(notes) + f"; stage changes by K {model.statistics['stage_changes']}, "
            f"mode changes {', '.join(reasons(env, 0))}, design o_cm_stage changes "
            f"{len(env.stage_changes)} (soft reset released at cycle {released})")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_qam64_false_state(dut):
    """Clean 40 km link in 64-QAM, taps of a gain of 0.7 plus junk of
    0.16 Es held in forced DD mode for about three long spans, then the LMS
    at its reset settings: DD mode is left within the hold of the return to
    automatic plus 64 blocks."""
    env = StageEnv(dut, "64-QAM false state")
    await env.start()
    await env.reset()
    dd_blocks = -(-FALSE_DD_SYMBOLS // SYMBOLS)
    limit = short_span_blocks() + 64
    blocks = 2 * startup.SETTLE_BLOCKS + startup.CALIBRATION_BLOCKS + dd_blocks + limit
    link = top.link_codes(env.rng, (blocks + 2 * startup.STATISTICS_BLOCKS + 800) * SYMBOLS,
                          **LINK)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await env.apply({**top.base_settings(env.word), rm.DEMAP_CTRL: QAM64,
                     rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    await env.cycles(startup.SETTLE_BLOCKS // 2)
    await env.apply({rm.CARRIER_CTRL: startup.CARRIER_CTRL_RESET})
    await env.cycles(startup.SETTLE_BLOCKS)

    # float taps from the recorded FFE input, scaled to the 64-QAM grid, at
    # a gain of 0.7 plus junk with no part along the sent symbols
    fit = startup.firmware_taps(await startup.ffe_input(env, startup.CALIBRATION_BLOCKS), link)
    matrix, reference, taps = fit["matrix"], fit["reference"], fit["taps"]
    float_gain = abs(np.vdot(reference, matrix @ taps) / np.vdot(reference, reference))
    noise = env.rng.standard_normal(eq.TAPS) + 1j * env.rng.standard_normal(eq.TAPS)
    noise -= np.vdot(reference, matrix @ noise) / np.vdot(reference, matrix @ taps) * taps
    noise *= np.sqrt(FALSE_JUNK * startup.ES_16QAM / np.mean(np.abs(matrix @ noise) ** 2))
    false_taps = (FALSE_GAIN / float_gain * taps + noise) * np.sqrt(ES / startup.ES_16QAM)
    await startup.swap_frozen(env, false_taps, fit["p"])
    await env.apply({rm.LMS_CTRL: lms_ctrl(force=2)})
    await env.cycles(dd_blocks)
    _, held_gain, held_mse = await held_figures(env, link)
    mse_register = await env.read(rm.MSE)
    z2 = await env.read(rm.LMS_Z2)
    z4 = await env.read(rm.LMS_Z4)
    k_held = z4 * 2 ** 16 / z2 ** 2 if z2 else float("nan")
    power_low = rm.SHADOWS[rm.LMS_POWER_WINDOW][0] & 0xFF
    below = env.model.equalizer.running < power_low * ES << 12

    # the LMS at its reset settings
    since = env.cycle
    await env.apply({rm.LMS_CTRL: startup.LMS_CTRL_RESET})
    left = None
    while env.cycle - since < limit + 40:
        if not await env.dd_mode():
            left = env.cycle - since
            break
        await env.cycles(4)
    await env.cycles(STAGE_SHIFT_BLOCKS)
    stage = env.stage_after(since)
    exit_field = rm.SHADOWS[rm.LMS_K64][0] >> 16 & 0x3FF
    env.log(f"held in forced DD for {dd_blocks} blocks: output gain {held_gain:.3f}, MSE "
            f"{targets.db(held_mse):.2f} dB, MSE register "
            f"{targets.db(max(mse_register, 1) / 65536):.2f} dB, running power below the window "
            f"{below}, K {k_held:.3f} (reset EXIT {exit_field / 256:.3f}); automatic: RD mode "
            f"after {left} blocks (limit {limit}) by {', '.join(reasons(env, since)) or 'none'}, "
            f"design o_cm_stage changes since the return {stage[:4]}")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert left is not None and left <= limit, (f"DD mode kept {left} blocks after the return "
                                                f"to automatic mode (limit {limit})")
    assert any(value == 1 for _, value in stage), "no constant-modulus stage after the exit"
