import argparse
import copy
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import cdc, cdc_response, firmware  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import float_rx, recon, stimulus, targets  # noqa: E402

LANES = 140
SYMBOLS = LANES // 2
CDC_N = cdc.cdc_n(LANES)
CDC_DELAY = cdc.cdc_delay(LANES)
REACH_KM = stimulus.LONG_REACH_KM

# LINKS AND RUNS
# The links of the target tests: seed 123 (2-sps) and 124 (low-CSPR) are the
# reference links of the compensator's target suites, and the others give
# more sampling phases.
LINK_BLOCKS = 7800
SETTLE_BLOCKS = 150  # frozen blocks at the start settings
TRIAL_BLOCKS = 229  # 16,000 symbols from a trial swap to its readings
READINGS = 4
RUN_BLOCKS = 1000
OPTIMUM_BLOCKS = 1500
STEADY_BLOCKS = 1000
RESET_BLOCKS = 3000
HOLD_BLOCKS = 4000
HOLD_WINDOW = 100
SWAP_RUN_BLOCKS = 1500
PRELOAD_BLOCKS = SETTLE_BLOCKS + 8 * (TRIAL_BLOCKS + 10 * READINGS) + RUN_BLOCKS + 200
DD_HELD_BLOCKS = 1000  # the reset start must be in DD mode over the last of these
MSE_WINDOW = 10
CONVERGENCE_SYMBOLS = 30_000
BOUND_DB = 1.0
STEP_K = 10
FLOAT_DELAYS = range(8, 34)
RECON_SETTLE = 200  # reconstruction blocks dropped before the cache
CPR_RESET = (4, 10)  # KP_SHIFT, KI_SHIFT
# After a tap swap the phase tracker's integrator is slowed for SWAP_BLOCKS,
# because the phase step of the new taps can pull the loop into a false
# frequency lock that the DD LMS then sustains by rotating the taps. A swap in
# DD mode also freezes the LMS for that time, so that the tracker alone
# takes the phase step.
SWAP_KI_SHIFT = 15
SWAP_BLOCKS = 150
BUILDS = {
    "2sps": {"low_cspr": False, "cspr_db": 10.0, "seeds": (123, 139, 117, 128, 141)},
    "low_cspr": {"low_cspr": True, "cspr_db": 6.0, "seeds": (124, 103, 116, 132, 140)},
}


def make_link(build, seed, link_blocks=LINK_BLOCKS):
    """The link of the target test for ``seed``: random sampling phase of up
    to two samples drawn first, as the test draws it."""
    rng = np.random.default_rng(seed + 13)
    phase = float(rng.uniform(0.0, 2.0))
    config = stimulus.LinkConfig(order=16, cspr_db=BUILDS[build]["cspr_db"], snr_db=20.0,
                                 rolloff=0.1, length_km=REACH_KM)
    link = stimulus.make_link(rng, link_blocks * SYMBOLS, config)
    delayed = targets.fractional_delay(link.intensity, phase)
    codes = stimulus.quantize(delayed, config.adc_scale, config.dark_level)
    return link, codes, phase


def compensated_inputs(codes, low_cspr, blocks, gain_set, nco_freq, coef_i, coef_q, offset=0):
    """FFE input blocks of the reconstruction and compensator models, bank
    for 80 km in use, at the settings of the target test, from ``offset``
    blocks into the link."""
    model = recon.Recon(LANES, low_cspr=low_cspr)
    unit = cdc.Cdc(LANES, cdc.latency(LANES))
    front = "decim" if low_cspr else "nco"
    pending = recon.ReconConfig()
    pending.agc.override = 1
    pending.agc.loop_shift = 8
    pending.agc.gain_set = gain_set
    pending.carrier.loop_shift = 3
    pending.nco.freq = nco_freq
    model.step(recon.Cycle(rst_n=0, pending=pending))

    # A reset restores the unit banks, so the bank is written after it
    unit.step(recon.Port(), 0, 0, 0)
    for index in range(CDC_N):
        unit.write(1, index, int(coef_i[index]), int(coef_q[index]))
    code_blocks = stimulus.blocks(codes, LANES)
    words_i, words_q = [], []
    cycle = 0
    while len(words_i) < blocks:
        apply = 0
        if cycle == 1:
            apply = 1
        elif cycle == RECON_SETTLE // 2:
            pending = pending.copy()
            pending.carrier.loop_shift = 6
            apply = 1
        codes_in = code_blocks[(cycle + offset) % len(code_blocks)]
        out = model.step(recon.Cycle(adc_valid=1, adc_data=codes_in, apply=apply,
                                     pending=pending))[front]
        port = unit.step(out, 1, 0, 1)
        cycle += 1
        if port.valid and cycle > RECON_SETTLE:
            words_i.append(np.asarray(port.data[0], dtype=np.int64))
            words_q.append(np.asarray(port.data[1], dtype=np.int64))
    return np.array(words_i), np.array(words_q)


def float_baseband(codes, word, low_cspr, bins):
    """Float receiver of the build behind the ideal overlap-save compensator,
    moved back by CDC_DELAY as in the target test."""
    fir = targets.hilbert_firs()["least-squares 63"]
    intensity = targets.float_intensity(codes)
    compensator = float_rx.Compensator(bins, LANES, CDC_DELAY)
    if low_cspr:
        interpolator, decimator = targets.upsampler_filters()
        received = float_rx.receive_upsampled(intensity, word, interpolator, decimator,
                                              floor=targets.LOG_FLOOR_RESET, fir=fir,
                                              compensator=compensator)
    else:
        received = float_rx.receive(intensity, word, floor=1e-6, fir=fir, compensator=compensator)
    return np.roll(received["baseband"], -CDC_DELAY)


class Link:
    """One link with the FFE input streams behind each bank that a run
    uses, all from the same ADC codes and settings, block for block."""

    def __init__(self, build, seed, blocks):
        self.build = build
        self.low_cspr = BUILDS[build]["low_cspr"]
        self.link, self.codes, self.phase = make_link(build, seed)
        self.word = stimulus.offset_word(self.link.offset_hz)
        self.gain_set = int(round(256 * 256 / np.mean(self.codes)))
        self.blocks = blocks
        self.streams = {}
        self.symbols = self.link.symbols
        self.gain = firmware.preload_gain(BUILDS[build]["cspr_db"])
        self.steady = None  # MSE held from the least-squares taps

    def stream(self, key, coefficients, blocks=None):
        if key not in self.streams:
            self.streams[key] = compensated_inputs(self.codes, self.low_cspr, blocks or self.blocks,
                                                   self.gain_set, (-self.word) % (1 << 32),
                                                   *coefficients)
        return self.streams[key]

    def least_squares(self, coefficients):
        """Least-squares float taps behind a bank, as FFE taps and p, and the
        float SNR."""
        x_i, x_q = self.stream("plain", coefficients)
        bins = (coefficients[0] + 1j * coefficients[1]) / cdc.COEF_ONE
        baseband = float_baseband(self.codes, self.word, self.low_cspr, bins)
        snr, delay, taps = targets.best_float_ffe(baseband, self.symbols, 100, 30_000,
                                                  delays=FLOAT_DELAYS)
        stream = (x_i[:40] + 1j * x_q[:40]).ravel() / targets.FIELD_SCALE
        lag, gain = targets.find_lag(stream, baseband)
        return np.sqrt(10.0) * taps / gain, (delay - lag) % 2, snr


# EQUALIZER RUN
class Run:
    """The bit-exact equalizer model on a link, driven as firmware drives
    the top: taps written to the inactive bank, settings applied with the
    swap, FFE input taken from the stream of the bank in use."""

    def __init__(self, link, stream):
        self.link = link
        self.model = eq.Equalizer(LANES)
        self.pending = eq.EqConfig()
        self.pending.lms.freeze = 1
        self.pending.mse.avg_shift = 4
        self.stream = stream
        self.block = 0
        self.restore = None  # (block, FREEZE) at which the swap's settings end
        self.records = []
        self.apply_next = True

    def load(self, taps, p):
        bank = 1 - self.model.bank.active
        for index, word in enumerate(targets.tap_words(taps)):
            self.model.bank.step(1, 0, 0, 0, None, eq.TapWrite(bank, index, word), 0)
        self.model.bank.step(1, 0, 0, 0, None, eq.TapWrite(bank, eq.TAP_INDEX_P, int(p)), 0)
        return bank

    def apply(self, fields=None, bank=None, stream=None, slow_integrator=False):
        config = self.pending.copy()
        for name, value in (fields or {}).items():
            if name in ("kp_shift", "ki_shift"):
                setattr(config.cpr, name, value)
            elif name == "avg_shift":
                config.mse.avg_shift = value
            else:
                setattr(config.lms, name, value)
        if bank is not None:
            config.ffe.bank_sel = bank
        if slow_integrator:
            config.cpr.ki_shift = SWAP_KI_SHIFT
            self.restore = (self.block + SWAP_BLOCKS, config.lms.freeze)
            if slow_integrator == "frozen":
                config.lms.freeze = 1
        self.pending = config
        if stream is not None:
            self.stream = stream
        self.apply_next = True

    def step(self, count=1):
        x_i, x_q = self.stream
        for _ in range(count):
            if self.restore is not None and self.restore[0] == self.block:
                self.pending = self.pending.copy()
                self.pending.cpr.ki_shift = CPR_RESET[1]
                self.pending.lms.freeze = self.restore[1]
                self.apply_next = True
                self.restore = None
            out = self.model.step(eq.EqCycle(x_valid=1, x_i=x_i[self.block], x_q=x_q[self.block],
                                             pending=self.pending, x_apply=int(self.apply_next)))
            self.apply_next = False
            self.block += 1
            cpr = out.cpr
            if cpr.valid:
                self.records.append((cpr.block, cpr.apply,
                                     (cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE, out.lms.dd_mode))
            self.out = out
        return self.out

    def reading(self):
        values = []
        for _ in range(READINGS):
            out = self.step(10)
            values.append((out.lms.z2_mean, out.lms.z4_mean, out.mse.mse))
        return tuple(int(round(value)) for value in np.mean(np.array(values, dtype=float), axis=0))

    def record(self, first_block, blocks):
        """z and DD mode of ``blocks`` tracker blocks from FFE input block
        ``first_block`` on, stepping as far as needed."""
        while not any(entry[0] is not None and entry[0] >= first_block + blocks - 1
                      for entry in self.records[-1:]):
            self.step()
        kept = [entry for entry in self.records if entry[0] is not None
                and first_block <= entry[0] < first_block + blocks]
        return np.array([entry[2] for entry in kept]), np.array([entry[3] for entry in kept])


def chunk_mse(z, symbols, chunk=HOLD_WINDOW):
    """Output MSE per block against the sent symbols, with the symbol lag
    found on each chunk, so a slip or a wrap of the link costs nothing."""
    tiled = np.sqrt(10.0) * np.tile(symbols, 3)
    result = []
    for first in range(0, z.shape[0], chunk):
        part = z[first:first + chunk]
        soft = part.ravel()
        lag, _ = targets.find_lag(soft[:6000], tiled[:2 * symbols.size])
        result.append(targets.data_mse(part, tiled[lag:lag + soft.size].reshape(part.shape)))
    return np.concatenate(result)


def convergence_figures(mse, optimum, symbols=SYMBOLS):
    """Figures of a run of ``symbols`` per block; a run shorter than the
    30,000 symbols is judged at its end and never passes."""
    smooth = np.convolve(mse, np.ones(MSE_WINDOW) / MSE_WINDOW, mode="valid")  # i ends at i + 9
    limit = optimum * 10 ** (BOUND_DB / 10)
    last = CONVERGENCE_SYMBOLS // symbols - MSE_WINDOW
    complete = last < smooth.size
    at_target = smooth[min(last, smooth.size - 1)]
    reached = np.nonzero(smooth <= limit)[0]
    return {"start_db": targets.db(np.mean(mse[:MSE_WINDOW])), "target_db": targets.db(at_target),
            "above_db": targets.db(at_target / optimum), "optimum_db": targets.db(optimum),
            "first_symbols": (int(reached[0]) + MSE_WINDOW) * symbols if reached.size else None,
            "passed": bool(complete and at_target <= limit)}


# CASES
def preload_case(link, plain, ls_taps, ls_p, placement):
    """Firmware's preload search behind the bank, the swap at k = 10, then
    the least-squares taps swapped in for the steady state."""
    candidates = firmware.compensated_candidates(LANES, REACH_KM, link.gain, placement)
    run = Run(link, link.stream("plain", plain))
    run.apply()
    run.step(SETTLE_BLOCKS)
    readings = []
    for label, coefficients, taps, p in candidates:
        key = "plain" if placement == "taps" else label[label.index("delay"):]
        run.apply(bank=run.load(taps, p), stream=link.stream(key, coefficients, PRELOAD_BLOCKS))
        run.step(TRIAL_BLOCKS)
        readings.append(run.reading())
    best = firmware.rank_candidates(readings)[0]
    label, coefficients, taps, p = candidates[best]
    key = "plain" if placement == "taps" else label[label.index("delay"):]
    start = run.block
    run.apply({"freeze": 0, "step_k": STEP_K, "avg_shift": 6}, bank=run.load(taps, p),
              stream=link.stream(key, coefficients, PRELOAD_BLOCKS), slow_integrator=True)
    z, modes = run.record(start, RUN_BLOCKS)
    start = run.block
    run.apply(bank=run.load(ls_taps, ls_p), stream=link.stream("plain", plain),
              slow_integrator="frozen")
    swapped_z, _ = run.record(start, OPTIMUM_BLOCKS)
    swapped = float(np.mean(chunk_mse(swapped_z, link.symbols)[-STEADY_BLOCKS:]))
    optimum = steady_state(link, plain, ls_taps, ls_p)
    result = convergence_figures(chunk_mse(z, link.symbols, MSE_WINDOW * 10), optimum)
    entered = np.nonzero(modes)[0]
    result.update({"label": label, "dd_at": int(entered[0]) if entered.size else None,
                   "k": [firmware.k_reading(z2, z4) for z2, z4, _ in readings],
                   "swapped_db": targets.db(swapped)})
    return result


def steady_state(link, plain, ls_taps, ls_p):
    """Mean output MSE over the last STEADY_BLOCKS of OPTIMUM_BLOCKS at k =
    10 from the least-squares taps, loaded before the first block and frozen
    while the loops settle."""
    if link.steady is None:
        run = Run(link, link.stream("plain", plain))
        run.apply(bank=run.load(ls_taps, ls_p))
        run.step(SETTLE_BLOCKS)
        start = run.block
        run.apply({"freeze": 0, "step_k": STEP_K, "avg_shift": 6})
        z, _ = run.record(start, OPTIMUM_BLOCKS)
        link.steady = float(np.mean(chunk_mse(z, link.symbols)[-STEADY_BLOCKS:]))
    return link.steady


def frozen_mse(link, plain, ls_taps, ls_p, first, count):
    """Output MSE per block of the least-squares taps frozen from the first
    block on, over blocks first..first+count-1."""
    run = Run(link, link.stream("plain", plain))
    run.apply(bank=run.load(ls_taps, ls_p))
    z, _ = run.record(first, count)
    return chunk_mse(z, link.symbols)


def windows_db(mse, reference):
    return np.array([targets.db(np.mean(mse[first:first + HOLD_WINDOW])
                                / np.mean(reference[first:first + HOLD_WINDOW]))
                     for first in range(0, mse.size - HOLD_WINDOW + 1, HOLD_WINDOW)])


def hold_case(link, plain, ls_taps, ls_p):
    """The least-squares taps loaded before the first block and frozen while
    the loops settle, then HOLD_BLOCKS at k = 10, against the same taps
    frozen on the same blocks."""
    run = Run(link, link.stream("plain", plain))
    run.apply(bank=run.load(ls_taps, ls_p))
    run.step(SETTLE_BLOCKS + SWAP_BLOCKS)
    start = run.block
    run.apply({"freeze": 0, "step_k": STEP_K, "avg_shift": 6})
    z, modes = run.record(start, HOLD_BLOCKS)
    mse = chunk_mse(z, link.symbols)
    reference = frozen_mse(link, plain, ls_taps, ls_p, start, HOLD_BLOCKS)
    windows = windows_db(mse, reference)
    statistics = run.model.statistics
    return {"frozen_db": targets.db(np.mean(reference)), "end_db": targets.db(np.mean(mse[-HOLD_WINDOW:])),
            "worst_db": float(windows.max()), "dd_share": float(np.mean(modes)),
            "changes": int(np.sum(np.abs(np.diff(modes)))),
            "saturations": statistics["saturations"], "shifts": statistics["shifts"],
            "passed": bool(windows.max() <= BOUND_DB)}


def reset_case(link, plain, ls_taps, ls_p):
    """From the reset taps at k = 10 for RESET_BLOCKS, then the least-squares
    taps swapped in with the LMS running as the earlier target test did,
    and with FREEZE and KI_SHIFT 15 for SWAP_BLOCKS. The swaps are counted
    after SWAP_BLOCKS, against the same taps frozen on the same blocks."""
    run = Run(link, link.stream("plain", plain))
    run.apply()
    run.step(SETTLE_BLOCKS)
    start = run.block
    run.apply({"freeze": 0, "step_k": STEP_K, "avg_shift": 6})
    _, modes = run.record(start, RESET_BLOCKS)
    entered = np.nonzero(modes)[0]
    reset = {"dd_at": int(entered[0]) if entered.size else None,
             "changes": int(np.sum(np.abs(np.diff(modes)))),
             "held": bool(np.all(modes[-DD_HELD_BLOCKS:])),
             "dd_share": float(np.mean(modes[-DD_HELD_BLOCKS:])),
             "integrator": run.model.cpr_int}
    swaps = {}
    start = run.block
    reference = frozen_mse(link, plain, ls_taps, ls_p, start + SWAP_BLOCKS, SWAP_RUN_BLOCKS)
    for variant in ("running", "frozen"):
        branch = copy.deepcopy(run)
        branch.apply(bank=branch.load(ls_taps, ls_p),
                     slow_integrator="frozen" if variant == "frozen" else False)
        z, _ = branch.record(start, SWAP_BLOCKS + SWAP_RUN_BLOCKS)
        mse = chunk_mse(z[SWAP_BLOCKS:], link.symbols)
        swaps[variant] = {"mean_db": targets.db(np.mean(mse)),
                          "worst_db": float(windows_db(mse, reference).max()),
                          "integrator": branch.model.cpr_int}
    return reset, swaps, targets.db(np.mean(reference))


def main():
    parser = argparse.ArgumentParser(
        description="LMS behind the 80 km bank: preload convergence, hold of the least-squares "
                    "taps and start from the reset taps")
    parser.add_argument("--build", default="build/cdc-startup")
    parser.add_argument("--links", default=",".join(BUILDS))
    parser.add_argument("--seeds", default="", help="seeds to run instead of those of each build")
    parser.add_argument("--placements", default=",".join(firmware.PLACEMENTS))
    parser.add_argument("--fit", default=firmware.BANK_FIT, choices=("band", "span"))
    args = parser.parse_args()

    # The demapper output is not used here, so it is skipped for speed
    eq.demap_block = lambda *_: (0, None)

    os.makedirs(args.build, exist_ok=True)
    report = open(os.path.join(args.build, "cdc_startup.txt"), "w")

    def say(text):
        print(text, flush=True)
        report.write(text + "\n")

    started = time.monotonic()
    misses = []
    say(f"LMS behind the bank for {REACH_KM:.0f} km at k = {STEP_K}, {LANES} lanes, bank fitted "
        f"to the {args.fit}; MSE in dB against the sent symbols")
    for build in args.links.split(","):
        seeds = [int(seed) for seed in args.seeds.split(",")] if args.seeds else BUILDS[build]["seeds"]
        for seed in seeds:
            link_started = time.monotonic()
            blocks = max(SETTLE_BLOCKS + RESET_BLOCKS + SWAP_BLOCKS + SWAP_RUN_BLOCKS,
                         PRELOAD_BLOCKS + OPTIMUM_BLOCKS, SETTLE_BLOCKS + SWAP_BLOCKS + HOLD_BLOCKS) + 300
            link = Link(build, seed, blocks)
            plain = cdc_response.bank(LANES, REACH_KM, fit=args.fit)
            ls_taps, ls_p, float_snr = link.least_squares(plain)
            name = f"{build} seed {seed} phase {link.phase:.3f}"
            say(f"# {name}: float FFE behind the bank {float_snr:.2f} dB")

            best = None
            for placement in args.placements.split(","):
                result = preload_case(link, plain, ls_taps, ls_p, placement)
                say(f"{name} preload, delay in the {placement}: chosen {result['label']} (K "
                    + " ".join(f"{k:.3f}" for k in result["k"])
                    + f"); start {result['start_db']:.2f}, DD from block {result['dd_at']}, "
                    f"at 30,000 symbols {result['target_db']:.2f} ({result['above_db']:+.2f} "
                    f"against {result['optimum_db']:.2f}), within 1 dB after "
                    f"{result['first_symbols']} symbols: {'pass' if result['passed'] else 'miss'}; "
                    f"the least-squares taps swapped in after it hold {result['swapped_db']:.2f}")
                if best is None or result["above_db"] < best["above_db"]:
                    best = result
            if not best["passed"]:
                misses.append(f"{name} preload")

            hold = hold_case(link, plain, ls_taps, ls_p)
            say(f"{name} least-squares taps at k = {STEP_K} for {HOLD_BLOCKS} blocks: frozen "
                f"{hold['frozen_db']:.2f}, last {HOLD_WINDOW} blocks {hold['end_db']:.2f}, worst "
                f"{HOLD_WINDOW}-block window {hold['worst_db']:+.2f} against the frozen taps, DD "
                f"share {hold['dd_share']:.2f}, {hold['changes']} mode changes, "
                f"{hold['saturations']} saturations, {hold['shifts']} guard shifts: "
                f"{'pass' if hold['passed'] else 'miss'}")
            if not hold["passed"]:
                misses.append(f"{name} hold")

            reset, swaps, reference = reset_case(link, plain, ls_taps, ls_p)
            say(f"{name} reset taps: DD from block {reset['dd_at']}, {reset['changes']} mode changes, "
                f"DD share over the last {DD_HELD_BLOCKS} of {RESET_BLOCKS} blocks "
                f"{reset['dd_share']:.2f}: {'pass' if reset['held'] else 'miss'}")
            if not reset["held"]:
                misses.append(f"{name} reset start")
            say(f"{name} least-squares taps swapped in after the reset run (integrator "
                f"{reset['integrator']}), blocks {SWAP_BLOCKS} to {SWAP_BLOCKS + SWAP_RUN_BLOCKS} "
                f"after the swap, frozen taps {reference:.2f}: LMS running "
                f"{swaps['running']['mean_db']:.2f} (worst window {swaps['running']['worst_db']:+.2f}, "
                f"integrator {swaps['running']['integrator']}); FREEZE and KI_SHIFT 15 for "
                f"{SWAP_BLOCKS} blocks {swaps['frozen']['mean_db']:.2f} (worst window "
                f"{swaps['frozen']['worst_db']:+.2f}, integrator {swaps['frozen']['integrator']})")
            say(f"# {name}: {time.monotonic() - link_started:.0f} s")
    say(f"# {time.monotonic() - started:.0f} s; cases missed: {', '.join(misses) or 'none'}")
    report.close()
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
