import os
import time

import cocotb
import numpy as np

from model import firmware, float_rx, recon, stimulus, targets, volterra
from model import out as out_model
from model import regs as rm
import test_convergence as convergence
import test_targets as bench

LANES = int(os.environ.get("BQK_LANES", "140"))
LOW_CSPR = int(os.environ.get("BQK_LOW_CSPR", "0"))
VOLTERRA = int(os.environ.get("BQK_VOLTERRA", "0"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SYMBOLS = LANES // 2

# REQUIREMENTS
ACCURACY_BOUND_DB = 0.5
CONVERGENCE_BOUND_DB = 1.0
CONVERGENCE_SYMBOLS = 30_000
THROUGHPUT_CYCLES = 10_000
LATENCY_LIMIT = 64  # 2-sps build only

# LINKS (CSPR dB, length km): the release accuracy link of the build, and in
# the 2-sps build the 8 dB links where the kernel earns its cost
ACCURACY_LINKS = ((6.0, 0.0),) if LOW_CSPR else ((10.0, 0.0), (8.0, 0.0), (8.0, 40.0))
LINK_SYMBOLS = 420_000  # every segment of a case without a wrap of the stream
TRAIN_SYMBOLS = 60_000
FROZEN_BLOCKS = 600
ADAPT_BLOCKS = 1000
FRONT_LATENCY = sum(recon.Recon(LANES, low_cspr=bool(LOW_CSPR)).latencies.values())
KERNEL_FREEZE = volterra.control_word(freeze=1)
KERNEL_OFF = volterra.control_word(enable=0)


def lms_ctrl(step_k=10, freeze=0, force_mode=0, guard_en=0):
    return step_k | freeze << 8 | force_mode << 9 | guard_en << 12


def check_build():
    assert VOLTERRA == 1, f"the kernel targets need a VOLTERRA = 1 build, the row passes {VOLTERRA}"


# FLOAT KERNEL IN THE FRAME OF THE DESIGN
async def align(env, dut, codes, word, fir, floor=1e-6):
    """The alignment of the FFE input against the float baseband, and the
    NCO phase Θ of the first aligned block on the LMS sample input."""
    lms = dut.u_lms
    env.probe("theta", lms.i_x_theta, lms.i_x_valid)
    first, offset, gain, field_error = await bench.measure_alignment(env, codes, word, fir,
                                                                     floor=floor)
    phases = dict(env.stop_probe("theta"))
    assert first in phases, "no NCO phase recorded with the first aligned block"
    return first, offset, gain, field_error, phases[first]


def float_kernel(word, offset, first, theta, tag):
    """The float receiver's kernel with the rotation of the design.

    FFE input lane l of the block in cycle c was rotated by Θ(c) + l·F, and
    float sample m is lane m - offset - LANES·(c - first) of it, so with a
    constant word the design's phase of float sample m is
    Θ(first) + F·(m - offset), which sets the start phase of the float
    rotation. With ψ zero the float kernel's R_c then equals the design's,
    and the design's coefficients are the float ones scaled. The NCO word
    applies from the tagged block with a phase of zero, which gives Θ(first)
    too, and the two must agree."""
    nco_word = (-word) % (1 << 32)
    expected = nco_word * LANES * (first - tag - FRONT_LATENCY) % (1 << 32)
    assert theta == expected, (f"Θ of the first aligned block 0x{theta:08x}, 0x{expected:08x} "
                               f"from the tag")
    start = (nco_word * offset - theta) % (1 << 32)
    return float_rx.FloatKernel(word=word, lanes=LANES, block_start=offset % LANES,
                                start_phase=start)


def kernel_for_dut(coefficients, gain):
    """Float coefficients as the design's (constellation units per field²):
    the design's products are |gain|² times the float ones and its output
    sqrt(10) times the float output."""
    return np.sqrt(10.0) * np.asarray(coefficients) / abs(gain) ** 2


async def load_kernel(env, bank, coefficients, psi=0.0):
    await env.wait_not_busy()
    await env.write(rm.KERNEL_INDEX, bank << volterra.INDEX_BANK_BIT)
    for word in volterra.bank_words(coefficients, psi):
        await env.write(rm.KERNEL_DATA, word)


async def measure(env, dut, link, blocks, reference):
    """Output SNR of the design over ``blocks`` phase tracker blocks, and of
    the float outputs ``reference`` (name: function of lag and count) on the
    same symbols."""
    env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
    env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
    await env.cycles(blocks)
    cycles, z = bench.cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
    assert cycles.size and np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
    soft = z.ravel()
    lag, _ = targets.find_lag(soft[:4000], link.symbols)
    assert lag + soft.size <= link.symbols.size, "the measurement reached the end of the link"
    symbols = link.symbols[lag:lag + soft.size]
    floats = {name: targets.gain_snr_db(output(lag, soft.size), symbols)
              for name, output in reference.items()}
    return targets.gain_snr_db(soft, symbols), floats, soft.size


# ACCURACY
async def accuracy_case(dut, cspr_db, length_km):
    check_build()
    name = f"accuracy, CSPR {cspr_db:.0f} dB, {length_km:.0f} km"
    rng = np.random.default_rng(SEED + 10 * int(cspr_db) + int(length_km))
    env = bench.TopEnv(dut, name)
    link, codes = bench.make_codes(rng, LINK_SYMBOLS, cspr_db=cspr_db, snr_db=20.0,
                                   length_km=length_km)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    # The float receivers clamp at the LOG_FLOOR in use. The 2-sps release
    # target clamped at 10^-6, which is kept beside it as a second reference.
    floor = targets.LOG_FLOOR_RESET
    await env.start(targets.pack_blocks(codes, LANES))
    tag = await env.apply(bench.base_settings(word, codes))
    await env.cycles(120)
    first, offset, gain, field_error, theta = await align(env, dut, codes, word, fir, floor)

    # float receiver: FFE alone and FFE with the kernel, trained on the same symbols
    baseband = bench.float_receiver(codes, word, fir, floor)["baseband"]
    kernel = float_kernel(word, offset, first, theta, tag)
    kernel_snr, delay, taps, coefficients = kernel.best(baseband, link.symbols, 100,
                                                        TRAIN_SYMBOLS)
    linear_snr, linear_delay, linear_taps = targets.best_float_ffe(baseband, link.symbols, 100,
                                                                   TRAIN_SYMBOLS)
    env.log(f"float: FFE {linear_snr:.2f} dB at delay {linear_delay}, FFE with the kernel "
            f"{kernel_snr:.2f} dB at delay {delay}, largest |h| "
            f"{np.max(np.abs(coefficients)):.2f}")

    def float_output(taps_used, coefficients_used, delay_used):
        return lambda lag, count: kernel.output(baseband, lag, count, delay_used, taps_used,
                                                coefficients_used)

    reference_on = {"kernel": float_output(taps, coefficients, delay)}
    reference_off = {"FFE alone": float_output(linear_taps, None, linear_delay)}
    if not LOW_CSPR:
        deep = bench.float_receiver(codes, word, fir, 1e-6)["baseband"]
        deep_kernel = float_rx.FloatKernel(word=word, lanes=LANES, block_start=offset % LANES,
                                           start_phase=kernel.start_phase)
        _, deep_delay, deep_taps, deep_coefficients = deep_kernel.best(
            deep, link.symbols, 100, TRAIN_SYMBOLS)
        _, deep_linear_delay, deep_linear_taps = targets.best_float_ffe(
            deep, link.symbols, 100, TRAIN_SYMBOLS)
        reference_on["kernel, floor 1e-6"] = lambda lag, count: deep_kernel.output(
            deep, lag, count, deep_delay, deep_taps, deep_coefficients)
        reference_off["FFE alone, floor 1e-6"] = lambda lag, count: deep_kernel.output(
            deep, lag, count, deep_linear_delay, deep_linear_taps, None)

    # the design with the float taps and kernel, then with the linear taps alone
    dut_taps, p = bench.float_taps_for_dut(taps, delay, gain, offset)
    dut_kernel = kernel_for_dut(coefficients, gain)
    await env.load_bank(1, dut_taps, p)
    await load_kernel(env, 1, dut_kernel)
    await env.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60, rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await env.cycles(500)
    frozen_on = await measure(env, dut, link, FROZEN_BLOCKS, reference_on)
    await env.apply({rm.LMS_CTRL: lms_ctrl()})
    await env.cycles(700)
    adapting_on = await measure(env, dut, link, ADAPT_BLOCKS, reference_on)

    linear_dut_taps, linear_p = bench.float_taps_for_dut(linear_taps, linear_delay, gain, offset)
    await env.load_bank(0, linear_dut_taps, linear_p)
    await env.apply({rm.FFE_CTRL: 0, rm.KERNEL_CTRL: KERNEL_OFF, rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await env.cycles(500)
    frozen_off = await measure(env, dut, link, FROZEN_BLOCKS, reference_off)
    seconds = env.finish()

    test = f"volterra_accuracy_{cspr_db:.0f}db_{length_km:.0f}km"
    passed = True
    for label, (fixed, floats, count), key in (
            ("kernel on, taps and kernel frozen at the float fit", frozen_on, "kernel"),
            ("kernel on, LMS and kernel adapting", adapting_on, "kernel"),
            ("kernel off, taps frozen at the float FFE fit", frozen_off, "FFE alone")):
        reference = max(value for name, value in floats.items() if name.startswith(key))
        difference = reference - fixed
        env.log(f"{label}: fixed point {fixed:.2f} dB over {count} symbols, float "
                + ", ".join(f"{name} {value:.2f} dB" for name, value in floats.items())
                + f", difference {difference:.2f} dB")
        bench.record_result(test, f"fixed-point output SNR, {label}", f"{fixed:.2f}", "-", "dB",
                            True)
        for name, value in floats.items():
            bench.record_result(test, f"float SNR ({name}), {label}", f"{value:.2f}", "-", "dB",
                                True)
        checked = label.startswith("kernel on, taps")
        ok = difference <= ACCURACY_BOUND_DB
        bench.record_result(test, f"float minus fixed, {label}", f"{difference:.2f}",
                            f"<= {ACCURACY_BOUND_DB}" if checked else "-", "dB",
                            ok or not checked)
        if checked:
            passed = ok
    gain_fixed = frozen_on[0] - frozen_off[0]
    bench.record_result(test, "kernel gain in fixed point (on minus off, frozen)",
                        f"{gain_fixed:.2f}", "-", "dB", True)
    bench.record_result(test, "kernel gain in float", f"{kernel_snr - linear_snr:.2f}", "-",
                        "dB", True)
    bench.record_result(test, "field error against float, same FIR", f"{field_error:.1f}", "-",
                        "dB", True)
    bench.record_result(test, "wall time", f"{seconds:.1f}", "-", "s", True)
    env.log(f"kernel gain {gain_fixed:.2f} dB in fixed point, {kernel_snr - linear_snr:.2f} dB in "
            f"float; {seconds:.1f} s wall")
    assert passed, (f"fixed point {frozen_on[0]:.2f} dB with the kernel against float "
                    f"{frozen_on[1]['kernel']:.2f} dB")


def accuracy_test(cspr_db, length_km):
    async def run(dut):
        await accuracy_case(dut, cspr_db, length_km)
    run.__name__ = f"test_accuracy_{cspr_db:.0f}db_{length_km:.0f}km"
    run.__qualname__ = run.__name__
    run.__doc__ = (f"16-QAM, CSPR {cspr_db:.0f} dB, {length_km:.0f} km, 20 dB SNR: output SNR "
                   "with the float receiver's taps and kernel within 0.5 dB of the float "
                   "receiver, and the same build with the kernel off beside it.")
    return cocotb.test()(run)


for _cspr_db, _length_km in ACCURACY_LINKS:
    globals()[f"test_accuracy_{_cspr_db:.0f}db_{_length_km:.0f}km"] = accuracy_test(_cspr_db,
                                                                                   _length_km)


# KERNEL STEP
@cocotb.test()
async def test_kernel_stability(dut):
    """Release accuracy link of the build: from the float receiver's taps and
    kernel in forced decision-directed mode at k = 10, the kernel steps
    kv = 6 and 16 keep the output MSE over 320 blocks within 1 dB of the
    frozen MSE and saturate no coefficient."""
    check_build()
    cspr_db = ACCURACY_LINKS[0][0]
    rng = np.random.default_rng(SEED + 5)
    env = bench.TopEnv(dut, "kernel step stability")
    link, codes = bench.make_codes(rng, 300_000, cspr_db=cspr_db, snr_db=20.0)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    floor = targets.LOG_FLOOR_RESET
    await env.start(targets.pack_blocks(codes, LANES))
    tag = await env.apply(bench.base_settings(word, codes))
    await env.cycles(120)
    first, offset, gain, _, theta = await align(env, dut, codes, word, fir, floor)
    baseband = bench.float_receiver(codes, word, fir, floor)["baseband"]
    kernel = float_kernel(word, offset, first, theta, tag)
    snr, delay, taps, coefficients = kernel.best(baseband, link.symbols, 100, 30_000)
    dut_taps, p = bench.float_taps_for_dut(taps, delay, gain, offset)
    dut_kernel = kernel_for_dut(coefficients, gain)
    env.log(f"float FFE with the kernel {snr:.2f} dB at delay {delay}, p {p}")

    blocks = 320
    bank = 0
    failures = []
    for step in (6, 16):
        bank ^= 1
        await env.load_bank(bank, dut_taps, p)
        await load_kernel(env, bank, dut_kernel)
        await env.apply({rm.FFE_CTRL: bank, rm.CARRIER_CTRL: 0x60,
                         rm.LMS_CTRL: lms_ctrl(freeze=1, force_mode=2),
                         rm.KERNEL_CTRL: volterra.control_word(step=step)})
        await env.cycles(160)
        frozen = await bench.block_mse(env, link, 80)
        await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_KERNEL_SAT)
        await env.apply({rm.LMS_CTRL: lms_ctrl(force_mode=2)})
        mse = await bench.block_mse(env, link, blocks)
        saturated = bool(await env.read(rm.IRQ_STATUS) & (1 << rm.IRQ_KERNEL_SAT))
        reference = targets.db(np.mean(frozen[-50:]))
        late = targets.db(np.mean(mse[-50:]))
        growth = late - reference
        trace = [targets.db(np.mean(mse[start:start + 40])) for start in range(0, mse.size, 40)]
        env.log(f"kv = {step}, k = 10: MSE {reference:.2f} dB frozen, then per 40 blocks "
                + " ".join(f"{value:.2f}" for value in trace)
                + f" dB adapting, growth {growth:.2f} dB, KERNEL_SAT {saturated}")
        name = f"DD, k = 10, kv = {step}"
        bench.record_result("volterra_kernel_stability", f"MSE growth over {mse.size} blocks, {name}",
                            f"{growth:.2f}", "<= 1.0", "dB", growth <= 1.0)
        bench.record_result("volterra_kernel_stability", f"MSE frozen and last 50 blocks, {name}",
                            f"{reference:.2f} {late:.2f}", "-", "dB", True)
        bench.record_result("volterra_kernel_stability", f"KERNEL_SAT, {name}", saturated, False,
                            "-", not saturated)
        if growth > 1.0 or saturated:
            failures.append(name)
    seconds = env.finish()
    bench.record_result("volterra_kernel_stability", "wall time", f"{seconds:.1f}", "-", "s", True)
    assert not failures, f"unstable or saturated: {failures}"


# CONVERGENCE
CONVERGENCE_LINK_SYMBOLS = 1_000_000  # the search and three runs without a wrap of the stream


def reference_link(seed):
    """The reference link of the build at 40 km with a random sampling phase,
    as the release's convergence target draws it, long enough for the
    steady-state run with the kernel off beside the other two."""
    rng = np.random.default_rng(seed)
    sampling_phase = float(rng.uniform(0.0, 2.0))
    config = stimulus.LinkConfig(order=16, cspr_db=convergence.CSPR_DB[LOW_CSPR], snr_db=20.0,
                                 rolloff=0.1, length_km=convergence.LENGTH_KM)
    link = stimulus.make_link(rng, CONVERGENCE_LINK_SYMBOLS, config)
    delayed = targets.fractional_delay(link.intensity, sampling_phase)
    codes = stimulus.quantize(delayed, config.adc_scale, config.dark_level)
    return link, codes, sampling_phase


@cocotb.test()
async def test_convergence(dut):
    """Reference link of the build at 40 km: the firmware preload ranked by
    the running K with the kernel at zero, swapped in with the LMS at 2^-10
    and the kernel at its reset settings. The output MSE just before symbol
    30,000 must lie within 1 dB of the steady state that the LMS holds with
    the kernel from the float receiver's taps and kernel; the steady state
    from the float taps alone with the kernel off is stated beside it."""
    check_build()
    link, codes, sampling_phase = reference_link(SEED)
    word = stimulus.offset_word(link.offset_hz)
    env = bench.TopEnv(dut, "convergence with the kernel")
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("cpr_swap", dut.u_cpr.o_swap)
    env.flag("dd_mode", dut.u_lms.o_dd_mode)
    tag = await env.apply(convergence.start_settings(word, codes))
    await env.cycles(convergence.SETTLE_CYCLES)

    async def inactive_bank():
        return int(not await env.read(rm.STATUS) & rm.STATUS_ACTIVE_BANK)

    async def swap_run(bank, taps, p, kernel, settings, blocks):
        await env.load_bank(bank, taps, p)
        await load_kernel(env, bank, kernel)
        env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
        env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
        start = await env.apply({**settings, rm.FFE_CTRL: bank})
        await env.cycles(blocks + 60)
        cycles, z = bench.cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
        swaps = [cycle for cycle in env.flags["cpr_swap"][1] if cycle >= start]
        assert swaps, "no phase tracker block flagged with the swap"
        keep = cycles >= swaps[0]
        cycles, z = cycles[keep][:blocks], z[keep][:blocks]
        assert cycles.size == blocks and np.all(np.diff(cycles) == 1), "blocks not continuous"
        entries = [cycle for cycle in env.flags["dd_mode"][1] if cycle > cycles[0]]
        dd_block = int(entries[0] - 1 - cycles[0]) if entries else None
        return z, dd_block

    # preload search with the LMS frozen and the kernel at zero
    zero = np.zeros(volterra.TERM_COUNT)
    candidates = convergence.preload_candidates(LOW_CSPR)
    trials = []
    for label, taps, p in candidates:
        bank = await inactive_bank()
        await env.load_bank(bank, taps, p)
        await env.apply({rm.FFE_CTRL: bank})
        await env.cycles(convergence.trial_blocks(LANES))
        values = []
        for _ in range(convergence.READINGS):
            values.append([await env.read(address) for address in (rm.LMS_Z2, rm.LMS_Z4, rm.MSE)])
            await env.cycles(10)
        trials.append((label, p, convergence.reading(values)))
    best = firmware.rank_candidates([trial[2] for trial in trials])[0]
    label, taps, p = candidates[best]
    env.log(f"preload search: {convergence.search_text(trials, best)}")

    env.flags["dd_mode"][1].clear()
    z, dd_block = await swap_run(await inactive_bank(), taps, p, zero,
                                 {**convergence.SWAP_SETTINGS,
                                  rm.KERNEL_CTRL: volterra.control_word()},
                                 convergence.RUN_BLOCKS)
    changes = await env.read(rm.MODE_CHANGE_COUNT)

    # steady states from the float fits, with and without the kernel
    fir = targets.hilbert_firs()["least-squares 63"]
    floor = targets.LOG_FLOOR_RESET
    first, offset, gain, _, theta = await align(env, dut, codes, word, fir, floor)
    baseband = bench.float_receiver(codes, word, fir, floor)["baseband"]
    kernel = float_kernel(word, offset, first, theta, tag)
    kernel_snr, delay, fit_taps, coefficients = kernel.best(baseband, link.symbols, 100, 30_000)
    fit_dut_taps, fit_p = bench.float_taps_for_dut(fit_taps, delay, gain, offset)
    with_kernel, _ = await swap_run(await inactive_bank(), fit_dut_taps, fit_p,
                                    kernel_for_dut(coefficients, gain),
                                    {rm.KERNEL_CTRL: volterra.control_word()},
                                    convergence.REFERENCE_BLOCKS)
    linear_taps, linear_p = convergence.optimum_taps(baseband, link.symbols, offset, gain)
    without_kernel, _ = await swap_run(await inactive_bank(), linear_taps, linear_p, zero,
                                       {rm.KERNEL_CTRL: KERNEL_OFF},
                                       convergence.REFERENCE_BLOCKS)
    seconds = env.finish()

    result = convergence.figures(z, link.symbols, with_kernel, dd_block)
    linear = convergence.figures(without_kernel, link.symbols, without_kernel, None)
    build = "low-CSPR" if LOW_CSPR else "2-sps"
    cspr_db = convergence.CSPR_DB[LOW_CSPR]
    env.log(f"{build} reference link, CSPR {cspr_db:.0f} dB, 40 km, sampling phase "
            f"{sampling_phase:.3f}, preload {label}, float with the kernel {kernel_snr:.2f} dB; "
            + convergence.describe(result)
            + f"; steady state with the kernel off {linear['optimum_db']:.2f} dB; "
            f"MODE_CHANGE_COUNT {changes}; {seconds:.1f} s wall")

    name = "volterra_convergence"
    record = bench.record_result
    record(name, "link", f"{build} 16-QAM 40 km CSPR {cspr_db:.0f} dB SNR 20 dB sampling phase "
           f"{sampling_phase:.3f}", "-", "-", True)
    record(name, "preload chosen by the running K (kernel at zero)", label, "-", "-", True)
    record(name, "output MSE at the swap", f"{result['start_db']:.2f}", "-", "dB", True)
    record(name, "block of the DD entry after the swap", result["dd_block"], "-", "blocks", True)
    record(name, "steady-state output MSE, float taps and kernel, kernel adapting",
           f"{result['optimum_db']:.2f}", "-", "dB", True)
    record(name, "steady-state output MSE, float taps alone, kernel off",
           f"{linear['optimum_db']:.2f}", "-", "dB", True)
    record(name, f"output MSE just before {CONVERGENCE_SYMBOLS} symbols",
           f"{result['target_db']:.2f}", "-", "dB", True)
    record(name, f"MSE against the steady state with the kernel at {CONVERGENCE_SYMBOLS} symbols",
           f"{result['above_db']:+.2f}", f"<= {CONVERGENCE_BOUND_DB}", "dB", result["passed"])
    record(name, "symbols to within 1 dB", result["first_symbols"], f"<= {CONVERGENCE_SYMBOLS}",
           "symbols", result["passed"])
    record(name, "mode changes", changes, "-", "-", True)
    record(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert result["passed"], (f"MSE {result['above_db']:+.2f} dB against the steady state with "
                              f"the kernel at {CONVERGENCE_SYMBOLS} symbols")


# THROUGHPUT AND LATENCY
@cocotb.test()
async def test_throughput_latency(dut):
    """10,000 cycles with valid and TREADY high through kernel adaptation,
    swaps with a preloaded kernel, kernel and LMS freeze, ENABLE off and on,
    and guard slips: one beat every cycle and one fixed latency, at most 64
    cycles in the 2-sps build."""
    check_build()
    rng = np.random.default_rng(SEED + 7)
    env = bench.TopEnv(dut, "throughput and latency with the kernel")
    link, codes = bench.make_codes(rng, 140_000, cspr_db=6.0 if LOW_CSPR else 8.0)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("mode_change", dut.u_lms.o_mode_change)
    env.flag("lms_slip", dut.u_lms.o_slip)
    tag = await env.apply(bench.base_settings(word, codes))
    await env.cycles(120)
    floor = targets.LOG_FLOOR_RESET
    first, offset, gain, _, theta = await align(env, dut, codes, word, fir, floor)
    baseband = bench.float_receiver(codes, word, fir, floor)["baseband"]
    kernel = float_kernel(word, offset, first, theta, tag)
    snr, delay, taps, coefficients = kernel.best(baseband, link.symbols, 100, 30_000)
    dut_taps, p = bench.float_taps_for_dut(taps, delay, gain, offset)
    dut_kernel = kernel_for_dut(coefficients, gain)
    env.log(f"float FFE with the kernel {snr:.2f} dB at delay {delay}, p {p}")

    thresholds = {rm.LMS_MSE_ENTER: 0x2000, rm.LMS_MSE_EXIT: 0x3000}
    events = []
    swaps = []
    bank = 0

    async def swap(taps_to_load, kernel_to_load, settings, label):
        nonlocal bank
        bank ^= 1
        await env.load_bank(bank, taps_to_load, p)
        await load_kernel(env, bank, kernel_to_load, float(rng.random()) if label.endswith("ψ")
                          else 0.0)
        tag_cycle = await env.apply({**settings, rm.FFE_CTRL: bank})
        swaps.append((label, tag_cycle))
        events.append((tag_cycle, label))

    await swap(dut_taps, dut_kernel, {rm.CARRIER_CTRL: 0x60, **thresholds},
               "swap to float taps and kernel")
    await env.cycles(600)
    for settings, label, cycles in (
            ({rm.LMS_CTRL: lms_ctrl(force_mode=2)}, "force DD, kernel adapting", 400),
            ({rm.KERNEL_CTRL: KERNEL_FREEZE}, "kernel freeze", 300),
            ({rm.KERNEL_CTRL: volterra.control_word(), rm.LMS_CTRL: lms_ctrl(freeze=1)},
             "LMS freeze", 300),
            ({rm.LMS_CTRL: lms_ctrl(), rm.KERNEL_CTRL: KERNEL_OFF}, "kernel off", 300),
            ({rm.KERNEL_CTRL: volterra.control_word(step=7)}, "kernel on, step 7", 300)):
        events.append((await env.apply(settings), label))
        await env.cycles(cycles)
    await swap(targets.shift_taps(dut_taps, 3), dut_kernel, {rm.LMS_CTRL: lms_ctrl(guard_en=1)},
               "swap to taps 3 places late, guard on, kernel with ψ")
    await env.cycles(700)
    await swap(targets.shift_taps(dut_taps, -3), dut_kernel, {},
               "swap to taps 3 places early, guard on, kernel")
    await env.cycles(700)
    while env.cycle < env.first_adc_cycle + THROUGHPUT_CYCLES - 400:
        await env.cycles(300)
        await swap(targets.shift_taps(dut_taps, int(rng.integers(-3, 4))), dut_kernel,
                   {rm.LMS_CTRL: lms_ctrl(freeze=int(rng.integers(0, 2)), guard_en=1)},
                   "swap to shifted taps and the kernel with ψ")
    last_adc = env.first_adc_cycle + THROUGHPUT_CYCLES
    while env.cycle < last_adc + 80:
        await env.cycles(10)
    env.valid = 0
    await env.cycles(4)
    counters = {name: await env.read(address) for name, address in
                (("LOST_VALID_COUNT", rm.LOST_VALID_COUNT), ("DROP_COUNT", rm.DROP_COUNT),
                 ("SLIP_COUNT", rm.SLIP_COUNT), ("MODE_CHANGE_COUNT", rm.MODE_CHANGE_COUNT))}
    status = await env.read(rm.STATUS)
    seconds = env.finish()

    window = [(cycle, beat) for cycle, beat in env.tvalid
              if env.first_adc_cycle <= cycle < last_adc]
    first_beat = next(cycle for cycle, beat in window if beat)
    bubbles = [cycle for cycle, beat in window if cycle > first_beat and not beat]
    beats = sum(beat for _, beat in window)
    disc_beats = sorted(cycle for cycle, user in env.tuser.items() if user & bench.TUSER_DISC)
    latencies = []
    for label, tag_cycle in swaps:
        after = [cycle for cycle in disc_beats if cycle >= tag_cycle]
        latencies.append(after[0] - tag_cycle if after else None)
    measured = sorted(set(latency for latency in latencies if latency is not None))
    specified = out_model.top_latency(LANES, LOW_CSPR, volterra=True)
    latency_ok = measured == [specified] and None not in latencies
    if not LOW_CSPR:
        latency_ok = latency_ok and specified <= LATENCY_LIMIT
    throughput_ok = not bubbles and beats == last_adc - first_beat
    slips = len(env.flags["lms_slip"][1])
    env.log(f"{beats} beats in {THROUGHPUT_CYCLES} cycles, {len(bubbles)} bubbles after the first "
            f"beat; latencies {latencies} (specified {specified}); mode changes "
            f"{len(env.flags['mode_change'][1])}, guard slips {slips}; counters {counters}; "
            f"STATUS 0x{status:03x}; events "
            + "; ".join(f"{cycle} {label}" for cycle, label in sorted(events))
            + f"; {seconds:.1f} s wall")

    test = "volterra_throughput_latency"
    bench.record_result(test, "bubbles after fill", len(bubbles), 0, "cycles", throughput_ok)
    bench.record_result(test, "beats per cycle after fill", f"{beats}/{last_adc - first_beat}",
                        "1", "beats", throughput_ok)
    bench.record_result(test, "ADC-to-LLR latency", ",".join(map(str, measured)) or "none",
                        f"fixed, {specified}" + ("" if LOW_CSPR else f", <= {LATENCY_LIMIT}"),
                        "cycles", latency_ok)
    bench.record_result(test, "guard slips, mode changes",
                        f"{slips} {len(env.flags['mode_change'][1])}", "-", "-", True)
    bench.record_result(test, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert slips, "the guard made no slip"
    assert throughput_ok, f"{len(bubbles)} bubbles, {beats} beats"
    assert latency_ok, f"latencies {latencies}, specified {specified}"
    assert counters["LOST_VALID_COUNT"] == 1 and counters["DROP_COUNT"] == 0, counters
