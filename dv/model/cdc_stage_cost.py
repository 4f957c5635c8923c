import argparse
import os
import sys
import time
from collections import deque

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "tests"))

from model import cdc, firmware, float_rx, recon, stimulus, targets  # noqa: E402
from model import regs as rm  # noqa: E402

import test_convergence as convergence  # noqa: E402
import test_lowcspr as top  # noqa: E402
import test_targets as port_bench  # noqa: E402

# The link and the register sequence of test_compensator_cost in the 2-sps
# build, where seed 123 gives the link of the target suite.
COST_BLOCKS = 3400  # blocks of 140 lanes, whatever the lanes of the run
CSPR_DB = 10.0
LENGTH_KM = 40.0
FLOAT_DELAYS = range(8, 34)
SETTLE_CYCLES = 120
FROZEN_WAIT = 500
FROZEN_CYCLES = 600
ADAPT_WAIT = 700
ADAPT_CYCLES = 1000
PIECE_BLOCKS = 100  # blocks per complex gain in the piecewise SNR


# LINK AND FLOAT TAPS
def cost_link(seed, lanes):
    """The sampled 40 km link of the cost test and its least-squares float
    taps on the baseband without a compensator."""
    rng = np.random.default_rng(seed + 12)
    symbols = COST_BLOCKS * 140 // 2
    sampling_phase = float(rng.uniform(0.0, 2.0))
    config = stimulus.LinkConfig(order=16, cspr_db=CSPR_DB, snr_db=20.0, rolloff=0.1, length_km=LENGTH_KM)
    link = stimulus.make_link(rng, symbols, config)
    delayed = targets.fractional_delay(link.intensity, sampling_phase)
    codes = stimulus.quantize(delayed, config.adc_scale, config.dark_level)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    baseband = float_rx.receive(targets.float_intensity(codes), word, floor=1e-6, fir=fir)["baseband"]
    _, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 60_000, delays=FLOAT_DELAYS)
    return link, codes, word, baseband, delay, taps, sampling_phase


# FRONT UNITS
class DelayLine(cdc.Cdc):
    """The compensator's window, valid rule and latency with the transform
    replaced by a plain delay of ``delay`` samples."""

    def __init__(self, lanes, latency, delay):
        super().__init__(lanes, latency)
        self.delay = delay
        self.blocks = max(self.blocks, -(-delay // lanes) + 1)
        self.size = self.blocks * lanes
        self.window = deque([(None, 0)] * self.blocks, maxlen=self.blocks)
        first = self.size - lanes - delay

        def shift(window_i, window_q, *_):
            return window_i[first:first + lanes], window_q[first:first + lanes], 0, 0

        self.transform = shift


class FrontRecon(recon.Recon):
    def __init__(self, lanes, unit):
        super().__init__(lanes)
        self.unit = unit
        self.outputs["cdc"] = recon.Port()

    @property
    def latencies(self):
        return dict(super().latencies, cdc=self.unit.latency)

    def step(self, cycle):
        port = self.unit.step(self.outputs["nco"], cycle.rst_n, cycle.soft_rst, 0)
        new = super().step(cycle)
        new["cdc"] = port
        return new


class FrontModel(top.TopModel):
    """The top of the 2-sps build with a unit between the NCO and the FFE,
    on the register map of the build without the compensator."""

    def __init__(self, lanes, unit):
        super().__init__(lanes, 0)
        self.recon = FrontRecon(lanes, unit)
        self.front = "cdc"
        self.front_latency = sum(self.recon.latencies.values())


def front_unit(lanes, kind, delay, latency):
    if kind == "unit bank":
        return cdc.Cdc(lanes, cdc.latency(lanes))
    return DelayLine(lanes, latency, delay)


# ONE RUN
class Bench(convergence.ModelBench):
    """The model bench, which also keeps the FFE output, phase and mode of
    every recorded block, and the output and mode of every block."""

    def __init__(self, lanes, codes, unit):
        super().__init__(lanes, 0, codes)
        if unit is not None:
            self.model = FrontModel(lanes, unit)
        self.history = []  # (cycle, swap, z, DD mode) of every phase tracker block
        self.swap_state = None  # cycle and integrator of the last swapped block

    def tick(self, rst_n=1, apb=None):
        regs_out = super().tick(rst_n, apb)
        cpr = self.model.equalizer.current.cpr
        if cpr.valid and cpr.swap:
            self.swap_state = (self.cycle, self.model.equalizer.cpr_int)
        if cpr.valid:
            self.history.append((self.cycle, cpr.swap, (cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE,
                                 self.model.equalizer.current.lms.dd_mode))
        if self.records is not None and cpr.valid:
            self.records[-1] = self.records[-1] + ((cpr.y_i + 1j * cpr.y_q) / targets.SOFT_SCALE, cpr.theta,
                                                   self.model.equalizer.current.lms.dd_mode)
        return regs_out


def soft_run(bench, cycles):
    bench.records = []
    bench.cycles(cycles)
    records, bench.records = bench.records, None
    block_cycles = np.array([record[0] for record in records])
    assert block_cycles.size and np.all(np.diff(block_cycles) == 1), "phase tracker output not continuous"
    z = np.concatenate([record[2] for record in records])
    y = np.concatenate([record[3] for record in records])
    theta = np.array([record[4] for record in records])
    dd_blocks = sum(record[5] for record in records)
    words = bench.model.equalizer.bank.bank_words(1)[:26]
    return {"z": z, "y": y, "theta": theta, "block": len(records[0][2]), "dd_blocks": dd_blocks,
            "blocks": len(records), "bank": words, "first_cycle": records[0][0]}


def registers(bench):
    return tuple(bench.transfer(False, address) for address in (rm.MSE, rm.SNR_DB, rm.STATUS))


def run(lanes, codes, word, baseband, unit, taps, frozen_wait=FROZEN_WAIT, adapting=True, freeze_first=False,
        settle=SETTLE_CYCLES):
    """The register sequence of test_compensator_cost. ``taps`` is (taps, p)
    or a function of this run's alignment that returns them."""
    bench = Bench(lanes, codes, unit)
    for _ in range(5):
        bench.tick(rst_n=0)
    bench.valid = 1
    settings = port_bench.base_settings(word, codes)
    if freeze_first:
        settings[rm.LMS_CTRL] = port_bench.lms_ctrl(freeze=1)
    bench.apply(settings)
    bench.cycles(settle + cdc.latency(lanes) + 1)
    offset, gain = bench.alignment(baseband)
    bench.cycles(2)
    if callable(taps):
        taps = taps(offset, gain)
    dut_taps, p = taps
    bench.load_bank(1, dut_taps, p)
    loaded = firmware.tap_words(dut_taps) + [p]
    bench.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60, rm.LMS_CTRL: port_bench.lms_ctrl(freeze=1)})
    scale = 140 // lanes  # the same symbols at fewer lanes
    bench.cycles(frozen_wait * scale)
    frozen = soft_run(bench, FROZEN_CYCLES * scale)
    frozen["registers"] = registers(bench)
    frozen["swap"] = bench.swap_state
    frozen["taps_kept"] = frozen["bank"] == loaded
    frozen["history"] = bench.history
    if not adapting:
        return {"frozen": frozen, "offset": offset, "gain": gain, "taps": (dut_taps, p)}
    bench.apply({rm.LMS_CTRL: port_bench.lms_ctrl()})
    bench.cycles(ADAPT_WAIT * scale)
    adapting = soft_run(bench, ADAPT_CYCLES * scale)
    adapting["registers"] = registers(bench)
    return {"frozen": frozen, "adapting": adapting, "offset": offset, "gain": gain, "taps": (dut_taps, p)}


# COMPARISON
def lag_of(stream, symbols):
    lag, _ = targets.find_lag(stream["z"][:4000], symbols)
    return lag


def common(first, second, symbols):
    """Both streams on the transmitted symbols that both hold."""
    first_lag, second_lag = lag_of(first, symbols), lag_of(second, symbols)
    start = max(first_lag, second_lag)
    stop = min(first_lag + first["z"].size, second_lag + second["z"].size)
    one = slice(start - first_lag, stop - first_lag)
    two = slice(start - second_lag, stop - second_lag)
    return one, two, symbols[start:stop]


def compare(reference, other, symbols):
    """Both runs on their common symbols: the output SNR with one complex
    gain for the whole window and with one per piece of PIECE_BLOCKS blocks,
    whether the FFE output is the same, and the phase tracker's rotation."""
    one, two, sent = common(reference, other, symbols)
    result = {"symbols": sent.size,
              "same_y": bool(np.array_equal(reference["y"][one], other["y"][two]))}
    result["snr"] = (targets.gain_snr_db(reference["z"][one], sent), targets.gain_snr_db(other["z"][two], sent))
    result["piece_snr"] = (piece_snr(reference["z"][one], sent, reference["block"]),
                           piece_snr(other["z"][two], sent, other["block"]))
    angles = [-2 * np.pi * np.repeat(stream["theta"], stream["block"])[part] / 4096
              for stream, part in ((reference, one), (other, two))]
    difference = np.angle(np.exp(1j * (angles[1] - angles[0])))
    result["phase_rms_deg"] = float(np.degrees(np.sqrt(np.mean(difference ** 2))))
    result["phase_track"] = (phase_track(reference["z"][one], sent, reference["block"]),
                             phase_track(other["z"][two], sent, other["block"]))
    return result


def pieces(size, block):
    edges = list(range(0, size, PIECE_BLOCKS * block)) + [size]
    return [(first, last) for first, last in zip(edges[:-1], edges[1:]) if last - first >= block]


def piece_snr(z, sent, block):
    """Output SNR with its own complex gain in every piece."""
    signal = error = 0.0
    for first, last in pieces(z.size, block):
        reference = sent[first:last]
        gain = np.vdot(reference, z[first:last]) / np.vdot(reference, reference)
        signal += np.sum(np.abs(gain * reference) ** 2)
        error += np.sum(np.abs(z[first:last] - gain * reference) ** 2)
    return 10 * np.log10(signal / error)


def phase_track(z, sent, block):
    """Output phase in degrees of every piece against the whole window's."""
    whole = np.vdot(sent, z)
    return [float(np.degrees(np.angle(np.vdot(sent[first:last], z[first:last]) / whole)))
            for first, last in pieces(z.size, block)]


def acquisition(stream, symbols):
    """The phase tracker from the swap to the frozen window: its phase error
    against the sent symbols over the first 10 blocks with the new bank, the
    first block in DD mode after the swap and the error there, and the error
    over the first 10 blocks of the window (degrees)."""
    history = stream["history"]
    cycles = np.array([entry[0] for entry in history])
    assert np.all(np.diff(cycles) == 1), "phase tracker blocks not continuous"
    block = stream["block"]
    first = int(np.flatnonzero(cycles == stream["first_cycle"])[0])
    start = lag_of(stream, symbols) - first * block

    def error(index, count=10):
        z = np.concatenate([history[i][2] for i in range(index, index + count)])
        sent = symbols[start + index * block:start + (index + count) * block]
        return float(np.degrees(np.angle(np.vdot(sent, z))))

    swap = max(i for i, entry in enumerate(history) if entry[1] and i < first)
    dd = next((i for i in range(swap, len(history)) if history[i][3]), None)
    return {"swap": error(swap), "dd_block": None if dd is None else dd - swap,
            "dd": None if dd is None else error(dd), "window": error(first)}


def frequency_deg(stream):
    """The phase tracker's integrator when the swapped bank reaches it, in
    degrees per block."""
    return stream["swap"][1] * 360.0 / 2 ** 32


HEADER = (f"  {'run':10s} {'cost':>7s} {'SNR':>7s} {'pieces':>7s} {'common':>7s} {'same y':>6s} {'dphi':>6s} "
          f"{'DD':>9s}  phase per {PIECE_BLOCKS} blocks (deg)")


def line(label, stream, snr, piece, cost, result):
    dd = f"{stream['dd_blocks']}/{stream['blocks']}"
    return (f"  {label:10s} {cost:+7.3f} {snr:7.3f} {piece:7.3f} {result['symbols']:7d} "
            f"{'yes' if result['same_y'] else 'no':>6s} {result['phase_rms_deg']:6.3f} {dd:>9s}  "
            + " ".join(f"{value:+.1f}" for value in result["phase_track"][1]))


def report(runs, symbols, modes):
    for mode in modes:
        reference = runs["none"][mode]
        print(f"  LMS {mode}")
        print(HEADER)
        first = True
        for label, result in runs.items():
            if label == "none":
                continue
            outcome = compare(reference, result[mode], symbols)
            if first:
                print(f"  {'none':10s} {'':>7s} {outcome['snr'][0]:7.3f} {outcome['piece_snr'][0]:7.3f} "
                      f"{'':>7s} {'':>6s} {'':>6s} {reference['dd_blocks']:>4d}/{reference['blocks']:<4d}  "
                      + " ".join(f"{value:+.1f}" for value in outcome["phase_track"][0]))
                first = False
            cost = outcome["snr"][0] - outcome["snr"][1]
            piece_cost = outcome["piece_snr"][0] - outcome["piece_snr"][1]
            print(line(label, result[mode], outcome["snr"][1], outcome["piece_snr"][1], cost, outcome)
                  + f"  (cost with a gain per piece {piece_cost:+.3f})")
        if mode == "frozen":
            for label, result in runs.items():
                state = acquisition(result["frozen"], symbols)
                entry = ("never in DD mode" if state["dd_block"] is None else
                         f"DD from block {state['dd_block']} after it at {state['dd']:+6.1f} deg")
                print(f"  {label:10s} phase error {state['swap']:+6.1f} deg after the swap, {entry}, "
                      f"{state['window']:+6.1f} deg at the window")
            print("  integrator at the swap (deg/block): "
                  + ", ".join(f"{label} {frequency_deg(result['frozen']):+.4f}" for label, result in runs.items())
                  + "; frozen taps as loaded: "
                  + ", ".join(f"{label} {result['frozen']['taps_kept']}" for label, result in runs.items()))


def main():
    parser = argparse.ArgumentParser(description="Output SNR of the 2-sps build behind the compensator's "
                                                 "unit bank and behind plain delays, against the build "
                                                 "without it, on the link of the stage cost test.")
    parser.add_argument("--lanes", type=int, default=140)
    parser.add_argument("--seeds", default="123", help="comma-separated seeds, 123 is the target suite's")
    parser.add_argument("--delays", default="58,0,140,198,30,86",
                        help="plain delays in samples (even), at the compensator's latency")
    parser.add_argument("--frozen-wait", type=int, default=FROZEN_WAIT,
                        help="cycles from the swap's APPLY to the frozen window")
    parser.add_argument("--frozen-only", action="store_true", help="leave out the adapting window")
    parser.add_argument("--freeze-first", action="store_true",
                        help="freeze the LMS with the first settings, so the reset taps never move")
    parser.add_argument("--settle", default=str(SETTLE_CYCLES),
                        help="comma-separated cycles from the first APPLY to the alignment, each a case")
    parser.add_argument("--save", default=None, help="npz file for the soft symbols of every run")
    args = parser.parse_args()
    lanes = args.lanes
    latency = cdc.latency(lanes)
    delays = [int(value) for value in args.delays.split(",") if value]
    modes = ("frozen",) if args.frozen_only else ("frozen", "adapting")
    options = {"frozen_wait": args.frozen_wait, "adapting": not args.frozen_only,
               "freeze_first": args.freeze_first}
    settles = [int(value) for value in args.settle.split(",")]
    saved = {}
    failures = 0

    print(f"{lanes} lanes, CDC_DELAY {cdc.cdc_delay(lanes)}, latency {latency}, block of {lanes // 2} symbols, "
          f"frozen window {args.frozen_wait} cycles after the APPLY"
          + (", LMS frozen from the first settings" if args.freeze_first else ""))
    print("cost = SNR without the unit minus SNR with it on the common symbols, one complex gain; pieces = "
          f"SNR with a gain per {PIECE_BLOCKS} blocks; dphi = rms difference of the phase tracker's rotation "
          "(deg); DD = blocks in DD mode")
    cases = [(int(seed), settle) for seed in args.seeds.split(",") for settle in settles]
    link_seed = None
    for seed, settle in cases:
        started = time.monotonic()
        if seed != link_seed:
            link, codes, word, baseband, delay, float_taps, sampling_phase = cost_link(seed, lanes)
            link_seed = seed
        print(f"seed {seed}, settle {settle} cycles: sampling phase {sampling_phase:.3f}, float decision delay "
              f"{delay}")
        options["settle"] = settle

        # taps placed from the compensated run's alignment, as in the test
        placed = {}

        def place(offset, gain):
            placed["taps"] = port_bench.float_taps_for_dut(float_taps, delay, gain, offset)
            return placed["taps"]

        runs = {"unit bank": run(lanes, codes, word, baseband, front_unit(lanes, "unit bank", 0, 0), place,
                                 **options)}
        runs["none"] = run(lanes, codes, word, baseband, None, placed["taps"], **options)
        for value in delays:
            runs[f"delay {value}"] = run(lanes, codes, word, baseband, front_unit(lanes, "delay", value, latency),
                                         placed["taps"], **options)
        report(runs, link.symbols, modes)

        plain = runs.get(f"delay {cdc.cdc_delay(lanes)}")
        if plain is not None:
            same = all(np.array_equal(runs["unit bank"][mode]["z"], plain[mode]["z"]) for mode in modes)
            print(f"  unit bank and a plain delay of CDC_DELAY give the same phase tracker output: "
                  f"{'yes' if same else 'NO'}")
            failures += not same
        for label, result in runs.items():
            for mode in modes:
                saved[f"seed{seed} settle{settle} {label} {mode}"] = result[mode]["z"]
        print(f"  {time.monotonic() - started:.0f} s")
    if args.save:
        np.savez(args.save, **saved)
    return 1 if failures else 0


if __name__ == "__main__":
    raise SystemExit(main())
