import cocotb
import numpy as np

import test_targets as bench
from model import stimulus, targets
from model import regs as rm

LANES = bench.LANES
LOW_CSPR = bench.LOW_CSPR
SEED = bench.SEED
SYMBOLS = LANES // 2
CSPR_DB = bench.ACCURACY_CSPR_DB
FLOOR = targets.LOG_FLOOR_RESET if LOW_CSPR else 1e-6

# FORCED RD FROM THE FLOAT TAPS
FORCED_RD_BLOCKS = 8000
FORCED_RD_WINDOW = 400
FORCED_RD_MSE_DB = 1.0
FORCED_RD_GAIN_DB = 0.5

# START-UP FROM RESET
RESET_LIMIT_BLOCKS = 12_000
RESET_POLL_BLOCKS = 250
RESET_AGC_BLOCKS = 6000  # the AGC gain is within 0.3 dB of its final value
RESET_MEASURE_BLOCKS = 400
RESET_GAIN_DB = 1.0  # output gain against the float taps'


def window_figures(z, reference):
    """Output gain and MSE of soft symbols against aligned sent symbols,
    after the best of the four phase tracker rotations."""
    soft, sent = z.ravel(), reference.ravel()
    gains = [np.vdot(sent * 1j ** turn, soft) / np.vdot(sent, sent) for turn in range(4)]
    return abs(max(gains, key=abs)), float(np.mean(targets.data_mse(z, reference)))


async def output_blocks(env, link, blocks):
    """Phase tracker output over ``blocks`` blocks and the sent symbols it
    carries, both as blocks in constellation units."""
    dut = env.dut
    env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
    env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
    await env.cycles(blocks)
    cycles, z = bench.cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
    assert cycles.size and np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
    lag, _ = targets.find_lag(z.ravel()[:4000], link.symbols)
    reference = np.sqrt(10.0) * link.symbols[lag:lag + z.size]
    return z, reference.reshape(z.shape)


def float_gain(codes, word, symbols, fir):
    """Output gain of the least-squares float FFE of the build's float receiver."""
    baseband = bench.float_receiver(codes[:120_000], word, fir, FLOOR)["baseband"]
    _, delay, taps = targets.best_float_ffe(baseband, symbols, 100, 30_000)
    z = targets.window_matrix(baseband, 100, 30_000, delay) @ taps
    reference = symbols[100:30_100]
    return abs(np.vdot(reference, z) / np.vdot(reference, reference))


@cocotb.test()
async def test_forced_rd(dut):
    """16-QAM, 20 dB SNR, roll-off 0.1, 10 dB CSPR (6 dB in the low-CSPR
    build): forced radius-directed adaptation at k = 10 from the float taps
    for 8,000 blocks keeps the output MSE within 1 dB of the frozen taps' and
    the output gain within 0.5 dB, and saturates no tap."""
    rng = np.random.default_rng(SEED + 6)
    env = bench.TopEnv(dut, "forced RD")
    link, codes = bench.make_codes(rng, (FORCED_RD_BLOCKS + 1500) * SYMBOLS, cspr_db=CSPR_DB,
                                   snr_db=20.0)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply(bench.base_settings(word, codes))
    await env.cycles(120)
    _, offset, gain, _ = await bench.measure_alignment(env, codes, word, fir, floor=FLOOR)
    baseband = bench.float_receiver(codes[:120_000], word, fir, FLOOR)["baseband"]
    snr, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)
    dut_taps, p = bench.float_taps_for_dut(taps, delay, gain, offset)
    env.log(f"float FFE {snr:.2f} dB at delay {delay}, p {p}")

    await env.load_bank(1, dut_taps, p)
    await env.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60,
                     rm.LMS_CTRL: bench.lms_ctrl(freeze=1, force_mode=1)})
    await env.cycles(160)
    frozen_gain, frozen_mse = window_figures(*await output_blocks(env, link, FORCED_RD_WINDOW))
    await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_TAP_SAT)
    await env.apply({rm.LMS_CTRL: bench.lms_ctrl(force_mode=1)})
    z, reference = await output_blocks(env, link, FORCED_RD_BLOCKS)
    irq = await env.read(rm.IRQ_STATUS)
    status = await env.read(rm.STATUS)
    seconds = env.finish()

    trace = [window_figures(z[first:first + FORCED_RD_WINDOW],
                            reference[first:first + FORCED_RD_WINDOW])
             for first in range(0, z.shape[0] - FORCED_RD_WINDOW + 1, 1000)]
    end_gain, end_mse = window_figures(z[-FORCED_RD_WINDOW:], reference[-FORCED_RD_WINDOW:])
    mse_db = targets.db(end_mse / frozen_mse)
    gain_db = 20 * np.log10(end_gain / frozen_gain)
    saturated = bool(irq >> rm.IRQ_TAP_SAT & 1)
    dd_mode = bool(status & rm.STATUS_DD_MODE)
    env.log(f"frozen: gain {frozen_gain:.3f}, MSE {targets.db(frozen_mse):.2f} dB; every 1000 "
            f"blocks: " + ", ".join(f"{value:.3f}/{targets.db(mse):.2f}" for value, mse in trace)
            + f" (gain/MSE dB); last {FORCED_RD_WINDOW} blocks {mse_db:+.2f} dB MSE, "
            f"{gain_db:+.2f} dB gain; TAP_SAT {saturated}, DD mode {dd_mode}; {seconds:.1f} s wall")
    passed = abs(mse_db) <= FORCED_RD_MSE_DB and abs(gain_db) <= FORCED_RD_GAIN_DB
    name = "forced_rd"
    bench.record_result(name, "output MSE, frozen float taps", f"{targets.db(frozen_mse):.2f}", "-",
                        "dB", True)
    bench.record_result(name, f"output MSE change after {FORCED_RD_BLOCKS} blocks",
                        f"{mse_db:+.2f}", f"within {FORCED_RD_MSE_DB}", "dB",
                        abs(mse_db) <= FORCED_RD_MSE_DB)
    bench.record_result(name, f"output gain change after {FORCED_RD_BLOCKS} blocks",
                        f"{gain_db:+.2f}", f"within {FORCED_RD_GAIN_DB}", "dB",
                        abs(gain_db) <= FORCED_RD_GAIN_DB)
    bench.record_result(name, "TAP_SAT, DD mode", f"{saturated} {dd_mode}", "False False", "-",
                        not saturated and not dd_mode)
    bench.record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert not saturated and not dd_mode, f"TAP_SAT {saturated}, DD mode {dd_mode}"
    assert passed, f"output MSE {mse_db:+.2f} dB, gain {gain_db:+.2f} dB after {FORCED_RD_BLOCKS} blocks"


@cocotb.test()
async def test_reset_startup(dut):
    """16-QAM, 20 dB SNR, roll-off 0.1, 10 dB CSPR (6 dB in the low-CSPR
    build), from i_rst_n with every register at its reset value but
    NCO_FREQ, which carries the link's offset: the LMS reaches
    decision-directed mode and holds it once the AGC, which starts from its
    reset gain, has settled, with the output gain within 1 dB of the float
    taps'."""
    rng = np.random.default_rng(SEED + 7)
    env = bench.TopEnv(dut, "start-up from reset")
    link, codes = bench.make_codes(rng, (RESET_LIMIT_BLOCKS + 2 * RESET_MEASURE_BLOCKS + 800)
                                   * SYMBOLS, cspr_db=CSPR_DB, snr_db=20.0)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    reference_gain = float_gain(codes, word, link.symbols, fir)
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("mode_change", dut.u_lms.o_mode_change)
    start = await env.apply({rm.NCO_FREQ: (-word) % (1 << 32)})

    trace = []
    dd_block = None
    while env.cycle - start < RESET_LIMIT_BLOCKS:
        await env.cycles(RESET_POLL_BLOCKS)
        status = await env.read(rm.STATUS)
        mse = await env.read(rm.MSE)
        agc = await env.read(rm.AGC_GAIN)
        trace.append((env.cycle - start, targets.db(max(mse, 1) / 65536), agc / 256,
                      bool(status & rm.STATUS_DD_MODE)))
        if status & rm.STATUS_DD_MODE:
            dd_block = env.cycle - start
            break
    await env.cycles(max(RESET_MEASURE_BLOCKS, RESET_AGC_BLOCKS - (env.cycle - start)))
    dd_before = bool(await env.read(rm.STATUS) & rm.STATUS_DD_MODE)
    changes_before = await env.read(rm.MODE_CHANGE_COUNT)
    z, reference = await output_blocks(env, link, RESET_MEASURE_BLOCKS)
    dd_end = bool(await env.read(rm.STATUS) & rm.STATUS_DD_MODE) and dd_before
    changes = await env.read(rm.MODE_CHANGE_COUNT)
    agc = await env.read(rm.AGC_GAIN) / 256
    seconds = env.finish()

    end_gain, end_mse = window_figures(z, reference)
    gain_db = 20 * np.log10(end_gain / reference_gain)
    env.log("per poll (blocks, MSE register dB, AGC gain, DD): "
            + "; ".join(f"{blocks} {mse:.2f} {agc:.2f} {int(dd)}" for blocks, mse, agc, dd in trace))
    env.log(f"decision-directed mode after {dd_block} blocks (polled every {RESET_POLL_BLOCKS}); "
            f"over the last {RESET_MEASURE_BLOCKS} of {env.cycle - start} blocks DD {dd_end}, mode "
            f"changes {changes - changes_before}; MODE_CHANGE_COUNT {changes}, AGC gain {agc:.2f}; "
            f"output gain {end_gain:.3f} "
            f"({gain_db:+.2f} dB against the float taps' {reference_gain:.3f}), MSE "
            f"{targets.db(end_mse):.2f} dB; {seconds:.1f} s wall")
    name = "reset_startup"
    reached = dd_block is not None and dd_end and changes == changes_before
    bench.record_result(name, "blocks from reset to decision-directed mode", dd_block,
                        f"<= {RESET_LIMIT_BLOCKS}", "blocks", dd_block is not None)
    bench.record_result(name, f"decision-directed mode held over the last {RESET_MEASURE_BLOCKS} "
                        "blocks, MODE_CHANGE_COUNT", f"{dd_end and changes == changes_before} "
                        f"{changes}", "True", "-", reached)
    bench.record_result(name, "output gain against the float taps'", f"{gain_db:+.2f}",
                        f"within {RESET_GAIN_DB}", "dB", abs(gain_db) <= RESET_GAIN_DB)
    bench.record_result(name, "output MSE", f"{targets.db(end_mse):.2f}", "-", "dB", True)
    bench.record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert reached, (f"decision-directed mode after {dd_block} blocks, held over the last "
                     f"{RESET_MEASURE_BLOCKS} blocks {dd_end and changes == changes_before}")
    assert abs(gain_db) <= RESET_GAIN_DB, f"output gain {gain_db:+.2f} dB off the float taps'"


# FALSE STATE
FALSE_GAIN = 0.7
FALSE_JUNK = 0.16  # output power of the junk taps, in Es
FALSE_DD_SYMBOLS = 21_000  # several long spans of K in forced DD
# The return to automatic starts a mode hold of one short span (16 blocks at
# 140 lanes), in which K cannot change the mode, so 64 blocks count from its
# end.
FALSE_EXIT_BLOCKS = 64 + 16  # blocks allowed from automatic mode to RD mode
FALSE_POLL_BLOCKS = 25
FALSE_LIMIT_BLOCKS = 4000
FALSE_MEASURE_BLOCKS = 400
FALSE_SETTLE_WINDOWS = 4  # windows of FALSE_MEASURE_BLOCKS in DD mode before the last one
FALSE_GAIN_DB = 1.0


def k_value(z2, z4):
    """K as firmware forms it from LMS_Z2 and LMS_Z4."""
    return z4 * 2 ** 16 / z2 ** 2 if z2 else float("nan")


@cocotb.test()
async def test_false_state(dut):
    """16-QAM, 20 dB SNR, roll-off 0.1, 10 dB CSPR (6 dB in the low-CSPR
    build): taps of a gain of 0.7 plus junk of 0.16 Es held in forced
    decision-directed mode, then the LMS in automatic mode at k = 10: K sends
    the engine back to radius-directed mode while the MSE register is below
    LMS_MSE_EXIT, and the LMS then reaches decision-directed mode and holds
    it with the output gain within 1 dB of the float taps'."""
    rng = np.random.default_rng(SEED + 8)
    env = bench.TopEnv(dut, "false state")
    dd_blocks = -(-FALSE_DD_SYMBOLS // SYMBOLS)
    link, codes = bench.make_codes(rng, (dd_blocks + FALSE_LIMIT_BLOCKS + 8 * FALSE_MEASURE_BLOCKS
                                         + 1500) * SYMBOLS, cspr_db=CSPR_DB, snr_db=20.0)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    reference_gain = float_gain(codes, word, link.symbols, fir)
    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply(bench.base_settings(word, codes))
    await env.cycles(120)
    _, offset, gain, _ = await bench.measure_alignment(env, codes, word, fir, floor=FLOOR)
    baseband = bench.float_receiver(codes[:120_000], word, fir, FLOOR)["baseband"]
    _, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)

    # the float taps scaled to an output gain of 0.7, and junk with no part
    # along the sent symbols
    matrix = targets.window_matrix(baseband, 100, 30_000, delay)
    sent = link.symbols[100:30_100]
    float_output_gain = abs(np.vdot(sent, matrix @ taps) / np.vdot(sent, sent))
    noise = rng.standard_normal(taps.size) + 1j * rng.standard_normal(taps.size)
    noise -= np.vdot(sent, matrix @ noise) / np.vdot(sent, matrix @ taps) * taps
    noise *= np.sqrt(FALSE_JUNK / np.mean(np.abs(matrix @ noise) ** 2))
    dut_taps, p = bench.float_taps_for_dut(FALSE_GAIN / float_output_gain * taps + noise, delay,
                                           gain, offset)

    await env.load_bank(1, dut_taps, p)
    await env.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60,
                     rm.LMS_CTRL: bench.lms_ctrl(freeze=1, force_mode=2)})
    await env.cycles(dd_blocks)
    held_gain, held_mse = window_figures(*await output_blocks(env, link, FALSE_MEASURE_BLOCKS))
    mse_register = await env.read(rm.MSE)
    k_held = k_value(await env.read(rm.LMS_Z2), await env.read(rm.LMS_Z4))
    mse_exit = rm.SHADOWS[rm.LMS_MSE_EXIT][0]
    k_exit = (rm.SHADOWS[rm.LMS_K16][0] >> 16 & 0x3FF) / 256
    changes_start = await env.read(rm.MODE_CHANGE_COUNT)

    start = await env.apply({rm.LMS_CTRL: bench.lms_ctrl()})
    left = None
    while env.cycle - start < FALSE_EXIT_BLOCKS + 40:
        await env.cycles(4)
        if not await env.read(rm.STATUS) & rm.STATUS_DD_MODE:
            left = env.cycle - start
            break
    dd_block = None
    trace = []
    while left is not None and env.cycle - start < FALSE_LIMIT_BLOCKS:
        await env.cycles(FALSE_POLL_BLOCKS)
        status = await env.read(rm.STATUS)
        mse = await env.read(rm.MSE)
        trace.append((env.cycle - start, targets.db(max(mse, 1) / 65536),
                      k_value(await env.read(rm.LMS_Z2), await env.read(rm.LMS_Z4))))
        if status & rm.STATUS_DD_MODE:
            dd_block = env.cycle - start
            break
    settle = []
    for _ in range(FALSE_SETTLE_WINDOWS if dd_block is not None else 0):
        settle.append(window_figures(*await output_blocks(env, link, FALSE_MEASURE_BLOCKS)))
    dd_before = bool(await env.read(rm.STATUS) & rm.STATUS_DD_MODE)
    changes_before = await env.read(rm.MODE_CHANGE_COUNT)
    z, reference = await output_blocks(env, link, FALSE_MEASURE_BLOCKS)
    dd_end = bool(await env.read(rm.STATUS) & rm.STATUS_DD_MODE) and dd_before
    changes = await env.read(rm.MODE_CHANGE_COUNT)
    seconds = env.finish()

    end_gain, end_mse = window_figures(z, reference)
    gain_db = 20 * np.log10(end_gain / reference_gain)
    detected = (left is not None and left <= FALSE_EXIT_BLOCKS and mse_register <= mse_exit
                and k_held > k_exit)
    held = dd_block is not None and dd_end and changes == changes_before
    register_db = targets.db(max(mse_register, 1) / 65536)
    env.log(f"held in forced DD for {dd_blocks} blocks: output gain {held_gain:.3f}, MSE "
            f"{targets.db(held_mse):.2f} dB, MSE register {register_db:.2f} dB, K {k_held:.3f} "
            f"(reset EXIT {k_exit:.3f}); automatic: RD mode after {left} blocks, DD mode after "
            f"{dd_block} blocks (polled every {FALSE_POLL_BLOCKS}), mode changes "
            f"{changes - changes_start}; per poll (blocks, MSE register dB, K): "
            + "; ".join(f"{blocks} {mse:.2f} {k:.3f}" for blocks, mse, k in trace)
            + f"; then per {FALSE_MEASURE_BLOCKS} blocks "
            + ", ".join(f"{value:.3f}/{targets.db(mse):.2f}" for value, mse in settle)
            + f" (gain/MSE dB); last {FALSE_MEASURE_BLOCKS} blocks DD held {held}, output gain "
            f"{end_gain:.3f} ({gain_db:+.2f} dB against the float taps' {reference_gain:.3f}), MSE "
            f"{targets.db(end_mse):.2f} dB; {seconds:.1f} s wall")
    name = "false_state"
    bench.record_result(name, "output gain and MSE held in forced DD",
                        f"{held_gain:.3f} {targets.db(held_mse):.2f}", "-", "-, dB", True)
    bench.record_result(name, "MSE register and K held in forced DD",
                        f"{register_db:.2f} {k_held:.3f}",
                        f"MSE <= EXIT, K > {k_exit:.3f}", "dB, -", mse_register <= mse_exit
                        and k_held > k_exit)
    bench.record_result(name, "blocks from automatic mode to RD mode", left,
                        f"<= {FALSE_EXIT_BLOCKS}", "blocks", detected)
    bench.record_result(name, "blocks from automatic mode to DD mode", dd_block,
                        f"<= {FALSE_LIMIT_BLOCKS}", "blocks", dd_block is not None)
    bench.record_result(name, f"DD mode held over the last {FALSE_MEASURE_BLOCKS} blocks", held,
                        "True", "-", held)
    bench.record_result(name, "output gain against the float taps'", f"{gain_db:+.2f}",
                        f"within {FALSE_GAIN_DB}", "dB", abs(gain_db) <= FALSE_GAIN_DB)
    bench.record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert detected, (f"the false state was not left by K: RD after {left} blocks, MSE register "
                      f"0x{mse_register:04x}, K {k_held:.3f}")
    assert held, f"DD mode after {dd_block} blocks, held {dd_end and changes == changes_before}"
    assert abs(gain_db) <= FALSE_GAIN_DB, f"output gain {gain_db:+.2f} dB off the float taps'"


# STABILITY IN FORCED RD MODE
# The clean link gives the highest output SNR the ADC band allows, where the
# radius-directed error is stiffest in the ISI directions.
CLEAN_LINK = {"cspr_db": 14.0, "rolloff": 0.01, "snr_db": 30.0}
STABILITY_STEPS = (6, 16)
STABILITY_BLOCKS = 320
STABILITY_FROZEN_BLOCKS = 300
STABILITY_LATE_BLOCKS = 100
STABILITY_DB = 1.0


def normalized_mse(z, reference):
    """Error power against the best complex gain times the reference,
    relative to that gain's signal power, and the gain."""
    soft, sent = z.ravel(), reference.ravel()
    gain = np.vdot(sent, soft) / np.vdot(sent, sent)
    error = np.mean(np.abs(soft - gain * sent) ** 2)
    return error / (abs(gain) ** 2 * np.mean(np.abs(sent) ** 2)), abs(gain)


async def rd_stability(dut, order):
    qam64 = int(order == 64)
    rng = np.random.default_rng(SEED + 9 + qam64)
    env = bench.TopEnv(dut, f"forced RD stability, {order}-QAM")
    blocks = len(STABILITY_STEPS) * (STABILITY_FROZEN_BLOCKS + STABILITY_BLOCKS + 400) + 1500
    link, codes = bench.make_codes(rng, blocks * SYMBOLS, order=order, **CLEAN_LINK)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply({**bench.base_settings(word, codes), rm.DEMAP_CTRL: qam64})
    await env.cycles(120)
    _, offset, gain, _ = await bench.measure_alignment(env, codes, word, fir, floor=FLOOR)
    baseband = bench.float_receiver(codes[:120_000], word, fir, FLOOR)["baseband"]
    snr, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)
    dut_taps, p = bench.float_taps_for_dut(taps, delay, gain, offset)
    dut_taps = dut_taps * np.sqrt((42.0 if qam64 else 10.0) / 10.0)
    env.log(f"{order}-QAM clean link: float FFE {snr:.2f} dB at delay {delay}, p {p}")

    failures = []
    for step_k in STABILITY_STEPS:
        bank = int(not await env.read(rm.STATUS) & rm.STATUS_ACTIVE_BANK)
        await env.load_bank(bank, dut_taps, p)
        await env.apply({rm.FFE_CTRL: bank, rm.CARRIER_CTRL: 0x60,
                         rm.LMS_CTRL: bench.lms_ctrl(step_k=step_k, freeze=1, force_mode=1)})
        await env.cycles(160)
        z, reference = await output_blocks(env, link, STABILITY_FROZEN_BLOCKS)
        frozen, frozen_gain = normalized_mse(z, reference)
        await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_TAP_SAT)
        await env.apply({rm.LMS_CTRL: bench.lms_ctrl(step_k=step_k, force_mode=1)})
        z, reference = await output_blocks(env, link, STABILITY_BLOCKS)
        saturated = bool(await env.read(rm.IRQ_STATUS) >> rm.IRQ_TAP_SAT & 1)
        late, late_gain = normalized_mse(z[-STABILITY_LATE_BLOCKS:],
                                         reference[-STABILITY_LATE_BLOCKS:])
        trace = [targets.db(normalized_mse(z[first:first + 80], reference[first:first + 80])[0])
                 for first in range(0, STABILITY_BLOCKS, 80)]
        growth = targets.db(late / frozen)
        passed = growth <= STABILITY_DB and not saturated
        env.log(f"k = {step_k}: frozen {targets.db(frozen):.2f} dB at gain {frozen_gain:.3f}; "
                "adapting per 80 blocks " + ", ".join(f"{value:.2f}" for value in trace)
                + f" dB; last {STABILITY_LATE_BLOCKS} blocks {targets.db(late):.2f} dB at gain "
                f"{late_gain:.3f}, {growth:+.2f} dB; TAP_SAT {saturated}")
        name = f"rd_stability_{order}qam"
        bench.record_result(name, f"output MSE change at k = {step_k}, last "
                            f"{STABILITY_LATE_BLOCKS} of {STABILITY_BLOCKS} blocks against "
                            f"{STABILITY_FROZEN_BLOCKS} frozen", f"{growth:+.2f}",
                            f"<= {STABILITY_DB}", "dB", growth <= STABILITY_DB)
        bench.record_result(name, f"TAP_SAT at k = {step_k}", saturated, "False", "-",
                            not saturated)
        if not passed:
            failures.append(f"k = {step_k}: {growth:+.2f} dB, TAP_SAT {saturated}")
    seconds = env.finish()
    bench.record_result(f"rd_stability_{order}qam", "wall time", f"{seconds:.1f}", "-", "s", True)
    assert not failures, f"{order}-QAM forced RD: " + "; ".join(failures)


@cocotb.test()
async def test_rd_stability_16qam(dut):
    """Clean link in 16-QAM, float taps, forced RD at k = 6 and 16: the
    normalized output MSE of the last 100 of 320 adapting blocks within 1 dB
    of the 300 frozen blocks before, and no tap saturated."""
    await rd_stability(dut, 16)


@cocotb.test()
async def test_rd_stability_64qam(dut):
    """The same in 64-QAM."""
    await rd_stability(dut, 64)
