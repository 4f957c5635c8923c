import argparse
import os
import sys
import time
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import equalizer as eq  # noqa: E402
from model import lms_startup as ls  # noqa: E402
from model import targets  # noqa: E402

ORDER = 64
ES = 42
LINK_NAMES = tuple(ls.QAM64_LINKS)
STARTS = ("float taps", "reset", "preload", "false state")
FLOAT_BLOCKS = 8000
FORCED_BLOCKS = 8000
LONG_BLOCKS = 20_000  # the reset start run on, at 140 lanes
LONG_MARKS = (12_000, 16_000, 20_000)

# Stiffness of the constant-modulus error
SNRS_DB = (14, 18, 20, 25, 30, 40)
ISI_DB = (-40, -20, -15, -10, -7, -5, -3, 0, 3, 6, 10)
K_RANGES = ((1.36, 1.547), (1.547, 1.602), (1.602, 1.7))
STIFF_SYMBOLS = 400_000
STIFF_STEP = 0.01


# STIFFNESS
def qam64(rng, count):
    levels = np.arange(-7, 8, 2)
    return rng.choice(levels, count) + 1j * rng.choice(levels, count)


def cm_ring_error(z):
    """Constant-modulus ring term of one block as specified, in float: the
    ring 58 scaled by the block power, the floor and the offset of the same
    block."""
    s = np.abs(z) ** 2
    power = s.mean()
    rho = np.maximum(58 * power / ES - s, -0.8 * power)
    return rho - np.sum(rho * s) / np.sum(s)


def stiffness(snr_db, isi_db, seed=1):
    """Stiffness ``h`` of the constant-modulus error relative to Es along the
    ISI and along an independent symbol, with the output held at Es by the
    common-scale term, and the clipped K of that output."""
    rng = np.random.default_rng(seed)
    sent = qam64(rng, STIFF_SYMBOLS)
    other = qam64(rng, STIFF_SYMBOLS)
    isi = rng.standard_normal(STIFF_SYMBOLS) + 1j * rng.standard_normal(STIFF_SYMBOLS)
    noise = rng.standard_normal(STIFF_SYMBOLS) + 1j * rng.standard_normal(STIFF_SYMBOLS)
    isi *= np.sqrt(ES * 10 ** (isi_db / 10) / 2)
    noise *= np.sqrt(ES * 10 ** (-snr_db / 10) / 2)
    scale = np.sqrt(ES / np.mean(np.abs(sent + isi + noise) ** 2))
    sent, other, isi, noise = (scale * v for v in (sent, other, isi, noise))
    result = []
    for direction in (isi, other):
        slopes = []
        for step in (-STIFF_STEP, STIFF_STEP):
            z = sent + isi + noise + step * direction
            slopes.append(np.mean(z * cm_ring_error(z) * np.conj(direction)).real)
        result.append(-(slopes[1] - slopes[0]) / (2 * STIFF_STEP)
                      / (ES * np.mean(np.abs(direction) ** 2)))
    s = np.abs(sent + isi + noise) ** 2
    k = np.mean(np.minimum(s, 3 * ES) ** 2) / np.mean(s) ** 2
    return result[0], result[1], k


def stiffness_table():
    rows = [(snr, isi, *stiffness(snr, isi)) for snr in SNRS_DB for isi in ISI_DB]
    alphas = {0: 1.0, 1: 2.0}
    gain_h = 2 * 2 ** (eq.LMS_COMMON_SHIFT - eq.LMS_CM_COMMON_SHIFT) / 8
    print(f"Stiffness of the constant-modulus error, 64-QAM, SNR {SNRS_DB[0]} to {SNRS_DB[-1]} "
          f"dB, Gaussian ISI {ISI_DB[0]} to {ISI_DB[-1]:+d} dB, output at Es; gain mode h "
          f"{gain_h:.2f} at the power Es")
    print(f"{'K range':14s} {'h ISI':>6s} {'at':>12s} {'h indep':>8s} {'bin':>4s} {'alpha':>6s} "
          f"{'RD/DD ISI':>9s} {'RD/DD gain':>10s}")
    for low, high in K_RANGES:
        part = [row for row in rows if low <= row[4] < high]
        if not part:
            print(f"{low:.3f}-{high:.3f}  no case")
            continue
        worst = max(part, key=lambda row: max(row[2], row[3]))
        h_isi = max(row[2] for row in part)
        h_ind = max(row[3] for row in part)
        k_bin = int(low >= eq.LMS_K_BIN[1] / 256)
        alpha = alphas[k_bin]
        print(f"{low:.3f}-{high:.3f}  {h_isi:6.3f} {f'{worst[0]} dB, {worst[1]:+d}':>12s} "
              f"{h_ind:8.3f} {k_bin:4d} {alpha:6.2f} {alpha * max(h_isi, h_ind):9.2f} "
              f"{alpha * gain_h:10.2f}", flush=True)
    return rows


# START-UP ROWS
def stage_run(name, label, cache, folder, split, lms=None):
    """One 64-QAM start at the reset settings; the summary, the model and
    the MSE register over the last window."""
    field_taps, p, lag, source, blocks, forced, note = ls.qam64_start(name, label, cache, folder,
                                                                      split)
    models = []
    rows = ls.run(source, field_taps, p, lag, blocks or FLOAT_BLOCKS * split, lms=lms,
                  forced_dd=forced, order=ORDER, models=models)
    result = ls.summary(rows, forced, ORDER)
    model = models[0]
    result["stage_changes"] = model.statistics["stage_changes"]
    result["cm_blocks"] = model.statistics["cm_blocks"]
    ring = [cycle for cycle, flag in model.stage_changes if flag == 0]
    result["ring_at"] = ring[0] if ring else None
    result["mse_register"] = targets.db(np.mean([row[4] for row in rows[-ls.WINDOW:]]) / 65536)
    return result, note


def print_stage_row(name, label, result, failed, note=""):
    print(f"{name:19s} {label:12s} {result['start_gain']:6.3f} {result['start_mse']:7.2f} "
          f"{str(result['ring_at']):>6s} {str(result['dd_at']):>6s} {result['changes']:7d} "
          f"{result['stage_changes']:6d} {result['end_gain']:6.3f} {result['end_mse']:7.2f} "
          f"{result['k_end']:5.3f} {result['mse_register']:7.2f}  "
          f"{', '.join(failed) or 'pass'}{note}", flush=True)


def forced_rd(cache, step_k, blocks):
    """Forced RD from the float taps: the largest rise of the output MSE
    over its first window and the largest change of the gain, with the
    taps adapting and frozen."""
    field_taps, p, lag = ls.start_taps(cache, 1.0, order=ORDER)
    rises = []
    for freeze in (0, 1):
        models = []
        rows = ls.run(cache, field_taps, p, lag, blocks,
                      eq.LmsConfig(step_k=step_k, force_mode=eq.FORCE_RD, freeze=freeze),
                      order=ORDER, models=models)
        windows = [ls.figures(rows, first, ls.WINDOW, ORDER)
                   for first in range(0, len(rows) - ls.WINDOW + 1, ls.WINDOW)]
        start_gain, start_mse = windows[0]
        rises.append(max(mse for _, mse in windows) - start_mse)
        if not freeze:
            swing = max(abs(targets.db(gain ** 2 / start_gain ** 2)) for gain, _ in windows)
            changes = models[0].statistics["stage_changes"]
            cm_blocks = models[0].statistics["cm_blocks"]
    return rises[0], swing, rises[1], changes, cm_blocks


def main():
    parser = argparse.ArgumentParser(description="64-QAM start-up with the constant-modulus "
                                     "stage of RD mode")
    parser.add_argument("--build", default="build/cma-startup")
    parser.add_argument("--links", default=",".join(LINK_NAMES))
    parser.add_argument("--starts", default=",".join(STARTS))
    parser.add_argument("--rd-steps", default="6,10")
    parser.add_argument("--stage", type=lambda text: int(text, 0), default=None,
                        help="LMS_CM64.STAGE instead of its reset value")
    parser.add_argument("--enter", type=lambda text: int(text, 0), default=None,
                        help="LMS_K64.ENTER instead of its reset value")
    parser.add_argument("--lanes14", default=",".join(LINK_NAMES),
                        help="links whose reset start also runs at 14 lanes, empty to skip")
    parser.add_argument("--long", default=",".join(LINK_NAMES),
                        help=f"links whose reset start also runs {LONG_BLOCKS} blocks")
    parser.add_argument("--no-stiffness", action="store_true")
    args = parser.parse_args()

    # The demapper output is not used here, so it is skipped for speed
    eq.demap_block = lambda *_: (0, None)

    lms = eq.LmsConfig()
    if args.stage is not None:
        lms = replace(lms, cm64_stage=args.stage)
    if args.enter is not None:
        lms = replace(lms, k64_enter=args.enter)
    failures = 0
    if not args.no_stiffness:
        stiffness_table()

    names = [name for name in args.links.split(",") if name]
    chosen = args.starts.split(",")
    steps = [int(step) for step in args.rd_steps.split(",") if step]
    print(f"64-QAM start-up, {ls.LANES} lanes, LMS_CM64.STAGE 0x{lms.cm64_stage:03X}, "
          f"LMS_K64 0x{lms.k64_exit:03X}/0x{lms.k64_enter:03X}; {FLOAT_BLOCKS} blocks "
          f"({ls.RESET_BLOCKS} from reset); gain and MSE over the first {ls.WINDOW // 5} and the "
          f"last {ls.WINDOW} blocks, MSE register over the last")
    print(f"{'link':19s} {'start':12s} {'gain':>6s} {'MSE dB':>7s} {'ring':>6s} {'DD at':>6s} "
          f"{'changes':>7s} {'stages':>6s} {'gain':>6s} {'MSE dB':>7s} {'K':>5s} {'reg dB':>7s}  "
          f"result")
    references = {}
    for name in names:
        started = time.monotonic()
        cache = ls.build_cache(name, FLOAT_BLOCKS + 200, args.build)
        reference = None
        for label in STARTS:
            if label not in chosen and label != "float taps":
                continue
            result, note = stage_run(name, label, cache, args.build, 1, lms)
            if reference is None:
                reference = result
                references[name] = result
            failed = ls.verdict(result, reference)
            failures += bool(failed)
            print_stage_row(name, label, result, failed, note)
        for step_k in steps:
            rise, swing, frozen, changes, cm_blocks = forced_rd(cache, step_k, FORCED_BLOCKS)
            good = rise <= 1.0 and swing <= 0.5
            failures += not good
            print(f"{name:19s} {f'RD k={step_k}':12s} {FORCED_BLOCKS} blocks forced RD, MSE rise "
                  f"{rise:.2f} dB (frozen taps {frozen:.2f} dB), gain change {swing:.2f} dB, "
                  f"{cm_blocks} constant-modulus blocks, {changes} stage changes, "
                  f"{'pass' if good else 'fail'}", flush=True)
        print(f"# {name}: float FFE {float(cache['float_snr']):.2f} dB, "
              f"{time.monotonic() - started:.0f} s", flush=True)

    # LONGER RESET START
    long_names = [name for name in args.long.split(",") if name]
    if long_names:
        print(f"Reset start over {LONG_BLOCKS} blocks at {ls.LANES} lanes; gain and MSE over the "
              f"{ls.WINDOW} blocks before each mark, against the float taps row")
        blocks = ls.RESET_BLOCKS
        ls.RESET_BLOCKS = LONG_BLOCKS
        for name in long_names:
            field_taps, p, lag, source, count, _, _ = ls.qam64_start(name, "reset", None,
                                                                     args.build, 1)
            rows = ls.run(source, field_taps, p, lag, count, lms=lms, order=ORDER)
            marks = []
            for mark in LONG_MARKS:
                gain, mse = ls.figures(rows, mark - ls.WINDOW, ls.WINDOW, ORDER)
                reference = references.get(name)
                excess = f" ({mse - reference['end_mse']:+.2f} dB)" if reference else ""
                marks.append(f"{mark}: DD {int(rows[mark - 1][3])}, {gain:.3f}, "
                             f"{mse:.2f} dB{excess}")
            print(f"{name:19s} " + "; ".join(marks), flush=True)
        ls.RESET_BLOCKS = blocks

    # RESET START AT 14 LANES
    lanes14 = [name for name in args.lanes14.split(",") if name]
    if lanes14:
        split = ls.use_lanes(14)
        print(f"Reset start at 14 lanes, {ls.RESET_BLOCKS * split} blocks, the same symbols; "
              f"figures over the last {ls.WINDOW} blocks against the 140-lane float taps row")
        for name in lanes14:
            started = time.monotonic()
            result, note = stage_run(name, "reset", None, args.build, split, lms)
            if name in references:
                failed = ls.verdict(result, references[name])
            else:
                failed = [] if result["dd_end"] else ["not held in DD"]
            failures += bool(failed)
            print_stage_row(name, "reset 14", result, failed,
                            f"{note}, {time.monotonic() - started:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
