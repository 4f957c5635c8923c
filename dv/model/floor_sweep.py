import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import equalizer, targets  # noqa: E402
from model.recon import IREF  # noqa: E402
from model.field_budget import (FFE_COUNT, FFE_FIRST, FIELD_SCALE, REFERENCE_CSPR_DB,  # noqa: E402
                                SNR_DB, SYMBOLS, FixedStages, FloatStages, field_codes,
                                load_link, run_chain, specified_filters)

SEEDS = (48, 49)
FLOORS = (1, 2, 4, 8, 16, 32, 48, 64, 96, 128)
NO_FLOOR = 1e-6  # float receiver without a floor, clamping at 1e-6 of the mean intensity
TAP_SCALE = 64  # FFE tap LSBs per unit gain, signed 6.6


def model_ffe_snr(baseband, symbols, delay, taps):
    """SNR of the model FFE arithmetic (equalizer.ffe_block) with the float
    taps rounded to 12-bit tap words, on the bit-exact baseband."""
    words = np.round(np.sqrt(10.0) * TAP_SCALE * taps)
    tap_c = np.clip(words.real, -2048, 2047).astype(np.int64)
    tap_d = np.clip(words.imag, -2048, 2047).astype(np.int64)
    parity = delay % 2
    start = 2 * FFE_FIRST + delay - parity - (equalizer.TAPS - 1)
    in_phase, quadrature = field_codes(baseband[start:start + 2 * FFE_COUNT + equalizer.TAPS])
    soft_i, soft_q = equalizer.ffe_block(in_phase, quadrature, tap_c, tap_d, parity, FFE_COUNT)
    soft = (soft_i + 1j * soft_q) / targets.SOFT_SCALE
    return targets.gain_snr_db(soft, symbols[FFE_FIRST:FFE_FIRST + FFE_COUNT])


def sweep(low_cspr, cspr_db, seeds, symbols_count, floors, cache):
    """Per floor: float receiver SNR, bit-exact SNR with float least-squares
    taps, the same taps in the model FFE, and the share of clamped samples,
    each averaged over the seeds."""
    results = {floor: [] for floor in floors}
    unclamped = []
    for seed in seeds:
        codes, symbols, word = load_link(seed, symbols_count, cspr_db, cache)
        floats = FloatStages(low_cspr, NO_FLOOR * IREF, *specified_filters())
        unclamped.append(targets.best_float_ffe(
            run_chain(codes, word, low_cspr, lambda name: floats)[1], symbols,
            FFE_FIRST, FFE_COUNT)[0])
        for floor in floors:
            floats = FloatStages(low_cspr, floor, *specified_filters())
            fixed = FixedStages(low_cspr, floor)
            float_snr = targets.best_float_ffe(
                run_chain(codes, word, low_cspr, lambda name: floats)[1], symbols,
                FFE_FIRST, FFE_COUNT)[0]
            baseband = run_chain(codes, word, low_cspr, lambda name: fixed)[1]
            fixed_snr, delay, taps = targets.best_float_ffe(baseband, symbols, FFE_FIRST,
                                                            FFE_COUNT)
            intensity = fixed.ingress(codes)
            if low_cspr:
                intensity = fixed.interp(intensity)
            clamped = np.mean(np.round(intensity * IREF) <= floor)
            results[floor].append((float_snr, fixed_snr,
                                   model_ffe_snr(baseband, symbols, delay, taps), clamped))
    return {floor: np.mean(values, axis=0) for floor, values in results.items()}, np.mean(unclamped)


def main():
    parser = argparse.ArgumentParser(
        description="Output SNR of the bit-exact reconstruction against LOG_FLOOR on the "
                    "reference links of both builds.")
    parser.add_argument("--seeds", type=int, nargs="+", default=list(SEEDS))
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    parser.add_argument("--floors", type=int, nargs="+", default=list(FLOORS))
    parser.add_argument("--build", choices=("lowcspr", "2sps", "both"), default="both")
    parser.add_argument("--cspr", type=float, help="CSPR in dB in place of the reference's")
    parser.add_argument("--cache", help="folder for the stimulus")
    args = parser.parse_args()

    started = time.monotonic()
    builds = {"lowcspr": (True,), "2sps": (False,), "both": (False, True)}[args.build]
    for low_cspr in builds:
        name = "low-CSPR" if low_cspr else "2-sps"
        cspr_db = REFERENCE_CSPR_DB[low_cspr] if args.cspr is None else args.cspr
        results, unclamped = sweep(low_cspr, cspr_db, args.seeds, args.symbols, args.floors,
                                   args.cache)
        best = max(results, key=lambda floor: results[floor][1])
        print(f"{name} build, 16-QAM, {cspr_db:g} dB CSPR, {SNR_DB:g} dB "
              f"SNR, seeds {' '.join(map(str, args.seeds))}, {args.symbols} symbols each")
        print(f"{'LOG_FLOOR':>9s} {'float':>8s} {'bit-exact':>10s} {'model FFE':>10s} "
              f"{'change':>8s} {'clamped':>8s}")
        print(f"{'none':>9s} {unclamped:8.2f} {'-':>10s} {'-':>10s} {'-':>8s} {'-':>8s}")
        for floor, (float_snr, fixed_snr, model_snr, clamped) in results.items():
            change = fixed_snr - results[args.floors[0]][1]
            print(f"{floor:9d} {float_snr:8.2f} {fixed_snr:10.2f} {model_snr:10.2f} "
                  f"{change:8.2f} {100 * clamped:7.2f}%")
        print(f"best bit-exact SNR at LOG_FLOOR {best}")
        print()
    print("SNR in dB of a least-squares 25-tap T/2 FFE on the float and the bit-exact "
          "baseband (none: float receiver without a floor); model FFE: the bit-exact FFE with those taps; change: bit-exact SNR "
          f"against LOG_FLOOR {args.floors[0]}; clamped: share of log inputs at or below "
          "the floor")
    print(f"{time.monotonic() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
