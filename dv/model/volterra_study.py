import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import float_rx, stimulus, targets  # noqa: E402

LANES = 140
SNR_DB = 20.0
DELAYS = range(6, 20)

# Release accuracy links of make targets (test_accuracy with the suite seeds
# 41 and 47 plus one): float SNR with the LMS frozen at the float taps and
# adapting, as the measured results give them.
RELEASE = {
    "2sps": {"low_cspr": False, "cspr_db": 10.0, "seed": 42, "floor": 1e-6,
             "frozen": 11.41, "adapting": 11.56},
    "low_cspr": {"low_cspr": True, "cspr_db": 6.0, "seed": 48, "floor": None,
                 "frozen": 9.69, "adapting": 9.77},
}
RELEASE_SYMBOLS = 260_000
RELEASE_TRAIN = (100, 60_000)
# The test probes 600 blocks frozen from about 740 cycles after the start,
# waits about 710 cycles and probes 1,000 blocks adapting. The first symbol is
# not known exactly, so the figures are given over a range of lags.
RELEASE_LAGS = range(48_000, 56_001, 2_000)
FROZEN_SYMBOLS = 600 * 70
ADAPT_GAP = 710 * 70
ADAPT_SYMBOLS = 1_000 * 70
# Reference-floor rows of make targets (test_reference_floor, seed 41 plus
# five): the 63-tap Hilbert row at 10 dB CSPR and the low-CSPR row at 6 dB
# with the floor at its reset value. Shown, not checked, because the measured
# results give them to 0.1 dB from a run whose seed they do not name.
FLOOR_SEED = 46
FLOOR_RELEASE = {"2sps": (10.0, 11.6, 1e-6), "low_cspr": (6.0, 9.8, None)}

# Links of the plan's table with its SNRs for FFE alone, V_MEM = 5 and 7
LINKS = (
    ("2sps", 10.0, 0.0, (11.78, 12.11, 12.17)),
    ("2sps", 10.0, 40.0, (11.26, 11.49, 11.60)),
    ("2sps", 8.0, 0.0, (9.72, 10.62, 10.78)),
    ("2sps", 8.0, 40.0, (9.27, 9.98, 10.15)),
    ("2sps", 6.0, 40.0, (7.47, 8.25, 8.57)),
    ("low_cspr", 6.0, 0.0, (9.88, 10.69, 10.90)),
    ("low_cspr", 6.0, 40.0, (9.44, 9.67, 9.83)),
    ("low_cspr", 4.0, 40.0, (7.74, 7.99, 8.17)),
)
MEMORIES = (3, 5, 7)
VARIANTS = (("rotated, mean", True, True), ("rotated", True, False),
            ("mean", False, True), ("plain", False, False))
PLAN_TOLERANCE_DB = 0.3
KERNEL_DELAYS = 2  # decision delays each side of the FFE's best that the kernel fits try

# Fixed point of the kernel (see the Study section of the kernel notes)
FIELD_FRAC = 7
TAP_FRAC = 6
SOFT_SHIFT = 6
FIXED = {"product_frac": 9, "product_w": 12, "coef_frac": 6, "coef_w": 12, "sum_frac": 5,
         "sum_w": 10, "table_frac": 8, "phase_w": 12, "mean_shift": 6, "mean_lag": 3}
MEAN_LANES = float_rx.MEAN_LANES
FIXED_BUDGET_DB = 0.1
SWEEP = (
    ("chosen", {}),
    ("u LSB 2^-8, 11 bits", {"product_frac": 8, "product_w": 11}),
    ("u LSB 2^-10, 13 bits", {"product_frac": 10, "product_w": 13}),
    ("h LSB 2^-5", {"coef_frac": 5}),
    ("h LSB 2^-7", {"coef_frac": 7}),
    ("V 2^-3, R 1.0 = 1024", {"sum_frac": 3, "sum_w": 8, "table_frac": 10}),
    ("V 2^-4, R 1.0 = 512", {"sum_frac": 4, "sum_w": 9, "table_frac": 9}),
    ("V 2^-6, R 1.0 = 128", {"sum_frac": 6, "sum_w": 11, "table_frac": 7}),
    ("mean shift 4", {"mean_shift": 4}),
    ("mean shift 8", {"mean_shift": 8}),
    ("means 1 block late", {"mean_lag": 1}),
    ("means 8 blocks late", {"mean_lag": 8}),
)
SWEEP_LINKS = (2, 5)

# Loop gains: linear w += 2^-k B G/(ERR P), kernel h += 2^-kv BV G/(ERR P^2)
B_LINEAR = 2.0
B_KERNEL = 0.5
STEPS = range(6, 17)
KV_RESET = 8
CONVERGENCE_SYMBOLS = 30_000
CONVERGENCE_K = 10
REACH_SHARE = 0.9
REACH_BLOCKS = 20_000


# LINKS AND RECEIVERS
def receiver(codes, word, low_cspr, floor=None):
    """Float receiver of a build on ADC codes: the release's Hilbert design and
    half-band filters, the log floor at its reset value unless given."""
    floor = targets.LOG_FLOOR_RESET if floor is None else floor
    fir = targets.hilbert_firs()["least-squares 63"]
    intensity = targets.float_intensity(codes)
    if low_cspr:
        interpolator, decimator = targets.upsampler_filters()
        return float_rx.receive_upsampled(intensity, word, interpolator, decimator, floor=floor,
                                          fir=fir)["baseband"]
    return float_rx.receive(intensity, word, floor=floor, fir=fir)["baseband"]


def make_link(seed, symbols, low_cspr, cspr_db, length_km=0.0):
    config = stimulus.LinkConfig(cspr_db=cspr_db, snr_db=SNR_DB, length_km=length_km)
    link = stimulus.make_link(np.random.default_rng(seed), symbols, config)
    word = stimulus.offset_word(link.offset_hz)
    return link, word, receiver(link.codes, word, low_cspr)


def snr_db(z, reference):
    return targets.gain_snr_db(z, reference)


# RELEASE FIGURES
def release_check(say):
    rows = []
    for name, release in RELEASE.items():
        config = stimulus.LinkConfig(cspr_db=release["cspr_db"], snr_db=SNR_DB)
        link = stimulus.make_link(np.random.default_rng(release["seed"]), RELEASE_SYMBOLS, config)
        word = stimulus.offset_word(link.offset_hz)
        floors = {"release": release["floor"], "reset": None}
        for floor_name, floor in floors.items():
            if floor_name == "reset" and release["floor"] is None:
                continue
            baseband = receiver(link.codes, word, release["low_cspr"], floor)
            _, delay, taps = targets.best_float_ffe(baseband, link.symbols, *RELEASE_TRAIN)
            figures = {"frozen": [], "adapting": []}
            for lag in RELEASE_LAGS:
                for label, start, count in (("frozen", lag, FROZEN_SYMBOLS),
                                            ("adapting", lag + FROZEN_SYMBOLS + ADAPT_GAP,
                                             ADAPT_SYMBOLS)):
                    z = targets.window_matrix(baseband, start, count, delay) @ taps
                    figures[label].append(snr_db(z, link.symbols[start:start + count]))
            for label, values in figures.items():
                middle = values[len(values) // 2]
                miss = abs(middle - release[label])
                checked = floor_name == "release"
                rows.append({"build": name, "floor": floor_name, "segment": label,
                             "release": release[label], "middle": middle,
                             "low": min(values), "high": max(values),
                             "difference": middle - release[label],
                             "checked": checked, "pass": (miss <= 0.1) or not checked})
                verdict = ("PASS" if rows[-1]["pass"] else "MISS") if checked else "not checked"
                say(f"{name:9s} floor {floor_name:7s} {label:9s} release {release[label]:6.2f} "
                    f"float {middle:6.2f} ({min(values):.2f} to {max(values):.2f} over the lags) "
                    f"{verdict}")

    # reference-floor rows on the study's receiver
    for name, (cspr_db, release_snr, floor) in FLOOR_RELEASE.items():
        low_cspr = name == "low_cspr"
        config = stimulus.LinkConfig(cspr_db=cspr_db, snr_db=SNR_DB)
        link = stimulus.make_link(np.random.default_rng(FLOOR_SEED), 30_000, config)
        word = stimulus.offset_word(link.offset_hz)
        baseband = receiver(link.codes, word, low_cspr, floor)
        snr = targets.ffe_figures(baseband, link.symbols)[0]
        rows.append({"build": name, "floor": "release" if floor else "reset",
                     "segment": "reference floor", "release": release_snr, "middle": snr,
                     "low": snr, "high": snr, "difference": snr - release_snr, "checked": False,
                     "pass": True})
        say(f"{name:9s} reference-floor row, {cspr_db:g} dB CSPR: release {release_snr:.1f}, "
            f"float {snr:.2f} (not checked)")
    return rows


# LINK TABLE
def fit(baseband, symbols, word, delay, train, test, memory=None, rotate=True, subtract=True):
    """Training and test SNR of the least-squares FFE at one decision delay,
    with a kernel unless memory is None, and the taps and coefficients."""
    kernel = float_rx.FloatKernel(word=word, memory=memory or 5, rotate=rotate,
                                  subtract=subtract, lanes=LANES)
    if memory is None:
        taps = targets.train_ffe(baseband, symbols, delay, *train)
        coefficients = None
    else:
        taps, coefficients = kernel.train(baseband, symbols, delay, *train)
    figures = []
    for first, count in (train, test):
        z = kernel.output(baseband, first, count, delay, taps, coefficients)
        figures.append(snr_db(z, symbols[first:first + count]))
    return figures[0], figures[1], taps, coefficients


def best_fit(baseband, symbols, word, delays, train, test, memory=None):
    """Test SNR and decision delay of the rotated, centred kernel at the
    delay with the best training SNR."""
    fits = {delay: fit(baseband, symbols, word, delay, train, test, memory)[:2]
            for delay in delays}
    best = max(fits, key=lambda delay: fits[delay][0])
    return fits[best][1], best


def link_table(seeds, train_symbols, test_symbols, say):
    rows = []
    train = (100, train_symbols)
    test = (200 + train_symbols, test_symbols)
    total = test[0] + test_symbols + 100
    for index, (build, cspr_db, length_km, plan) in enumerate(LINKS):
        results = []
        for seed in seeds:
            link, word, baseband = make_link(seed * 100 + index, total, build == "low_cspr",
                                             cspr_db, length_km)
            symbols = np.sqrt(10.0) * link.symbols
            _, delay, _ = targets.best_float_ffe(baseband, symbols, *train, delays=DELAYS)
            figures = {"ffe": fit(baseband, symbols, word, delay, train, test)[1]}
            for label, rotate, subtract in VARIANTS:
                for memory in MEMORIES:
                    figures[f"{label}|{memory}"] = fit(baseband, symbols, word, delay, train, test,
                                                       memory, rotate, subtract)[1]
            near = range(delay - KERNEL_DELAYS, delay + KERNEL_DELAYS + 1)
            moved, moved_delay = best_fit(baseband, symbols, word, near, train, test, 5)
            figures["moved"] = moved
            figures["moved_ffe"] = fit(baseband, symbols, word, moved_delay, train, test)[1]
            figures["shift"] = moved_delay - delay
            results.append(figures)
        mean = {key: float(np.mean([figures[key] for figures in results])) for key in results[0]}
        row = {"build": build, "cspr_db": cspr_db, "length_km": length_km, "plan": plan,
               "ffe": mean["ffe"], "snr": mean, "seeds": results}
        ours = (mean["ffe"], mean["rotated, mean|5"], mean["rotated, mean|7"])
        row["plan_difference"] = [a - b for a, b in zip(ours, plan)]
        rows.append(row)
        gains = "  ".join(
            f"{label}: " + "/".join(f"{mean[f'{label}|{memory}'] - mean['ffe']:+.2f}"
                                    for memory in MEMORIES)
            for label, _, _ in VARIANTS)
        say(f"{build:9s} {cspr_db:4.0f} dB {length_km:3.0f} km  FFE {mean['ffe']:6.2f} "
            f"V3 {mean['rotated, mean|3']:6.2f} V5 {ours[1]:6.2f} V7 {ours[2]:6.2f}  "
            f"plan {plan[0]:.2f}/{plan[1]:.2f}/{plan[2]:.2f}  gains V3/V5/V7 {gains}  "
            f"V5 at its own best delay {mean['moved']:.2f} (FFE there {mean['moved_ffe']:.2f})")
        for seed, figures in zip(seeds, results):
            say(f"    link {seed}: FFE {figures['ffe']:.2f}, V5 {figures['rotated, mean|5']:.2f}, "
                f"V5 {figures['moved']:.2f} with the delay moved by {figures['shift']:+d}")
    return rows


# FIXED-POINT KERNEL
def field_codes(baseband):
    """Float baseband as FFE input codes, signed 3.7 with saturation."""
    scale = 2 ** FIELD_FRAC
    i = np.clip(np.round(baseband.real * scale), -512, 511).astype(np.int64)
    q = np.clip(np.round(baseband.imag * scale), -512, 511).astype(np.int64)
    return i, q


def saturate(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def round_shift(value, shift):
    """Round half up by an arithmetic shift."""
    return (value + (1 << (shift - 1))) >> shift


def fixed_means(i, q, memory, shift, lag):
    """Per block the running means of the exact lag products (LSB 2^-14), I
    and Q, as the block ``lag`` blocks earlier left them, and zero before
    the first block has counted."""
    count = i.size // LANES
    later = np.arange(count)[:, None] * LANES + np.asarray(MEAN_LANES)[None, :]
    sums_i = np.stack([np.sum(i[later - d] * i[later] + q[later - d] * q[later], axis=1)
                       for d in range(memory)], axis=1)
    sums_q = np.stack([np.sum(q[later - d] * i[later] - i[later - d] * q[later], axis=1)
                       for d in range(memory)], axis=1)
    means = np.zeros((count, 2, memory), dtype=np.int64)
    accumulator = np.stack([sums_i[0], sums_q[0]]) << shift
    for block in range(count):
        if block:
            update = np.stack([sums_i[block], sums_q[block]])
            accumulator = accumulator - round_shift(accumulator, shift) + update
        means[block] = round_shift(accumulator, shift + 2)
    return np.concatenate([np.zeros_like(means[:lag]), means[:-lag]])


def fixed_kernel(i, q, first, count, delay, word, coef_i, coef_q, settings, memory=5):
    """Kernel term K per symbol in units of 2^-13 (the FFE sum LSB), and the
    saturation counts of the centred products and the kernel sum."""
    s = settings
    pairs = np.array(float_rx.kernel_pairs(memory))
    centre = 2 * np.arange(first, first + count) + delay - float_rx.CENTRE_TAP
    early = centre[:, None] + pairs[None, :, 0]
    late = centre[:, None] + pairs[None, :, 1]
    product_i = i[early] * i[late] + q[early] * q[late]
    product_q = q[early] * i[late] - i[early] * q[late]

    # centred products, one rounding
    means = fixed_means(i, q, memory, s["mean_shift"], s["mean_lag"])
    block = np.clip((centre + float_rx.CENTRE_TAP) // LANES, 0, means.shape[0] - 1)
    lag = pairs[:, 1] - pairs[:, 0]
    drop = 2 * FIELD_FRAC - s["product_frac"]
    raw_i = round_shift(product_i - means[block][:, 0, :][:, lag], drop)
    raw_q = round_shift(product_q - means[block][:, 1, :][:, lag], drop)
    u_i = saturate(raw_i, s["product_w"])
    u_q = saturate(raw_q, s["product_w"])
    product_saturated = int(np.sum(u_i != raw_i) + np.sum(u_q != raw_q))

    # exact sum of the complex products, one rounding
    sum_i = u_i @ coef_i - u_q @ coef_q
    sum_q = u_q @ coef_i + u_i @ coef_q
    drop = s["product_frac"] + s["coef_frac"] - s["sum_frac"]
    raw_i = round_shift(sum_i, drop)
    raw_q = round_shift(sum_q, drop)
    v_i = saturate(raw_i, s["sum_w"])
    v_q = saturate(raw_q, s["sum_w"])
    sum_saturated = int(np.sum(v_i != raw_i) + np.sum(v_q != raw_q))

    # rotation by the table at the NCO's phase resolution
    turns = float_rx.sample_phase(i.size, word)[centre] / (2 * np.pi)
    steps = 1 << s["phase_w"]
    phase = np.floor(turns * steps + 0.5).astype(np.int64) % steps
    angle = 2 * np.pi * phase / steps
    cos = np.round(np.cos(angle) * 2 ** s["table_frac"]).astype(np.int64)
    sin = np.round(np.sin(angle) * 2 ** s["table_frac"]).astype(np.int64)
    k_i = v_i * cos - v_q * sin
    k_q = v_q * cos + v_i * sin
    align = s["sum_frac"] + s["table_frac"] - (FIELD_FRAC + TAP_FRAC)
    if align >= 0:
        k_i, k_q = k_i >> align, k_q >> align
    else:
        k_i, k_q = k_i << -align, k_q << -align
    largest = int(np.max(np.abs(np.concatenate([v_i, v_q]))))
    return k_i, k_q, product_saturated, sum_saturated, largest


def fixed_ffe(i, q, first, count, delay, tap_c, tap_d):
    """Exact FFE sums RE and IM in units of 2^-13."""
    window_i = targets.window_matrix(i, first, count, delay)
    window_q = targets.window_matrix(q, first, count, delay)
    return window_i @ tap_c - window_q @ tap_d, window_q @ tap_c + window_i @ tap_d


def soft_symbols(re, im):
    half = 1 << (SOFT_SHIFT - 1)
    y_i = saturate((re + half) >> SOFT_SHIFT, 12)
    y_q = saturate((im + half) >> SOFT_SHIFT, 12)
    return (y_i + 1j * y_q) / 2 ** FIELD_FRAC


def quantize(values, frac, width):
    scale = 2 ** frac
    return (saturate(np.round(values.real * scale).astype(np.int64), width),
            saturate(np.round(values.imag * scale).astype(np.int64), width))


def fixed_point(seed, train_symbols, test_symbols, say, sweep=True):
    rows = []
    train = (100, train_symbols)
    test = (200 + train_symbols, test_symbols)
    total = test[0] + test_symbols + 100
    for index, (build, cspr_db, length_km, _) in enumerate(LINKS):
        link, word, baseband = make_link(seed * 100 + index, total, build == "low_cspr",
                                         cspr_db, length_km)
        symbols = np.sqrt(10.0) * link.symbols
        reference = symbols[test[0]:test[0] + test[1]]
        _, delay, _ = targets.best_float_ffe(baseband, symbols, *train, delays=DELAYS)
        float_alone = fit(baseband, symbols, word, delay, train, test)[1]
        float_kernel = fit(baseband, symbols, word, delay, train, test, 5)[1]

        # taps trained on the FFE input codes
        i, q = field_codes(baseband)
        codes = (i + 1j * q) / 2 ** FIELD_FRAC
        kernel = float_rx.FloatKernel(word=word, lanes=LANES)
        taps_alone = targets.train_ffe(codes, symbols, delay, *train)
        taps, coefficients = kernel.train(codes, symbols, delay, *train)
        alone_c, alone_d = quantize(taps_alone, TAP_FRAC, 12)
        tap_c, tap_d = quantize(taps, TAP_FRAC, 12)
        re, im = fixed_ffe(i, q, *test, delay, alone_c, alone_d)
        fixed_alone = snr_db(soft_symbols(re, im), reference)
        re, im = fixed_ffe(i, q, *test, delay, tap_c, tap_d)
        variants = SWEEP if sweep and index in SWEEP_LINKS else SWEEP[:1]
        for label, change in variants:
            settings = {**FIXED, **change}
            coef_i, coef_q = quantize(coefficients, settings["coef_frac"], settings["coef_w"])
            k_i, k_q, u_sat, v_sat, v_max = fixed_kernel(i, q, *test, delay, word, coef_i,
                                                         coef_q, settings)
            fixed_with = snr_db(soft_symbols(re + k_i, im + k_q), reference)
            float_gain = float_kernel - float_alone
            fixed_gain = fixed_with - fixed_alone
            loss = float_gain - fixed_gain
            row = {"build": build, "cspr_db": cspr_db, "length_km": length_km, "variant": label,
                   "float_alone": float_alone, "float_kernel": float_kernel,
                   "fixed_alone": fixed_alone, "fixed_kernel": fixed_with, "loss": loss,
                   "u_saturated": u_sat / (30 * test_symbols), "v_saturated": v_sat,
                   "v_max": v_max, "coef_max": float(np.max(np.abs(coefficients))),
                   "pass": loss <= FIXED_BUDGET_DB or label != "chosen"}
            rows.append(row)
            say(f"{build:9s} {cspr_db:4.0f} dB {length_km:3.0f} km  {label:22s} float "
                f"{float_alone:6.2f} -> {float_kernel:6.2f}  fixed {fixed_alone:6.2f} -> "
                f"{fixed_with:6.2f}  loss {loss:+.3f} dB  u sat {row['u_saturated']:.1e}  "
                f"V sat {v_sat}  max|V| {v_max}  max|h| {row['coef_max']:.2f}"
                f"{'' if row['pass'] else '  MISS'}")
    return rows


# STABILITY
def delay_limit(delay):
    """Largest loop gain per block of v(n+1) = v(n) - g v(n+1-D)."""
    return 2 * np.sin(np.pi / (2 * (2 * delay - 1)))


def normalized_moments(seed, symbols_count, say):
    """Per link: the correlation matrix of the FFE window per P and of the
    centred, rotated kernel terms per P^2 with their cross terms, the joint
    least-squares optimum and the FFE-alone taps in the same coordinates."""
    moments = []
    train = (100, symbols_count)
    for index, (build, cspr_db, length_km, _) in enumerate(LINKS):
        link, word, baseband = make_link(seed * 100 + index, symbols_count + 300,
                                         build == "low_cspr", cspr_db, length_km)
        symbols = np.sqrt(10.0) * link.symbols
        _, delay, _ = targets.best_float_ffe(baseband, symbols, *train, delays=DELAYS)
        kernel = float_rx.FloatKernel(word=word, lanes=LANES)
        power = float(np.mean(np.abs(baseband) ** 2))
        window = targets.window_matrix(baseband, *train, delay) / np.sqrt(power)
        terms = kernel.terms(baseband, *train, delay) / power
        plain = float_rx.FloatKernel(word=word, lanes=LANES, subtract=False)
        plain_terms = plain.terms(baseband, *train, delay) / power
        joint = np.hstack([window, terms])
        correlation = joint.conj().T @ joint / train[1]
        target = symbols[train[0]:train[0] + train[1]]
        cross = joint.conj().T @ target / train[1]
        optimum = np.linalg.solve(correlation, cross)
        alone = np.zeros_like(optimum)
        alone[:float_rx.FFE_TAPS] = np.linalg.solve(correlation[:25, :25], cross[:25])
        energy = float(np.mean(np.abs(target) ** 2))
        plain_eig = np.linalg.eigvalsh(plain_terms.conj().T @ plain_terms / train[1])
        entry = {"build": build, "cspr_db": cspr_db, "length_km": length_km,
                 "correlation": correlation, "optimum": optimum, "alone": alone,
                 "energy": energy, "power": power,
                 "linear_max": float(np.linalg.eigvalsh(correlation[:25, :25])[-1]),
                 "kernel_eig": np.linalg.eigvalsh(correlation[25:, 25:]),
                 "kernel_trace": float(np.real(np.trace(correlation[25:, 25:]))),
                 "plain_max": float(plain_eig[-1])}
        moments.append(entry)
        say(f"{build:9s} {cspr_db:4.0f} dB {length_km:3.0f} km  P {power:.3f}  "
            f"linear max {entry['linear_max']:.2f}  kernel max {entry['kernel_eig'][-1]:.2f} "
            f"min {entry['kernel_eig'][0]:.3f} (without the means max {entry['plain_max']:.2f})")
    return moments


def loop_gains(correlation, k, kv):
    steps = np.concatenate([np.full(float_rx.FFE_TAPS, B_LINEAR * 2.0 ** -k),
                            np.full(correlation.shape[0] - float_rx.FFE_TAPS,
                                    B_KERNEL * 2.0 ** -kv)])
    root = np.sqrt(steps)
    return np.linalg.eigvalsh(root[:, None] * correlation * root[None, :])


def stability(moments, delays, say):
    """Largest loop gain over the links for every (k, kv), against the bound
    at the loop delay of each build."""
    table = {}
    for build, delay in delays.items():
        limit = delay_limit(delay)
        own = [m for m in moments if m["build"] == build]
        grid = np.zeros((len(STEPS), len(STEPS)))
        for row, kv in enumerate(STEPS):
            for column, k in enumerate(STEPS):
                grid[row, column] = max(loop_gains(m["correlation"], k, kv)[-1] for m in own)
        linear = [max(B_LINEAR * 2.0 ** -k * m["linear_max"] for m in own) for k in STEPS]
        kernel = [max(B_KERNEL * 2.0 ** -kv * m["kernel_eig"][-1] for m in own) for kv in STEPS]
        table[build] = {"delay": delay, "limit": limit, "joint": grid.tolist(),
                        "linear": linear, "kernel": kernel,
                        "linear_eig": max(m["linear_max"] for m in own),
                        "kernel_eig": max(float(m["kernel_eig"][-1]) for m in own),
                        "pass": bool(np.all(grid < limit))}
        say(f"{build}: D = {delay}, bound {limit:.4f}; largest eigenvalue per P "
            f"{table[build]['linear_eig']:.2f} (window), per P^2 {table[build]['kernel_eig']:.2f} "
            f"(kernel)")
        say("  kv   kernel alone   worst joint over k = 6..16 (fraction of the bound)")
        for row, kv in enumerate(STEPS):
            say(f"  {kv:2d}   {kernel[row] / limit:6.3f}         "
                + " ".join(f"{value / limit:5.2f}" for value in grid[row]))
        say("  linear k alone: " + " ".join(f"{k}:{value / limit:.3f}"
                                           for k, value in zip(STEPS, linear)))
        unstable = [(kv, k) for row, kv in enumerate(STEPS) for column, k in enumerate(STEPS)
                    if grid[row, column] >= limit]
        if unstable:
            say(f"  MISS: (kv, k) at or above the bound: {unstable}")
        largest = max(d for d in range(1, 64) if np.all(grid < delay_limit(d)))
        table[build]["largest_delay"] = largest
        say(f"  every (k, kv) is under the bound up to D = {largest}")

        # excess MSE from gradient noise, trace of the normalized kernel terms
        trace = max(m["kernel_trace"] for m in own)
        table[build]["kernel_trace"] = trace
        table[build]["misadjustment"] = {
            lanes: [B_KERNEL * 2.0 ** -kv * trace / (2 * (lanes // 14)) for kv in STEPS]
            for lanes in (140, 14)}
        say(f"  kernel trace per P^2 {trace:.1f}; excess MSE 140/14 lanes: "
            + " ".join(f"{kv}:{a:.1%}/{b:.1%}" for kv, a, b in
                       zip(STEPS, *table[build]["misadjustment"].values())))
    return table


def convergence(moments, delays, say):
    """Mean loop from the FFE-alone taps with the kernel at zero, k = 10: the
    share of the kernel's gain reached after 30,000 symbols for every kv."""
    blocks = CONVERGENCE_SYMBOLS // (LANES // 2)
    rows = []
    for m in moments:
        delay = delays[m["build"]]
        correlation, optimum = m["correlation"], m["optimum"]
        floor_mse = m["energy"] - np.real(np.vdot(optimum, correlation @ optimum))

        def mse(theta):
            error = theta - optimum
            return floor_mse + np.real(np.vdot(error, correlation @ error))

        start_mse = mse(m["alone"])
        full_gain = 10 * np.log10(start_mse / floor_mse)
        shares = {}
        reach = {}
        for kv in STEPS:
            steps = np.concatenate([np.full(25, B_LINEAR * 2.0 ** -CONVERGENCE_K),
                                    np.full(optimum.size - 25, B_KERNEL * 2.0 ** -kv)])
            history = [m["alone"].copy() for _ in range(delay)]
            theta = m["alone"].copy()
            reach[kv] = None
            for block in range(1, REACH_BLOCKS + 1):
                used = history.pop(0)
                theta = theta - steps * (correlation @ (used - optimum))
                history.append(theta.copy())
                share = 10 * np.log10(start_mse / mse(theta)) / full_gain
                if block == blocks:
                    shares[kv] = share
                if share >= REACH_SHARE and reach[kv] is None:
                    reach[kv] = block * (LANES // 2)
                if reach[kv] is not None and block >= blocks:
                    break
        rows.append({"build": m["build"], "cspr_db": m["cspr_db"], "length_km": m["length_km"],
                     "gain": full_gain, "shares": shares, "reach": reach})
        say(f"{m['build']:9s} {m['cspr_db']:4.0f} dB {m['length_km']:3.0f} km  kernel gain "
            f"{full_gain:.2f} dB, share after {CONVERGENCE_SYMBOLS} symbols and symbols to "
            f"{REACH_SHARE:.0%}: "
            + " ".join(f"{kv}:{shares[kv]:.2f}/{reach[kv] or '-'}" for kv in STEPS))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Second-order Volterra kernel study on the "
                                     "float receiver")
    parser.add_argument("--build", default="build/volterra-study")
    parser.add_argument("--seeds", type=int, default=4, help="links per row of the table")
    parser.add_argument("--train", type=int, default=60_000)
    parser.add_argument("--test", type=int, default=60_000)
    parser.add_argument("--delay", type=int, default=20, help="loop delay of the 2-sps build")
    parser.add_argument("--delay-low-cspr", type=int, default=20,
                        help="loop delay of the low-CSPR build")
    parser.add_argument("--skip", default="", help="comma list of parts to leave out")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    log = open(os.path.join(args.build, "volterra_study.txt"), "w")
    started = time.monotonic()

    def say(text):
        print(text, flush=True)
        log.write(text + "\n")

    skip = set(filter(None, args.skip.split(",")))
    results = {"settings": {"seeds": args.seeds, "train": args.train, "test": args.test,
                            "delays": {"2sps": args.delay, "low_cspr": args.delay_low_cspr},
                            "fixed": FIXED, "b_kernel": B_KERNEL, "kv_reset": KV_RESET}}
    failures = []
    delays = {"2sps": args.delay, "low_cspr": args.delay_low_cspr}

    if "release" not in skip:
        say("# release float figures")
        rows = release_check(say)
        results["release"] = rows
        failures += [f"release {r['build']} {r['segment']}" for r in rows if not r["pass"]]
        say(f"# {time.monotonic() - started:.0f} s")

    if "table" not in skip:
        say(f"# link table, {args.seeds} links per row, {args.train} training and {args.test} "
            "test symbols each")
        rows = link_table(range(1, args.seeds + 1), args.train, args.test, say)
        results["table"] = rows
        for row in rows:
            far = [d for d in row["plan_difference"] if abs(d) > PLAN_TOLERANCE_DB]
            if far:
                say(f"  {row['build']} {row['cspr_db']:g} dB {row['length_km']:g} km differs "
                    f"from the plan by " + ", ".join(f"{d:+.2f}" for d in row["plan_difference"]))
        say(f"# {time.monotonic() - started:.0f} s")

    if "fixed" not in skip:
        say("# fixed-point kernel against the float kernel, V_MEM = 5")
        rows = fixed_point(1, args.train, args.test, say)
        results["fixed"] = rows
        failures += [f"fixed {r['build']} {r['cspr_db']:g} dB {r['length_km']:g} km"
                     for r in rows if not r["pass"]]
        say(f"# {time.monotonic() - started:.0f} s")

    if "stability" not in skip:
        say("# eigenvalues")
        moments = normalized_moments(1, args.train, say)
        say("# stability of the mean loop")
        table = stability(moments, delays, say)
        results["stability"] = table
        failures += [f"stability {build}" for build, entry in table.items() if not entry["pass"]]
        say(f"# kernel convergence in the mean loop, k = {CONVERGENCE_K}, Bv = {B_KERNEL}")
        results["convergence"] = convergence(moments, delays, say)
        say(f"# {time.monotonic() - started:.0f} s")

    with open(os.path.join(args.build, "volterra_study.json"), "w") as handle:
        json.dump(results, handle, indent=1, default=float)
    seconds = time.monotonic() - started
    if failures:
        say(f"MISS: {', '.join(failures)}; {seconds:.0f} s wall")
        return 1
    say(f"all checks met; {seconds:.0f} s wall")
    return 0


if __name__ == "__main__":
    sys.exit(main())
