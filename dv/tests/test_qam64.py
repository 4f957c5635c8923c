import os

import cocotb
import numpy as np

# The 2-sps suites pass no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_startup as startup  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import float_rx, stimulus, targets  # noqa: E402
from model import regs as rm  # noqa: E402
from test_startup import StartupEnv, lms_ctrl, top  # noqa: E402

LANES = top.LANES
SYMBOLS = LANES // 2
ES = 42
QAM64 = 1  # DEMAP_CTRL

# The clean 40 km link of the tests, in 64-QAM
LINK = {"order": 64, "cspr_db": 14.0, "rolloff": 0.01, "snr_db": 30.0, "length_km": 40.0}

# RUN LENGTHS IN BLOCKS
RESET_LIMIT_BLOCKS = 12_000
POLL_BLOCKS = 250
MEASURE_BLOCKS = 300
FALSE_DD_SYMBOLS = 21_000  # about three long spans of 64-QAM in forced DD

# LIMITS
GAIN_LIMIT_DB = 1.0  # output gain against the float taps'
FALSE_GAIN = 0.7
FALSE_JUNK = 0.16  # output power of the junk taps, in Es


def short_span_blocks():
    return 1 << (eq.span_shift(eq.SHORT_SPAN, SYMBOLS) + eq.E64)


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


# TESTS
@cocotb.test()
async def test_qam64_reset_start(dut):
    """Clean 40 km link in 64-QAM, from i_rst_n with only DEMAP_CTRL.QAM64
    and NCO_FREQ written: the LMS reaches DD mode, holds it over the last
    two windows, and the output gain is within 1 dB of the float taps'."""
    env = StartupEnv(dut, "64-QAM start from reset")
    await env.start()
    await env.reset()
    link = top.link_codes(env.rng, (RESET_LIMIT_BLOCKS + 4 * MEASURE_BLOCKS + 400) * SYMBOLS,
                          **LINK)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    float_gain = float_reference(link, (-env.word) % (1 << 32))
    env.background = env.stream_source(link.codes)
    start = env.cycle
    await env.apply({rm.DEMAP_CTRL: QAM64, rm.NCO_FREQ: env.word})

    dd_block = None
    trace = []
    while env.cycle - start < RESET_LIMIT_BLOCKS:
        await env.cycles(POLL_BLOCKS)
        mse = await env.read(rm.MSE)
        z2 = await env.read(rm.LMS_Z2)
        z4 = await env.read(rm.LMS_Z4)
        dd = await env.dd_mode()
        trace.append(f"{env.cycle - start} {targets.db(max(mse, 1) / 65536):.2f} "
                     f"{z4 * 2 ** 16 / z2 ** 2 if z2 else float('nan'):.3f} {int(dd)}")
        if dd:
            dd_block = env.cycle - start
            break
    windows = []
    for _ in range(2 if dd_block is not None else 0):
        windows.append(await held_figures(env, link))
    changes = await env.read(rm.MODE_CHANGE_COUNT)
    env.log(f"per poll (blocks, MSE register dB, K, DD): " + "; ".join(trace)
            + f"; DD mode after {dd_block} blocks, mode changes {changes} "
            f"({', '.join(reasons(env, 0)) or 'none'}); last windows (held, gain, MSE dB): "
            + ", ".join(f"{held} {gain:.3f} {targets.db(mse):.2f}" for held, gain, mse in windows)
            + f"; float taps' gain {float_gain:.3f}")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert dd_block is not None, f"no DD mode within {RESET_LIMIT_BLOCKS} blocks"
    assert all(held for held, _, _ in windows), "DD mode not held over the last windows"
    gain_db = 20 * np.log10(windows[-1][1] / float_gain)
    assert abs(gain_db) <= GAIN_LIMIT_DB, f"output gain {gain_db:+.2f} dB off the float taps'"


@cocotb.test()
async def test_qam64_false_state(dut):
    """Clean 40 km link in 64-QAM, taps of a gain of 0.7 plus junk of
    0.16 Es held in forced DD mode for about three long spans, then the LMS
    at its reset settings: DD mode is left within the hold of the return to
    automatic plus 64 blocks."""
    env = StartupEnv(dut, "64-QAM false state")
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
    exit_field = rm.SHADOWS[rm.LMS_K64][0] >> 16 & 0x3FF
    env.log(f"held in forced DD for {dd_blocks} blocks: output gain {held_gain:.3f}, MSE "
            f"{targets.db(held_mse):.2f} dB, MSE register "
            f"{targets.db(max(mse_register, 1) / 65536):.2f} dB, running power below the window "
            f"{below}, K {k_held:.3f} (reset EXIT {exit_field / 256:.3f}); automatic: RD mode "
            f"after {left} blocks (limit {limit}) by {', '.join(reasons(env, since)) or 'none'}")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert left is not None and left <= limit, (f"DD mode kept {left} blocks after the return "
                                                f"to automatic mode (limit {limit})")
