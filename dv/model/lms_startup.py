import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import equalizer as eq  # noqa: E402
from model import float_rx, recon, stimulus, targets  # noqa: E402

LANES = 140
SYMBOLS = LANES // 2
SETTLE_BLOCKS = 400  # reconstruction blocks dropped before the cache
CARRIER_SHIFT_START = 3
CARRIER_SHIFT_RUN = 6
WINDOW = 100  # blocks per figure
BUILDS = {
    "2sps": {"low_cspr": False, "cspr_db": 10.0, "seed": 11},
    "low_cspr": {"low_cspr": True, "cspr_db": 6.0, "seed": 12},
}
# label: scale of the float taps (0 for the reset taps), float output MSE in
# dB after random taps are added, delay in samples
STARTS = {
    "float taps": (1.0, None, 0.0),
    "reset taps": (0.0, None, 0.0),
    "gain 0.35": (0.35, None, 0.0),
    "gain 0.5": (0.5, None, 0.0),
    "gain 1.4": (1.4, None, 0.0),
    "gain 1.7": (1.7, None, 0.0),
    "MSE -3 dB": (1.0, -3.0, 0.0),
    "MSE -5 dB": (1.0, -5.0, 0.0),
    "MSE -7 dB": (1.0, -7.0, 0.0),
    "delay T/4": (1.0, None, 0.5),
    "delay 3T/8": (1.0, None, 0.75),
}


# FFE INPUT CACHE
def reconstruct(codes, low_cspr, blocks, gain_set, nco_freq):
    """FFE input blocks of the reconstruction model at the link settings."""
    model = recon.Recon(LANES, low_cspr=low_cspr)
    front = "decim" if low_cspr else "nco"
    pending = recon.ReconConfig()
    pending.agc.override = 1
    pending.agc.loop_shift = 8
    pending.agc.gain_set = gain_set
    pending.carrier.loop_shift = CARRIER_SHIFT_START
    pending.nco.freq = nco_freq
    words_i, words_q = [], []
    model.step(recon.Cycle(rst_n=0, pending=pending))
    cycle = 0
    while len(words_i) < blocks:
        apply = 0
        if cycle == 1:
            apply = 1
        elif cycle == SETTLE_BLOCKS // 2:
            pending = pending.copy()
            pending.carrier.loop_shift = CARRIER_SHIFT_RUN
            apply = 1
        out = model.step(recon.Cycle(adc_valid=1, adc_data=codes[cycle], apply=apply,
                                     pending=pending))[front]
        cycle += 1
        if out.valid and cycle > SETTLE_BLOCKS:
            words_i.append(np.asarray(out.data[0], dtype=np.int64))
            words_q.append(np.asarray(out.data[1], dtype=np.int64))
    return np.array(words_i), np.array(words_q)


def build_cache(name, blocks, folder):
    path = os.path.join(folder, f"lms_startup_{name}_{blocks}.npz")
    if os.path.exists(path):
        return dict(np.load(path))
    build = BUILDS[name]
    rng = np.random.default_rng(build["seed"])
    symbol_count = (blocks + SETTLE_BLOCKS + 200) * SYMBOLS
    config = stimulus.LinkConfig(cspr_db=build["cspr_db"], snr_db=20.0)
    link = stimulus.make_link(rng, symbol_count, config)
    word = stimulus.offset_word(link.offset_hz)
    gain_set = int(round(256 * 256 / np.mean(link.codes)))
    codes = stimulus.blocks(link.codes, LANES)
    x_i, x_q = reconstruct(codes, build["low_cspr"], blocks, gain_set, (-word) % (1 << 32))

    # float receiver of the build and its taps
    fir = targets.hilbert_firs()["least-squares 63"]
    intensity = targets.float_intensity(link.codes)
    floor = targets.LOG_FLOOR_RESET
    if build["low_cspr"]:
        interpolator, decimator = targets.upsampler_filters()
        received = float_rx.receive_upsampled(intensity, word, interpolator, decimator,
                                              floor=floor, fir=fir)
    else:
        received = float_rx.receive(intensity, word, floor=floor, fir=fir)
    baseband = received["baseband"]
    snr, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)
    stream = (x_i + 1j * x_q).ravel() / targets.FIELD_SCALE
    offset, gain = targets.find_lag(stream[:40 * LANES], baseband)
    cache = {"x_i": x_i, "x_q": x_q, "symbols": link.symbols, "baseband": baseband,
             "taps": taps, "delay": delay, "offset": offset, "gain": gain, "float_snr": snr}
    os.makedirs(folder, exist_ok=True)
    np.savez(path, **cache)
    return cache


# START TAPS
def start_taps(cache, scale, mse_db=None, delay=0.0, seed=3):
    """FFE taps, window phase and symbol lag of a start. The lag of the reset
    taps is found from the output."""
    if scale == 0:
        field_taps = np.zeros(eq.TAPS, dtype=complex)
        field_taps[eq.CENTRE] = eq.SPIKE / 2 ** 22
        return field_taps, 0, None
    taps = cache["taps"] * scale
    decision, baseband, symbols = int(cache["delay"]), cache["baseband"], cache["symbols"]
    if delay:
        size = 1024
        frequency = np.fft.fftfreq(size)
        taps = np.fft.ifft(np.fft.fft(taps, size) * np.exp(-2j * np.pi * frequency * delay))
        taps = taps[:eq.TAPS]
    if mse_db is not None:
        rng = np.random.default_rng(seed)
        noise = rng.standard_normal(taps.size) + 1j * rng.standard_normal(taps.size)
        matrix = targets.window_matrix(baseband, 100, 20_000, decision)
        reference = symbols[100:20_100]
        base = np.mean(np.abs(matrix @ taps - reference) ** 2)
        extra = np.mean(np.abs(matrix @ noise) ** 2)
        taps = taps + noise * np.sqrt((10 ** (mse_db / 10) - base) / extra)
    gain = complex(cache["gain"])
    offset = int(cache["offset"])
    field_taps = np.sqrt(10.0) * taps / gain
    p = (decision - offset) % 2
    return field_taps, p, (p + offset - decision) // 2


def load_bank(model, field_taps, p):
    words = targets.tap_words(field_taps)
    for index, word in enumerate(words):
        model.bank.step(1, 0, 0, 0, None, eq.TapWrite(1, index, word), 0)
    model.bank.step(1, 0, 0, 0, None, eq.TapWrite(1, eq.TAP_INDEX_P, p), 0)
    model.bank.active = 1


# RUN
def run(cache, field_taps, p, lag, blocks, lms=None):
    """Drive the equalizer model with the cached FFE input blocks; per block
    the output, the sent symbols, the mode, the running MSE and W."""
    model = eq.Equalizer(LANES)
    load_bank(model, field_taps, p)
    pending = eq.EqConfig()
    pending.ffe.bank_sel = 1
    if lms is not None:
        pending.lms = lms
    x_i, x_q = cache["x_i"], cache["x_q"]
    rows = []
    for block in range(x_i.shape[0]):
        out = model.step(eq.EqCycle(x_valid=1, x_i=x_i[block], x_q=x_q[block], pending=pending,
                                    x_apply=int(block == 0)))
        cpr = out.cpr
        if cpr.valid:
            z = (cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE
            rows.append([cpr.block, z, None, out.lms.dd_mode, out.mse.mse, model.running])
        if len(rows) >= blocks:
            break

    # model cycles count from 0, so a block is named by its cache index
    symbols = np.sqrt(10.0) * cache["symbols"]
    if lag is None:
        tail = np.concatenate([row[1] for row in rows[-100:]])
        found, _ = targets.find_lag(tail, symbols)
        lag = found - SYMBOLS * rows[-100][0]
    for row in rows:
        start = SYMBOLS * row[0] + lag
        row[2] = symbols[start:start + SYMBOLS]
    return rows


def figures(rows, first, count):
    part = rows[first:first + count]
    z = np.concatenate([row[1] for row in part])
    reference = np.concatenate([row[2] for row in part])
    gain = abs(np.vdot(reference, z) / np.vdot(reference, reference))
    mse = np.mean(targets.data_mse(z[None, :], reference[None, :]))
    return gain, targets.db(mse)


def summary(rows):
    modes = np.array([row[3] for row in rows])
    entered = np.nonzero(modes)[0]
    start_gain, start_mse = figures(rows, 0, WINDOW // 5)
    end_gain, end_mse = figures(rows, len(rows) - WINDOW, WINDOW)
    return {"start_gain": start_gain, "start_mse": start_mse, "end_gain": end_gain,
            "end_mse": end_mse, "dd_at": int(entered[0]) if entered.size else None,
            "dd_end": bool(modes[-1]), "changes": int(np.sum(np.abs(np.diff(modes))))}


def forced_rd(cache, blocks, step_k):
    """Forced RD from the float taps: largest rise of the output MSE over
    its first window, and largest change of the output gain, in dB."""
    field_taps, p, lag = start_taps(cache, 1.0)
    rows = run(cache, field_taps, p, lag, blocks, eq.LmsConfig(step_k=step_k,
                                                               force_mode=eq.FORCE_RD))
    windows = [figures(rows, first, WINDOW) for first in range(0, len(rows) - WINDOW + 1, WINDOW)]
    start_gain, start_mse = windows[0]
    rise = max(mse for _, mse in windows) - start_mse
    swing = max(abs(targets.db(gain ** 2 / start_gain ** 2)) for gain, _ in windows)
    return start_gain, start_mse, windows[-1][0], windows[-1][1], rise, swing


def main():
    parser = argparse.ArgumentParser(description="LMS start-up study on the reference links")
    parser.add_argument("--build", default="build/lmsmodel")
    parser.add_argument("--blocks", type=int, default=4000)
    parser.add_argument("--rd-blocks", type=int, default=8000)
    parser.add_argument("--rd-steps", default="10,6")
    parser.add_argument("--links", default=",".join(BUILDS))
    parser.add_argument("--starts", default=",".join(STARTS))
    args = parser.parse_args()

    # The demapper output is not used here, so it is skipped for speed
    eq.demap_block = lambda *_: (0, None)

    steps = [int(step) for step in args.rd_steps.split(",") if step]
    total = max([args.blocks] + [args.rd_blocks] * bool(steps)) + 200
    chosen = args.starts.split(",")
    failures = 0
    print(f"Start-up at the reset settings, {LANES} lanes, {args.blocks} blocks; "
          f"gain and MSE over the first {WINDOW // 5} and the last {WINDOW} blocks")
    print(f"{'link':9s} {'start':12s} {'gain':>6s} {'MSE dB':>7s} {'DD at':>6s} {'changes':>7s} "
          f"{'gain':>6s} {'MSE dB':>7s}  result")
    for name in args.links.split(","):
        started = time.monotonic()
        cache = build_cache(name, total, args.build)
        reference = None
        for label, start in STARTS.items():
            if label not in chosen and label != "float taps":
                continue
            field_taps, p, lag = start_taps(cache, *start)
            result = summary(run(cache, field_taps, p, lag, args.blocks))
            if reference is None:
                reference = result
            gain_db = targets.db(result["end_gain"] ** 2 / reference["end_gain"] ** 2)
            mse_db = result["end_mse"] - reference["end_mse"]
            verdict = []
            if not result["dd_end"]:
                verdict.append("not in DD")
            if abs(gain_db) > 0.5:
                verdict.append(f"gain {gain_db:+.2f} dB")
            if mse_db > 1.0:
                verdict.append(f"MSE {mse_db:+.2f} dB")
            failures += bool(verdict)
            print(f"{name:9s} {label:12s} {result['start_gain']:6.3f} {result['start_mse']:7.2f} "
                  f"{str(result['dd_at']):>6s} {result['changes']:7d} {result['end_gain']:6.3f} "
                  f"{result['end_mse']:7.2f}  {', '.join(verdict) or 'pass'}", flush=True)
        for step_k in steps:
            start_gain, start_mse, end_gain, end_mse, rise, swing = forced_rd(
                cache, args.rd_blocks, step_k)
            good = rise <= 1.0 and swing <= 0.5
            failures += step_k == 10 and not good
            print(f"{name:9s} {f'RD k={step_k}':12s} {start_gain:6.3f} {start_mse:7.2f} "
                  f"{'-':>6s} {'-':>7s} {end_gain:6.3f} {end_mse:7.2f}  "
                  f"{args.rd_blocks} blocks, MSE rise {rise:.2f} dB, gain change {swing:.2f} dB, "
                  f"{'pass' if good else 'fail'}", flush=True)
        print(f"# {name}: float FFE {float(cache['float_snr']):.2f} dB, "
              f"{time.monotonic() - started:.0f} s", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
