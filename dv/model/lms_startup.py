import argparse
import os
import sys
import time
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import equalizer as eq  # noqa: E402
from model import firmware, float_rx, recon, stimulus, targets  # noqa: E402

LANES = 140
SYMBOLS = LANES // 2
SETTLE_BLOCKS = 400  # reconstruction blocks dropped before the cache
CARRIER_SHIFT_START = 3
CARRIER_SHIFT_RUN = 6
WINDOW = 100  # blocks per figure
ES = {16: 10.0, 64: 42.0}
BUILDS = {
    "2sps": {"low_cspr": False, "order": 16, "cspr_db": 10.0, "snr_db": 20.0, "rolloff": 0.1,
             "length_km": 0.0, "seed": 11},
    "low_cspr": {"low_cspr": True, "order": 16, "cspr_db": 6.0, "snr_db": 20.0, "rolloff": 0.1,
                 "length_km": 0.0, "seed": 12},
}
# The clean 40 km link of the tests in both builds, and a short link near the
# highest output SNR that the 8-bit ADC allows
QAM64_LINKS = {
    "64qam_40km": {"low_cspr": False, "order": 64, "cspr_db": 14.0, "snr_db": 30.0,
                   "rolloff": 0.01, "length_km": 40.0, "seed": 41},
    "64qam_40km_low_cspr": {"low_cspr": True, "order": 64, "cspr_db": 14.0, "snr_db": 30.0,
                            "rolloff": 0.01, "length_km": 40.0, "seed": 43},
    "64qam_2km": {"low_cspr": False, "order": 64, "cspr_db": 20.0, "snr_db": 40.0,
                  "rolloff": 0.01, "length_km": 2.0, "seed": 42},
}
LINKS = {**BUILDS, **QAM64_LINKS}
# label: scale of the float taps (0 for the reset taps), float output MSE in
# dB after random taps are added (a string: dB above the float FFE), delay in
# samples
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
    "10 dB above": (1.0, "10", 0.0),
    "delay T/4": (1.0, None, 0.5),
    "delay 3T/8": (1.0, None, 0.75),
    "false state": (0.7, -6.0, 0.0),
}
# Blocks in forced DD mode before the automatic rule takes over
FORCED_DD = {"false state": 1000}
QAM64_STARTS = ("float taps", "reset", "preload", "false state")
# The reset start writes only the order and NCO_FREQ, so the AGC starts from
# its reset gain and the run is longer.
RESET_BLOCKS = 12_000

# Convergence plateau on a 40 km 2-sps link at a fractional sampling phase
PLATEAU_KM = 40.0
PLATEAU_PHASE = 0.7
PLATEAU_BLOCKS = 6000
TRIAL_BLOCKS = 300  # frozen blocks per preload candidate
TARGET_BLOCK = 428  # the block that ends at symbol 30,000
ROLL_OFF_CORE = 0.225  # cycles per sample, (1 - roll-off)/4


# FFE INPUT CACHE
def reconstruct(codes, low_cspr, blocks, gain_set, nco_freq, reset=False):
    """FFE input blocks of the reconstruction model at the link settings, or
    with ``reset`` at the reset settings with only the NCO written, from the
    first valid block."""
    model = recon.Recon(LANES, low_cspr=low_cspr)
    front = "decim" if low_cspr else "nco"
    pending = recon.ReconConfig()
    if not reset:
        pending.agc.override = 1
        pending.agc.loop_shift = 8
        pending.agc.gain_set = gain_set
        pending.carrier.loop_shift = CARRIER_SHIFT_START
    pending.nco.freq = nco_freq
    settle = 0 if reset else SETTLE_BLOCKS
    words_i, words_q = [], []
    model.step(recon.Cycle(rst_n=0, pending=pending))
    cycle = 0
    while len(words_i) < blocks:
        apply = 0
        if cycle == 1:
            apply = 1
        elif cycle == SETTLE_BLOCKS // 2 and not reset:
            pending = pending.copy()
            pending.carrier.loop_shift = CARRIER_SHIFT_RUN
            apply = 1
        out = model.step(recon.Cycle(adc_valid=1, adc_data=codes[cycle], apply=apply,
                                     pending=pending))[front]
        cycle += 1
        if out.valid and cycle > settle:
            words_i.append(np.asarray(out.data[0], dtype=np.int64))
            words_q.append(np.asarray(out.data[1], dtype=np.int64))
    return np.array(words_i), np.array(words_q)


def build_cache(name, blocks, folder, length_km=0.0, phase=0.0, reset=False):
    """FFE input blocks and the float receiver's taps of a link, at its own
    length unless ``length_km`` is given (with its own seed and sampling
    phase). ``reset`` takes the reconstruction at its reset settings."""
    fibre = f"_{length_km:g}km_{phase:g}" if length_km else ""
    start = "_reset" if reset else ""
    path = os.path.join(folder, f"lms_startup_{name}{fibre}{start}_{blocks}.npz")
    if os.path.exists(path):
        return dict(np.load(path))
    build = LINKS[name]
    rng = np.random.default_rng(build["seed"] + (100 if length_km else 0))
    symbol_count = (blocks + SETTLE_BLOCKS + 200) * SYMBOLS
    config = stimulus.LinkConfig(order=build["order"], rolloff=build["rolloff"],
                                 cspr_db=build["cspr_db"], snr_db=build["snr_db"],
                                 length_km=length_km or build["length_km"])
    link = stimulus.make_link(rng, symbol_count, config)
    if length_km:
        delayed = targets.fractional_delay(link.intensity, phase)
        link.codes = stimulus.quantize(delayed, config.adc_scale, config.dark_level)
    word = stimulus.offset_word(link.offset_hz)
    gain_set = int(round(256 * 256 / np.mean(link.codes)))
    codes = stimulus.blocks(link.codes, LANES)
    x_i, x_q = reconstruct(codes, build["low_cspr"], blocks, gain_set, (-word) % (1 << 32), reset)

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
def start_taps(cache, scale, mse_db=None, delay=0.0, seed=3, order=16):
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
    if isinstance(mse_db, str):
        mse_db = float(mse_db) - float(cache["float_snr"])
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
    field_taps = np.sqrt(ES[order]) * taps / gain
    p = (decision - offset) % 2
    return field_taps, p, (p + offset - decision) // 2


def load_bank(model, field_taps, p):
    words = targets.tap_words(field_taps)
    for index, word in enumerate(words):
        model.bank.step(1, 0, 0, 0, None, eq.TapWrite(1, index, word), 0)
    model.bank.step(1, 0, 0, 0, None, eq.TapWrite(1, eq.TAP_INDEX_P, p), 0)
    model.bank.active = 1


# RUN
def running_k(out):
    """K of the long-span running means as firmware reads it."""
    z2, z4 = out.lms.z2_mean, out.lms.z4_mean
    return z4 * 2 ** 16 / z2 ** 2 if z2 else 0.0


def run(cache, field_taps, p, lag, blocks, lms=None, forced_dd=0, snapshots=None, order=16,
        lanes=None, models=None):
    """Drive the equalizer model with the cached FFE input blocks; per block
    the output, the sent symbols, the mode, the running MSE, W, K, and the
    block's own Pn and Qn. With ``forced_dd`` the first blocks run in forced
    DD mode. ``snapshots`` maps a block count to None and receives the active
    taps and p at it. ``lanes`` splits the input blocks in order. ``models``
    receives the equalizer model."""
    lanes = lanes or LANES
    model = eq.Equalizer(lanes)
    if models is not None:
        models.append(model)
    load_bank(model, field_taps, p)
    pending = eq.EqConfig()
    pending.ffe.bank_sel = 1
    pending.demap.qam64 = int(order == 64)
    if lms is not None:
        pending.lms = lms
    if forced_dd:
        pending.lms = replace(pending.lms, force_mode=eq.FORCE_DD)
    x_i, x_q = cache["x_i"].reshape(-1, lanes), cache["x_q"].reshape(-1, lanes)
    symbol_count = lanes // 2
    rows = []
    for block in range(x_i.shape[0]):
        apply = int(block == 0)
        if forced_dd and block == forced_dd:
            pending = pending.copy()
            pending.lms.force_mode = 0
            apply = 1
        out = model.step(eq.EqCycle(x_valid=1, x_i=x_i[block], x_q=x_q[block], pending=pending,
                                    x_apply=apply))
        cpr = out.cpr
        if cpr.valid:
            z = (cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE
            rows.append([cpr.block, z, None, out.lms.dd_mode, out.mse.mse, model.running,
                         running_k(out), eq.block_power(cpr.y_i, cpr.y_q, symbol_count),
                         eq.block_fourth(cpr.y_i, cpr.y_q, symbol_count, cpr.qam64)])
            if snapshots is not None and len(rows) in snapshots:
                bank = model.bank.active
                taps = (model.bank.acc_i[bank] + 1j * model.bank.acc_q[bank]) / 2 ** 22
                snapshots[len(rows)] = (taps, model.bank.p[bank])
        if len(rows) >= blocks:
            break

    # model cycles count from 0, so a block is named by its cache index
    symbols = np.sqrt(ES[order]) * cache["symbols"]
    if lag is None:
        tail = np.concatenate([row[1] for row in rows[-100:]])
        found, _ = targets.find_lag(tail, symbols)
        lag = found - symbol_count * rows[-100][0]
    for row in rows:
        start = symbol_count * row[0] + lag
        row[2] = symbols[start:start + symbol_count]
    return rows


def figures(rows, first, count, order=16):
    part = rows[first:first + count]
    z = np.concatenate([row[1] for row in part])
    reference = np.concatenate([row[2] for row in part])
    gain = abs(np.vdot(reference, z) / np.vdot(reference, reference))
    mse = np.mean(targets.data_mse(z[None, :], reference[None, :])) * ES[16] / ES[order]
    return gain, targets.db(mse)


def summary(rows, first=0, order=16):
    """Figures of a run; the DD entry and the mode changes count from block
    ``first`` (the end of a forced start)."""
    modes = np.array([row[3] for row in rows])
    entered = np.nonzero(modes[first:])[0] + first
    start_gain, start_mse = figures(rows, 0, WINDOW // 5, order)
    end_gain, end_mse = figures(rows, len(rows) - WINDOW, WINDOW, order)
    tail = modes[len(rows) - WINDOW:]
    return {"start_gain": start_gain, "start_mse": start_mse, "end_gain": end_gain,
            "end_mse": end_mse, "dd_at": int(entered[0]) if entered.size else None,
            "dd_end": bool(np.all(tail)), "changes": int(np.sum(np.abs(np.diff(modes[first:])))),
            "k_end": float(np.mean([row[6] for row in rows[len(rows) - WINDOW:]]))}


def forced_rd(cache, blocks, step_k):
    """Forced RD from the float taps: largest rise of the output MSE over
    its first window, and largest change of the output gain, in dB. The
    same rise with the taps frozen shows how much of it the windows of the
    link give by themselves."""
    field_taps, p, lag = start_taps(cache, 1.0)
    rises = []
    for freeze in (0, 1):
        rows = run(cache, field_taps, p, lag, blocks,
                   eq.LmsConfig(step_k=step_k, force_mode=eq.FORCE_RD, freeze=freeze))
        windows = [figures(rows, first, WINDOW)
                   for first in range(0, len(rows) - WINDOW + 1, WINDOW)]
        start_gain, start_mse = windows[0]
        rises.append(max(mse for _, mse in windows) - start_mse)
        if not freeze:
            swing = max(abs(targets.db(gain ** 2 / start_gain ** 2)) for gain, _ in windows)
            result = (start_gain, start_mse, windows[-1][0], windows[-1][1])
    return (*result, rises[0], swing, rises[1])


def use_lanes(lanes):
    """Run the equalizer at ``lanes`` on the 140-lane input blocks split in
    order; windows and forced blocks scale, so the symbol counts stay."""
    global LANES, SYMBOLS, WINDOW
    split = LANES // lanes
    if lanes * split != LANES:
        raise ValueError(f"{lanes} lanes do not divide {LANES}")
    LANES, SYMBOLS, WINDOW = lanes, lanes // 2, WINDOW * split
    return split


# PLATEAU
def response_split(preload, reference, x):
    """Where the difference of two tap vectors lies: the whole-sample delay
    of ``preload`` against ``reference``, and the output power of the rest in
    the core of the band, the roll-off and out of band, with the input
    spectrum of ``x``, relative to Es."""
    size = 512
    window = np.hanning(size)
    spectrum = np.mean([np.abs(np.fft.fft(window * x[first:first + size])) ** 2
                        for first in range(0, x.size - size, size // 2)], axis=0)
    spectrum *= np.mean(np.abs(x) ** 2) / np.mean(spectrum)
    frequency = np.fft.fftfreq(size)
    basis = np.exp(-2j * np.pi * np.outer(frequency, np.arange(eq.TAPS)))
    (taps_p, p_p), (taps_r, p_r) = preload, reference
    ours = (basis @ taps_p) * np.exp(2j * np.pi * frequency * p_p)
    theirs = (basis @ taps_r) * np.exp(2j * np.pi * frequency * p_r)
    band = np.abs(frequency) <= firmware.SIGNAL_EDGE
    best = None
    for shift in range(-4, 5):
        moved = theirs * np.exp(-2j * np.pi * frequency * shift)
        gain = np.sum(np.conj(moved) * ours * spectrum * band) / np.sum(
            np.abs(moved) ** 2 * spectrum * band)
        error = np.abs(ours - gain * moved) ** 2 * spectrum / size / 10.0
        if best is None or np.sum(error * band) < np.sum(best[1] * band):
            best = (shift, error)
    shift, error = best
    core = np.abs(frequency) <= ROLL_OFF_CORE
    offsets = np.arange(eq.TAPS) - eq.CENTRE
    centre = [np.sum(offsets * np.abs(taps) ** 2) / np.sum(np.abs(taps) ** 2) - p
              for taps, p in (preload, reference)]
    roll_off = band & ~core
    return {"shift": shift, "core": np.sum(error * core), "roll-off": np.sum(error * roll_off),
            "out": np.sum(error * ~band), "centre": centre,
            "roll-off power": np.sum(spectrum * roll_off) / np.sum(spectrum)}


def plateau(folder):
    """The K-ranked firmware preload against the least-squares taps on a
    40 km 2-sps link at k = 10, and where their tap difference lies."""
    cache = build_cache("2sps", PLATEAU_BLOCKS + 200, folder, PLATEAU_KM, PLATEAU_PHASE)
    gain = firmware.preload_gain(BUILDS["2sps"]["cspr_db"])
    readings = []
    candidates = firmware.preload_candidates(PLATEAU_KM, gain)
    for label, taps, p in candidates:
        rows = run(cache, taps, p, 0, TRIAL_BLOCKS, eq.LmsConfig(freeze=1))
        tail = rows[-50:]
        readings.append((np.mean([row[6] for row in tail]), np.mean([row[4] for row in tail])))
        print(f"preload {label}: K {readings[-1][0]:.3f}, MSE register "
              f"{targets.db(readings[-1][1] / 65536):.1f} dB", flush=True)
    label, taps, p = candidates[int(np.argmin([reading[0] for reading in readings]))]
    field_taps, float_p, lag = start_taps(cache, 1.0)
    runs = {}
    for name, start, start_p, start_lag in (("preload", taps, p, None),
                                            ("least squares", field_taps, float_p, lag)):
        snapshots = {TARGET_BLOCK: None, PLATEAU_BLOCKS: None}
        runs[name] = (run(cache, start, start_p, start_lag, PLATEAU_BLOCKS, snapshots=snapshots),
                      snapshots)
    print(f"best preload {label}; output MSE in dB, preload and least-squares start")
    for first in (0, 200, TARGET_BLOCK - 50, 1000, 2000, 4000, PLATEAU_BLOCKS - 100):
        count = 50 if first < 1000 else 100
        mse = [figures(runs[name][0], first, count)[1] for name in runs]
        print(f"blocks {first}..{first + count - 1}: {mse[0]:.2f} {mse[1]:.2f}, "
              f"{mse[0] - mse[1]:+.2f} dB", flush=True)
    x = (cache["x_i"][-200:] + 1j * cache["x_q"][-200:]).ravel() / targets.FIELD_SCALE
    for block in (TARGET_BLOCK, PLATEAU_BLOCKS):
        split = response_split(runs["preload"][1][block], runs["least squares"][1][block], x)
        print(f"taps at block {block}: preload {split['shift']:+d} samples from the least-squares "
              f"start, centre of mass {split['centre'][0]:+.2f} and {split['centre'][1]:+.2f}; "
              f"difference in Es: core {split['core']:.4f}, roll-off {split['roll-off']:.4f} "
              f"(input power share {split['roll-off power']:.3f}), out of band {split['out']:.4f}")


# 64-QAM START-UP
def preload(cache, order, length_km, cspr_db):
    """Firmware preload for the link's length: the candidate with the lowest
    running K after TRIAL_BLOCKS blocks with the LMS frozen."""
    gain = firmware.preload_gain(cspr_db) * np.sqrt(ES[order] / ES[16])
    best = None
    for label, taps, p in firmware.preload_candidates(length_km, gain):
        rows = run(cache, taps, p, 0, TRIAL_BLOCKS * 140 // LANES, eq.LmsConfig(freeze=1),
                   order=order)
        reading = float(np.mean([row[6] for row in rows[-50:]]))
        if best is None or reading < best[0]:
            best = (reading, label, taps, p)
    return best


def qam64_start(name, label, cache, folder, split):
    """Taps, window phase, lag, cache, blocks and forced DD blocks of a
    64-QAM start."""
    link = QAM64_LINKS[name]
    if label == "reset":
        source = build_cache(name, RESET_BLOCKS + 200, folder, reset=True)
        if split > 1:
            source = dict(source, x_i=source["x_i"].reshape(-1, LANES),
                          x_q=source["x_q"].reshape(-1, LANES))
        return (*start_taps(source, 0.0, order=64), source, RESET_BLOCKS * split, 0, "")
    if label == "preload":
        reading, which, taps, p = preload(cache, 64, link["length_km"], link["cspr_db"])
        return taps, p, None, cache, None, 0, f" ({which}, K {reading:.3f} frozen)"
    if label == "false state":
        return (*start_taps(cache, *STARTS[label][:2], order=64), cache, None,
                FORCED_DD[label] * split, "")
    return (*start_taps(cache, 1.0, order=64), cache, None, 0, "")


def verdict(result, reference):
    """Study criteria against the first row: DD mode over the last window,
    gain within 0.5 dB and MSE no more than 1 dB above."""
    gain_db = targets.db(result["end_gain"] ** 2 / reference["end_gain"] ** 2)
    mse_db = result["end_mse"] - reference["end_mse"]
    failed = []
    if not result["dd_end"]:
        failed.append("not held in DD")
    if abs(gain_db) > 0.5:
        failed.append(f"gain {gain_db:+.2f} dB")
    if mse_db > 1.0:
        failed.append(f"MSE {mse_db:+.2f} dB")
    return failed


def print_row(name, label, result, failed, note=""):
    print(f"{name:19s} {label:12s} {result['start_gain']:6.3f} {result['start_mse']:7.2f} "
          f"{str(result['dd_at']):>6s} {result['changes']:7d} {result['end_gain']:6.3f} "
          f"{result['end_mse']:7.2f} {result['k_end']:5.3f}  "
          f"{', '.join(failed) or 'pass'}{note}", flush=True)


# K SPREAD
SPREAD_SKIP = 1000  # blocks of the healthy run left out, at 140 lanes
SPREAD_LANES = (140, 14)
FALSE_BLOCKS = 3000  # forced DD blocks of the false state, at 140 lanes
FALSE_WINDOWS = ((200, 1000), (1000, 2000), (2000, 3000))
SPAN_EXTRAS = {16: (0,), 64: (0, 1, 2)}


def replay_k(pn, qn, shift):
    """K after each block of running means with shift ``shift`` fed with the
    blocks' Pn and Qn, formed as the mode switch forms it."""
    a2 = a4 = 0
    k = np.empty(len(pn))
    for index, (power, fourth) in enumerate(zip(pn, qn)):
        a2 = eq.running_mean(a2, int(power), shift, index > 0)
        a4 = eq.running_mean(a4, int(fourth), shift, index > 0)
        stats = eq.k_stats(a2, a4, shift, True, True)
        k[index] = (stats.x4 << 16) / stats.y / 256 if stats.y else np.nan
    return k


def k_spread(pn, qn, shift):
    """K of the blocks' mean Pn and Qn and the SD of a span's K, taking the
    blocks as independent: the running mean weights the variance of the
    linearized K by 1/(2^(n+1) - 1)."""
    power = np.asarray(pn, dtype=float) / 2 ** 14
    fourth = np.asarray(qn, dtype=float) / 2 ** 6
    mean_p, mean_q = power.mean(), fourth.mean()
    linear = fourth / mean_p ** 2 - 2 * mean_q * power / mean_p ** 3
    return mean_q / mean_p ** 2, float(np.sqrt(linear.var() / (2 ** (shift + 1) - 1)))


def spread_runs(cache, order, blocks):
    """Per lane count, Pn, Qn and mode of the float taps' run and of the
    false state held in forced DD."""
    runs = {}
    for lanes in SPREAD_LANES:
        split = 140 // lanes
        taps, p, lag = start_taps(cache, 1.0, order=order)
        healthy = run(cache, taps, p, lag, blocks * split, order=order, lanes=lanes)
        taps, p, lag = start_taps(cache, *STARTS["false state"][:2], order=order)
        false = run(cache, taps, p, lag, FALSE_BLOCKS * split, order=order, lanes=lanes,
                    lms=eq.LmsConfig(force_mode=eq.FORCE_DD))
        runs[lanes] = (healthy, false)
    return runs


def spread_report(name, order, runs):
    """Gaps in SD of each span between the K of the healthy run and the
    thresholds, and between the thresholds and the false state's K. Returns
    the smallest gap at the model's own spans."""
    settings = eq.LmsConfig()
    if order == 64:
        enter, exit_ = settings.k64_enter / 256, settings.k64_exit / 256
    else:
        enter, exit_ = settings.k16_enter / 256, settings.k16_exit / 256
    smallest = np.inf
    for lanes, (healthy, false) in runs.items():
        split = 140 // lanes
        symbols = lanes // 2
        for extra in SPAN_EXTRAS[order]:
            long_shift = eq.span_shift(eq.LONG_SPAN, symbols) + extra
            short_shift = eq.span_shift(eq.SHORT_SPAN, symbols) + extra
            own = extra == (eq.E64 if order == 64 else 0)
            tag = f", E64 = {extra}{' (model)' if own and order == 64 else ''}" if order == 64 else ""
            print(f"K spread {name}, {lanes} lanes{tag}: NL {long_shift}, NS {short_shift}; "
                  f"ENTER {enter:.4f}, EXIT {exit_:.4f}")
            pn = [row[7] for row in healthy[SPREAD_SKIP * split:]]
            qn = [row[8] for row in healthy[SPREAD_SKIP * split:]]
            k, sd_long = k_spread(pn, qn, long_shift)
            _, sd_short = k_spread(pn, qn, short_shift)
            replayed = [float(np.nanstd(replay_k(pn, qn, shift)[4 << shift:]))
                        for shift in (long_shift, short_shift)]
            modes = [row[3] for row in healthy]
            gaps = ((enter - k) / sd_short, (exit_ - k) / sd_long)
            smallest = min(smallest, *gaps) if own else smallest
            print(f"  healthy {len(pn)} blocks: K {k:.4f}, SD short {sd_short:.4f} (replayed "
                  f"{replayed[1]:.4f}), long {sd_long:.4f} ({replayed[0]:.4f}), mode changes "
                  f"{int(np.sum(np.abs(np.diff(modes))))}; ENTER - K {gaps[0]:.1f} SD short, "
                  f"EXIT - K {gaps[1]:.1f} SD long", flush=True)
            for first, last in FALSE_WINDOWS:
                part = false[first * split:last * split]
                pn = [row[7] for row in part]
                qn = [row[8] for row in part]
                k, sd_long = k_spread(pn, qn, long_shift)
                _, sd_short = k_spread(pn, qn, short_shift)
                power = np.mean(pn) / 2 ** 14 / ES[order]
                gaps = ((k - enter) / sd_short, (k - exit_) / sd_long)
                smallest = min(smallest, *gaps) if own else smallest
                print(f"  false state, forced DD blocks {first}-{last}: K {k:.4f} at {power:.2f} "
                      f"Es, SD short {sd_short:.4f}, long {sd_long:.4f}; K - ENTER {gaps[0]:.1f} "
                      f"SD short, K - EXIT {gaps[1]:.1f} SD long", flush=True)
    return smallest


def main():
    parser = argparse.ArgumentParser(description="LMS start-up study on the reference links "
                                     "and the 64-QAM links")
    parser.add_argument("--build", default="build/lmsmodel")
    parser.add_argument("--blocks", type=int, default=4000)
    parser.add_argument("--rd-blocks", type=int, default=8000)
    parser.add_argument("--rd-steps", default="10,6")
    parser.add_argument("--links", default=",".join(LINKS))
    parser.add_argument("--starts", default=",".join(list(STARTS) + list(QAM64_STARTS[1:3])))
    parser.add_argument("--spread-blocks", type=int, default=8000,
                        help="blocks of the K spread runs from the float taps, 0 to skip them")
    parser.add_argument("--plateau", action="store_true",
                        help="run the 40 km convergence plateau study instead")
    parser.add_argument("--lanes", type=int, default=LANES,
                        help="equalizer lanes; the 140-lane blocks are split, blocks count at 140")
    args = parser.parse_args()
    if args.plateau:
        plateau(args.build)
        return 0
    split = use_lanes(args.lanes)

    # The demapper output is not used here, so it is skipped for speed
    eq.demap_block = lambda *_: (0, None)

    steps = [int(step) for step in args.rd_steps.split(",") if step]
    total = max([args.blocks, args.spread_blocks] + [args.rd_blocks] * bool(steps)) + 200
    chosen = args.starts.split(",")
    names = args.links.split(",")
    failures = 0
    print(f"Start-up at the reset settings, {LANES} lanes, {args.blocks * split} blocks "
          f"({RESET_BLOCKS * split} from reset in 64-QAM); gain and MSE over the first "
          f"{WINDOW // 5} and the last {WINDOW} blocks")
    print(f"{'link':19s} {'start':12s} {'gain':>6s} {'MSE dB':>7s} {'DD at':>6s} {'changes':>7s} "
          f"{'gain':>6s} {'MSE dB':>7s} {'K':>5s}  result")
    caches = {}
    for name in names:
        started = time.monotonic()
        order = LINKS[name]["order"]
        cache = build_cache(name, total, args.build)
        caches[name] = cache
        if split > 1:
            cache = dict(cache, x_i=cache["x_i"].reshape(-1, LANES),
                         x_q=cache["x_q"].reshape(-1, LANES))
        reference = None
        labels = STARTS if order == 16 else QAM64_STARTS
        for label in labels:
            if label not in chosen and label != "float taps":
                continue
            if order == 16:
                field_taps, p, lag = start_taps(cache, *STARTS[label])
                source, blocks, note = cache, None, ""
                forced = FORCED_DD.get(label, 0) * split
            else:
                field_taps, p, lag, source, blocks, forced, note = qam64_start(
                    name, label, cache, args.build, split)
            result = summary(run(source, field_taps, p, lag, blocks or args.blocks * split,
                                 forced_dd=forced, order=order), forced, order)
            if reference is None:
                reference = result
            failed = verdict(result, reference)
            failures += bool(failed)
            print_row(name, label, result, failed, note)
        for step_k in steps if order == 16 else ():
            start_gain, start_mse, end_gain, end_mse, rise, swing, frozen = forced_rd(
                cache, args.rd_blocks * split, step_k)
            good = rise <= 1.0 and swing <= 0.5
            failures += step_k == 10 and not good
            print(f"{name:19s} {f'RD k={step_k}':12s} {start_gain:6.3f} {start_mse:7.2f} "
                  f"{'-':>6s} {'-':>7s} {end_gain:6.3f} {end_mse:7.2f}  "
                  f"{args.rd_blocks * split} blocks, MSE rise {rise:.2f} dB (frozen taps {frozen:.2f} dB), "
                  f"gain change {swing:.2f} dB, "
                  f"{'pass' if good else 'fail'}", flush=True)
        print(f"# {name}: float FFE {float(cache['float_snr']):.2f} dB, "
              f"{time.monotonic() - started:.0f} s", flush=True)

    # K SPREAD
    if args.spread_blocks and split == 1:
        print(f"K spread: float taps for {args.spread_blocks} blocks, the first {SPREAD_SKIP} left "
              f"out, and the false state held in forced DD for {FALSE_BLOCKS} blocks (block counts "
              f"at 140 lanes, the same symbols at 14); SD of each span's K from the blocks' Pn and "
              f"Qn, and as replayed through the running means")
        smallest = {}
        for name in names:
            order = LINKS[name]["order"]
            runs = spread_runs(caches[name], order, args.spread_blocks)
            smallest[name] = spread_report(name, order, runs)
        print("K spread, smallest gap at the model's spans: " + ", ".join(
            f"{name} {gap:.1f} SD" for name, gap in smallest.items()))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
