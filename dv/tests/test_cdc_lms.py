import argparse
import os
import sys
import time

import cocotb
import numpy as np

# The 2-sps suite passes no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_cdc as cdc_tests  # noqa: E402
import test_convergence as convergence  # noqa: E402
import test_lowcspr as top  # noqa: E402
import test_targets as port_bench  # noqa: E402
from model import cdc_response, cdc_startup, firmware, targets  # noqa: E402
from model import regs as rm  # noqa: E402

LANES = top.LANES
LOW_CSPR = top.LOW_CSPR
CDC = int(os.environ.get("BQK_CDC", "0"))
SEED = top.SEED
SYMBOLS = LANES // 2
REACH_KM = cdc_startup.REACH_KM
TARGETS_ONLY = LANES <= 28  # 140-lane measurements, see the make target

# REQUIREMENTS
CONVERGENCE_SYMBOLS = 30_000
BOUND_DB = 1.0
STEP_K = 10

# RUNS
CSPR_DB = 6.0 if LOW_CSPR else 10.0
PLACEMENT = "taps"  # where the preload puts the fractional delay
SETTLE_CYCLES = 150
TRIAL_SYMBOLS = 16_000
READINGS = 4
RUN_SYMBOLS = 70_000
OPTIMUM_SYMBOLS = 105_000
STEADY_SYMBOLS = 70_000
HOLD_SYMBOLS = 280_000
WINDOW_SYMBOLS = 7_000
MSE_WINDOW = 10
SWAP_CYCLES = 150
# Phases on which the least-squares taps, swapped in after a run from the
# reset taps, did not hold in the model study (a false frequency lock of the
# phase tracker on the low-CSPR link)
HOLD_SEEDS = {0: 139, 1: 132}
# The test and the model run the same register sequence, but the bench
# timing of the two can place an apply a few cycles apart, so only their
# figures are compared.
MODEL_TOLERANCE_DB = 0.5

SWAP_CPR = 0x0F04  # KI_SHIFT 15 while the phase tracker takes the step of a swap
RESET_CPR = 0x0A04


def blocks(symbols, scale=1.0):
    return max(int(round(scale * symbols / SYMBOLS)), MSE_WINDOW + 1)


def lms_ctrl(freeze=0):
    return port_bench.lms_ctrl(step_k=STEP_K, freeze=freeze)


def hold_link_seed():
    return HOLD_SEEDS[LOW_CSPR]


# REGISTER SEQUENCES
# A sequence is a generator of requests, served alike by the simulator
# bench and the model bench, so that both see the same writes:
# ("load", bank, taps, p), ("load_cdc", bank, I, Q), ("apply", settings),
# ("cycles", count), ("read", address), ("inactive",), ("align", baseband)
# and ("run", settings, blocks, flag, later) which records ``blocks``
# phase tracker blocks from the first one flagged ("swap" or "apply") after
# the apply, with ``later`` an optional (cycles, settings) applied on the way.
# A run answers (z, block of the first DD mode from its first block).
def link_of(seed):
    build = "low_cspr" if LOW_CSPR else "2sps"
    link, codes, phase = cdc_startup.make_link(build, seed)
    word = convergence.stimulus.offset_word(link.offset_hz)
    return link, codes, phase, word


def least_squares(link, codes, word, plain, offset, gain):
    bins = cdc_tests.bank_values(*plain)
    fir = targets.hilbert_firs()["least-squares 63"]
    baseband = cdc_tests.float_baseband(codes, word, fir, bins)
    _, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000,
                                            delays=cdc_tests.FLOAT_DELAYS)
    return port_bench.float_taps_for_dut(taps, delay, gain, offset)


def baseband_of(codes, word, plain):
    fir = targets.hilbert_firs()["least-squares 63"]
    return cdc_tests.float_baseband(codes, word, fir, cdc_tests.bank_values(*plain))


def preload_sequence(link, codes, word, scale=1.0, result=None):
    """Steady state from the least-squares taps, then the preload search
    behind the bank with the LMS frozen and the swap of the best candidate
    at k = 10. Fills ``result``."""
    plain = cdc_response.bank(LANES, REACH_KM, fit=firmware.BANK_FIT)
    gain = firmware.preload_gain(CSPR_DB)
    candidates = firmware.compensated_candidates(LANES, REACH_KM, gain, PLACEMENT)
    yield ("load_cdc", 1, *plain)
    yield ("apply", {**convergence.start_settings(word, codes), rm.CDC_CTRL: 1})
    yield ("cycles", SETTLE_CYCLES)
    cdc_bank = 1

    # steady state from the least-squares taps, loaded with the LMS frozen
    offset, fit_gain = yield ("align", baseband_of(codes, word, plain))
    taps, p = least_squares(link, codes, word, plain, offset, fit_gain)
    bank = yield ("inactive",)
    yield ("load", bank, taps, p)
    yield ("apply", {rm.FFE_CTRL: bank, rm.CARRIER_CTRL: 0x60})
    yield ("cycles", SETTLE_CYCLES)
    optimum_z, _ = yield ("run", {rm.LMS_CTRL: lms_ctrl(), rm.MSE_CTRL: 6},
                          blocks(OPTIMUM_SYMBOLS, scale), "apply", None)
    yield ("apply", {rm.LMS_CTRL: lms_ctrl(freeze=1), rm.MSE_CTRL: 4})

    # candidates with the LMS frozen, ranked by the running K
    readings = []
    for label, coefficients, candidate_taps, candidate_p in candidates:
        bank = yield ("inactive",)
        yield ("load", bank, candidate_taps, candidate_p)
        settings = {rm.FFE_CTRL: bank}
        if PLACEMENT == "bank":
            cdc_bank ^= 1
            yield ("load_cdc", cdc_bank, *coefficients)
            settings[rm.CDC_CTRL] = cdc_bank
        yield ("apply", settings)
        yield ("cycles", blocks(TRIAL_SYMBOLS, scale))
        values = []
        for _ in range(READINGS):
            reading = []
            for address in (rm.LMS_Z2, rm.LMS_Z4, rm.MSE):
                reading.append((yield ("read", address)))
            values.append(reading)
            yield ("cycles", 10)
        readings.append(convergence.reading(values))
    best = firmware.rank_candidates(readings)[0]
    label, coefficients, candidate_taps, candidate_p = candidates[best]

    # the run from the best candidate
    bank = yield ("inactive",)
    yield ("load", bank, candidate_taps, candidate_p)
    settings = {**convergence.SWAP_SETTINGS, rm.FFE_CTRL: bank, rm.CPR_CTRL: SWAP_CPR}
    if PLACEMENT == "bank":
        cdc_bank ^= 1
        yield ("load_cdc", cdc_bank, *coefficients)
        settings[rm.CDC_CTRL] = cdc_bank
    z, dd_block = yield ("run", settings, blocks(RUN_SYMBOLS, scale), "swap",
                         (SWAP_CYCLES, {rm.CPR_CTRL: RESET_CPR}))
    result.update({"z": z, "dd_block": dd_block, "optimum_z": optimum_z, "label": label,
                   "k": [firmware.k_reading(z2, z4) for z2, z4, _ in readings]})


def hold_sequence(link, codes, word, frozen, scale=1.0, result=None):
    """The least-squares taps swapped in with the LMS frozen while the loops
    settle, then the LMS at k = 10 (or still frozen, for the reference) for
    the hold. Fills ``result``."""
    plain = cdc_response.bank(LANES, REACH_KM, fit=firmware.BANK_FIT)
    yield ("load_cdc", 1, *plain)
    yield ("apply", {**convergence.start_settings(word, codes), rm.CDC_CTRL: 1})
    yield ("cycles", SETTLE_CYCLES)
    offset, fit_gain = yield ("align", baseband_of(codes, word, plain))
    taps, p = least_squares(link, codes, word, plain, offset, fit_gain)
    bank = yield ("inactive",)
    yield ("load", bank, taps, p)
    yield ("apply", {rm.FFE_CTRL: bank, rm.CARRIER_CTRL: 0x60})
    yield ("cycles", SETTLE_CYCLES + SWAP_CYCLES)
    z, dd_block = yield ("run", {rm.LMS_CTRL: lms_ctrl(freeze=frozen), rm.MSE_CTRL: 6},
                         blocks(HOLD_SYMBOLS, scale), "apply", None)
    result.update({"z": z, "dd_block": dd_block})


# MODEL BENCH
class ModelDriver(convergence.ModelBench):
    """The bit-exact model of the compensated top behind the register port."""

    def __init__(self, codes):
        super().__init__(LANES, LOW_CSPR, codes)
        self.model = cdc_tests.CdcTopModel(LANES, LOW_CSPR)
        self.marks = None  # (cycle, swap, apply, z, DD mode) of every tracker block

    def tick(self, rst_n=1, apb=None):
        regs_out = super().tick(rst_n, apb)
        cpr = self.model.equalizer.current.cpr
        if self.marks is not None and cpr.valid:
            self.marks.append((self.cycle, cpr.swap, cpr.apply,
                               (cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE,
                               self.model.equalizer.current.lms.dd_mode))
        return regs_out

    def load_cdc(self, bank, coef_i, coef_q):
        self.wait_not_busy()
        self.transfer(True, rm.CDC_INDEX, bank << 8)
        for data in cdc_response.words(coef_i, coef_q):
            self.transfer(True, rm.CDC_DATA, data)

    def run(self, settings, count, flag, later):
        self.marks = []
        self.apply(settings)
        if later:
            self.cycles(later[0])
            self.apply(later[1])
        column = 1 if flag == "swap" else 2
        first, seen = None, 0
        while first is None or len(self.marks) - first < count:
            while first is None and seen < len(self.marks):
                if self.marks[seen][column]:
                    first = seen
                seen += 1
            if first is None or len(self.marks) - first < count:
                self.tick()
        kept = self.marks[first:first + count]
        self.marks = None
        entries = [index for index, mark in enumerate(kept) if mark[4]]
        return np.array([mark[3] for mark in kept]), entries[0] if entries else None

    def serve(self, sequence):
        answer = None
        while True:
            try:
                request = sequence.send(answer)
            except StopIteration:
                return
            kind, *fields = request
            answer = None
            if kind == "load":
                self.load_bank(*fields)
            elif kind == "load_cdc":
                self.load_cdc(*fields)
            elif kind == "apply":
                self.apply(*fields)
            elif kind == "cycles":
                self.cycles(*fields)
            elif kind == "read":
                answer = self.transfer(False, *fields)
            elif kind == "inactive":
                answer = self.inactive_bank()
            elif kind == "align":
                answer = self.alignment(*fields)
            elif kind == "run":
                answer = self.run(*fields)


def model_bench(codes):
    bench = ModelDriver(codes)
    for _ in range(5):
        bench.tick(rst_n=0)
    bench.valid = 1
    return bench


# SIMULATOR BENCH
async def serve(env, sequence):
    dut = env.dut
    env.flag("cpr_apply", dut.u_cpr.o_apply)
    env.flag("cpr_swap", dut.u_cpr.o_swap)
    env.flag("dd_mode", dut.u_lms.o_dd_mode)
    answer = None
    while True:
        try:
            request = sequence.send(answer)
        except StopIteration:
            return
        kind, *fields = request
        answer = None
        if kind == "load":
            await env.load_bank(*fields)
        elif kind == "load_cdc":
            await cdc_tests.port_load_cdc(env, *fields)
        elif kind == "apply":
            await env.apply(*fields)
        elif kind == "cycles":
            await env.cycles(*fields)
        elif kind == "read":
            answer = await env.read(*fields)
        elif kind == "inactive":
            answer = int(not await env.read(rm.STATUS) & rm.STATUS_ACTIVE_BANK)
        elif kind == "align":
            offset, gain, _ = await cdc_tests.compensator_alignment(env, *fields)
            answer = (offset, gain)
        elif kind == "run":
            settings, count, flag, later = fields
            env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
            env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
            start = await env.apply(settings)
            if later:
                await env.cycles(later[0])
                await env.apply(later[1])
            await env.cycles(count + 120)  # the tag takes up to 78 cycles to the phase tracker
            cycles, z = port_bench.cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
            flagged = [cycle for cycle in env.flags[f"cpr_{flag}"][1] if cycle >= start]
            assert flagged, f"no phase tracker block flagged ({flag}) after the apply"
            keep = cycles >= flagged[0]
            cycles, z = cycles[keep][:count], z[keep][:count]
            assert cycles.size == count, f"only {cycles.size} blocks recorded"
            assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
            entries = [cycle for cycle in env.flags["dd_mode"][1] if cycle > cycles[0]]
            answer = (z, int(entries[0] - 1 - cycles[0]) if entries else None)


# FIGURES
def convergence_result(result, symbols):
    mse = cdc_startup.chunk_mse(result["z"], symbols)
    optimum_mse = cdc_startup.chunk_mse(result["optimum_z"], symbols)
    optimum = float(np.mean(optimum_mse[-blocks(STEADY_SYMBOLS):]))
    figures = cdc_startup.convergence_figures(mse, optimum, SYMBOLS)
    figures["dd_block"] = result["dd_block"]
    return figures


def hold_result(adapting, frozen, symbols, scale=1.0):
    """Worst window of the adapting run against the frozen taps on the same
    symbols. A run without a whole window fails."""
    width = blocks(WINDOW_SYMBOLS, scale)
    mse = cdc_startup.chunk_mse(adapting["z"], symbols, width)
    frozen_mse = cdc_startup.chunk_mse(frozen["z"], symbols, width)
    windows = [targets.db(np.mean(mse[first:first + width]) / np.mean(frozen_mse[first:first + width]))
               for first in range(0, min(mse.size, frozen_mse.size) - width + 1, width)]
    worst = float(max(windows)) if windows else float("inf")
    return {"frozen_db": targets.db(np.mean(frozen_mse)), "adapting_db": targets.db(np.mean(mse)),
            "worst_db": worst, "end_db": targets.db(np.mean(mse[-width:])),
            "passed": bool(windows) and worst <= BOUND_DB}


def record(name, quantity, measured, requirement="-", unit="-", passed=True):
    port_bench.record_result(name, quantity, measured, requirement, unit, passed)


# TESTS
@cocotb.test(skip=TARGETS_ONLY)
async def test_preload_convergence_80km(dut):
    """80 km link of the build (16-QAM, CSPR 10 dB or 6 dB, 20 dB SNR, a
    random sampling phase), H for 80 km fitted to the signal band: the
    firmware helper's candidates tried with the LMS frozen and ranked by the
    running K, the best swapped in with the LMS at 2^-10. The output MSE over
    the blocks just before symbol 30,000 must lie within 1 dB of the steady
    state that the LMS holds from the least-squares taps, and the figures
    must agree with the bit-exact model on the same register sequence."""
    assert CDC == 1, f"the compensator tests need a CDC = 1 build, the suite passes CDC = {CDC}"
    link, codes, phase, word = link_of(SEED)
    env = port_bench.TopEnv(dut, "preload convergence behind the 80 km bank")
    await env.start(targets.pack_blocks(codes, LANES))
    result = {}
    await serve(env, preload_sequence(link, codes, word, result=result))
    seconds = env.finish()
    figures = convergence_result(result, link.symbols)

    started = time.monotonic()
    expected = {}
    model_bench(codes).serve(preload_sequence(link, codes, word, result=expected))
    model = convergence_result(expected, link.symbols)
    model_seconds = time.monotonic() - started

    build = "low-CSPR" if LOW_CSPR else "2-sps"
    env.log(f"{build} with CDC, 80 km, sampling phase {phase:.3f}, preload {result['label']} (K "
            + " ".join(f"{k:.3f}" for k in result["k"])
            + f"): start {figures['start_db']:.2f} dB, DD from block {figures['dd_block']}, at "
            f"{CONVERGENCE_SYMBOLS} symbols {figures['target_db']:.2f} dB ({figures['above_db']:+.2f} dB "
            f"against {figures['optimum_db']:.2f} dB), within 1 dB after {figures['first_symbols']} "
            f"symbols; model {model['target_db']:.2f} dB ({model['above_db']:+.2f} dB), preload "
            f"{expected['label']}; {seconds:.1f} s, model {model_seconds:.1f} s")
    agree = (expected["label"] == result["label"]
             and abs(model["above_db"] - figures["above_db"]) <= MODEL_TOLERANCE_DB)
    name = "cdc_lms_preload"
    record(name, "link", f"{build} with CDC, 16-QAM {REACH_KM:.0f} km CSPR {CSPR_DB:.0f} dB SNR 20 dB "
           f"sampling phase {phase:.3f}, bank fitted to the signal band, delay in the {PLACEMENT}")
    record(name, "preload chosen by the running K, test and model",
           f"{result['label']}; {expected['label']}")
    record(name, "output MSE at the swap", f"{figures['start_db']:.2f}", "-", "dB")
    record(name, "block of the DD entry after the swap", figures["dd_block"], "-", "blocks")
    record(name, "steady-state output MSE from the least-squares taps",
           f"{figures['optimum_db']:.2f}", "-", "dB")
    record(name, f"output MSE just before {CONVERGENCE_SYMBOLS} symbols",
           f"{figures['target_db']:.2f}", "-", "dB")
    record(name, f"MSE against that steady state at {CONVERGENCE_SYMBOLS} symbols",
           f"{figures['above_db']:+.2f}", f"<= {BOUND_DB}", "dB", figures["passed"])
    record(name, "symbols to within 1 dB", figures["first_symbols"], f"<= {CONVERGENCE_SYMBOLS}",
           "symbols", figures["passed"])
    record(name, "the same figure in the bit-exact model", f"{model['above_db']:+.2f}",
           f"within {MODEL_TOLERANCE_DB} of the test", "dB", agree)
    record(name, "wall time, simulator and model", f"{seconds:.1f} {model_seconds:.1f}", "-", "s")
    assert agree, (f"test and model differ: preload {result['label']} and {expected['label']}, "
                   f"{figures['above_db']:+.2f} and {model['above_db']:+.2f} dB")
    assert figures["passed"], (f"MSE {figures['above_db']:+.2f} dB against the steady state from "
                               f"the least-squares taps at {CONVERGENCE_SYMBOLS} symbols")


@cocotb.test(skip=TARGETS_ONLY)
async def test_least_squares_hold_80km(dut):
    """The least-squares taps behind the bank for 80 km, swapped in with the
    LMS frozen while the loops settle, then the LMS at 2^-10: over 4,000
    blocks every window of 100 blocks must lie within 1 dB of the same taps
    frozen on the same symbols, which the bit-exact model gives, and the
    test's figures must agree with the model's run of the same sequence."""
    assert CDC == 1, f"the compensator tests need a CDC = 1 build, the suite passes CDC = {CDC}"
    link, codes, phase, word = link_of(hold_link_seed())
    env = port_bench.TopEnv(dut, "least-squares taps held behind the 80 km bank")
    await env.start(targets.pack_blocks(codes, LANES))
    result = {}
    await serve(env, hold_sequence(link, codes, word, frozen=0, result=result))
    seconds = env.finish()

    started = time.monotonic()
    expected, frozen = {}, {}
    model_bench(codes).serve(hold_sequence(link, codes, word, frozen=0, result=expected))
    model_bench(codes).serve(hold_sequence(link, codes, word, frozen=1, result=frozen))
    model_seconds = time.monotonic() - started
    figures = hold_result(result, frozen, link.symbols)
    model = hold_result(expected, frozen, link.symbols)

    build = "low-CSPR" if LOW_CSPR else "2-sps"
    env.log(f"{build} with CDC, 80 km, sampling phase {phase:.3f}: DD from block {result['dd_block']}; "
            f"least-squares taps frozen {figures['frozen_db']:.2f} dB, adapting "
            f"{figures['adapting_db']:.2f} dB, worst window {figures['worst_db']:+.2f} dB, last window "
            f"{figures['end_db']:.2f} dB; model worst window {model['worst_db']:+.2f} dB; {seconds:.1f} s, "
            f"model {model_seconds:.1f} s")
    agree = abs(model["worst_db"] - figures["worst_db"]) <= MODEL_TOLERANCE_DB
    name = "cdc_lms_hold"
    record(name, "link", f"{build} with CDC, 16-QAM {REACH_KM:.0f} km CSPR {CSPR_DB:.0f} dB SNR 20 dB "
           f"sampling phase {phase:.3f}, bank fitted to the signal band")
    record(name, "block of the DD entry, test and model",
           f"{result['dd_block']} {expected['dd_block']}", "-", "blocks")
    record(name, "output MSE of the frozen least-squares taps (model)", f"{figures['frozen_db']:.2f}",
           "-", "dB")
    record(name, "output MSE adapting, test", f"{figures['adapting_db']:.2f}", "-", "dB")
    record(name, f"worst window of {blocks(WINDOW_SYMBOLS)} blocks against the frozen taps",
           f"{figures['worst_db']:+.2f}", f"<= {BOUND_DB}", "dB", figures["passed"])
    record(name, "the same figure in the bit-exact model", f"{model['worst_db']:+.2f}",
           f"within {MODEL_TOLERANCE_DB} of the test", "dB", agree)
    record(name, "wall time, simulator and model", f"{seconds:.1f} {model_seconds:.1f}", "-", "s")
    assert agree, f"test and model differ: {figures['worst_db']:+.2f} and {model['worst_db']:+.2f} dB"
    assert figures["passed"], f"a window lies {figures['worst_db']:+.2f} dB above the frozen taps"


# MODEL ALONE
def main():
    parser = argparse.ArgumentParser(description="the sequences of these tests on the model alone")
    parser.add_argument("--case", choices=("preload", "hold"), default="preload")
    parser.add_argument("--scale", type=float, default=1.0, help="run lengths against the test's")
    options = parser.parse_args()
    started = time.monotonic()
    seed = SEED if options.case == "preload" else hold_link_seed()
    link, codes, phase, word = link_of(seed)
    if options.case == "preload":
        result = {}
        model_bench(codes).serve(preload_sequence(link, codes, word, options.scale, result))
        figures = convergence_result(result, link.symbols)
        text = (f"preload {result['label']}, start {figures['start_db']:.2f} dB, DD from block "
                f"{figures['dd_block']}, {figures['above_db']:+.2f} dB against "
                f"{figures['optimum_db']:.2f} dB")
        passed = figures["passed"]
    else:
        adapting, frozen = {}, {}
        model_bench(codes).serve(hold_sequence(link, codes, word, 0, options.scale, adapting))
        model_bench(codes).serve(hold_sequence(link, codes, word, 1, options.scale, frozen))
        figures = hold_result(adapting, frozen, link.symbols, options.scale)
        text = (f"DD from block {adapting['dd_block']}, frozen {figures['frozen_db']:.2f} dB, "
                f"worst window {figures['worst_db']:+.2f} dB")
        passed = figures["passed"]
    print(f"model, {LANES} lanes, low-CSPR {LOW_CSPR}, seed {seed}, phase {phase:.3f}, scale "
          f"{options.scale}: {text}; {'pass' if passed else 'FAIL'}; {time.monotonic() - started:.0f} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
