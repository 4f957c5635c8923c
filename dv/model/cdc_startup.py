import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import cdc, cdc_response  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import float_rx, recon, stimulus, targets  # noqa: E402

LANES = 140
SYMBOLS = LANES // 2
CDC_N = cdc.cdc_n(LANES)
CDC_DELAY = cdc.cdc_delay(LANES)
REACH_KM = stimulus.LONG_REACH_KM

# TARGET TEST
# The link, the settle and the run lengths of test_convergence_80km, so that
# seed 123 (2-sps) and 124 (low-CSPR) give the reference links of the target
# suites.
LINK_BLOCKS = 3800
SETTLE_BLOCKS = 150  # frozen blocks at the start settings before the run
RUN_BLOCKS = 1000
OPTIMUM_BLOCKS = 1500
STEADY_BLOCKS = 1000
LAG_BLOCKS = 300
MSE_WINDOW = 10
CONVERGENCE_SYMBOLS = 30_000
BOUND_DB = 1.0
STEP_K = 10
FLOAT_DELAYS = range(8, 34)
RECON_SETTLE = 200  # reconstruction blocks dropped before the cache
BUILDS = {
    "2sps": {"low_cspr": False, "cspr_db": 10.0, "seed": 123, "others": (139, 117, 128)},
    "low_cspr": {"low_cspr": True, "cspr_db": 6.0, "seed": 124, "others": (103, 116, 132)},
}


# LINK AND FFE INPUT CACHE
def make_link(build, seed):
    """The link of the target test for ``seed``: random sampling phase of up
    to two samples drawn first, as the test draws it."""
    rng = np.random.default_rng(seed + 13)
    phase = float(rng.uniform(0.0, 2.0))
    config = stimulus.LinkConfig(order=16, cspr_db=BUILDS[build]["cspr_db"], snr_db=20.0,
                                 rolloff=0.1, length_km=REACH_KM)
    link = stimulus.make_link(rng, LINK_BLOCKS * SYMBOLS, config)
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


def build_cache(build, seed, folder, offset=0):
    path = os.path.join(folder, f"cdc_startup_{build}_{seed}_{offset}.npz")
    if os.path.exists(path):
        return dict(np.load(path))
    low_cspr = BUILDS[build]["low_cspr"]
    link, codes, phase = make_link(build, seed)
    word = stimulus.offset_word(link.offset_hz)
    gain_set = int(round(256 * 256 / np.mean(codes)))
    coef_i, coef_q = cdc_response.bank(LANES, REACH_KM)
    blocks = max(SETTLE_BLOCKS + RUN_BLOCKS, OPTIMUM_BLOCKS) + 100
    x_i, x_q = compensated_inputs(codes, low_cspr, blocks, gain_set, (-word) % (1 << 32),
                                  coef_i, coef_q, offset)

    # least-squares float taps behind the same bank
    bins = (coef_i + 1j * coef_q) / cdc.COEF_ONE
    baseband = float_baseband(codes, word, low_cspr, bins)
    snr, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000,
                                              delays=FLOAT_DELAYS)
    stream = (x_i[:40] + 1j * x_q[:40]).ravel() / targets.FIELD_SCALE
    lag, gain = targets.find_lag(stream, baseband)
    cache = {"x_i": x_i, "x_q": x_q, "symbols": link.symbols, "phase": phase,
             "taps": np.sqrt(10.0) * taps / gain, "p": (delay - lag) % 2, "float_snr": snr}
    os.makedirs(folder, exist_ok=True)
    np.savez(path, **cache)
    return cache


# FIRMWARE SEQUENCES
# A sequence is a list of (block, LMS and MSE fields) counted from the run's
# apply at the FFE input. Block 0 adds to the run settings of the target test
# (STEP_K = 10, LMS running, MSE_CTRL = 6); every later entry is one more
# apply. A field not named keeps its value.
def k_word(value):
    return int(round(value * 256))


def mse_word(value_db):
    return int(round(65536 * 10 ** (value_db / 10)))


def sequences():
    wide = {"k16_enter": k_word(1.75), "k16_exit": k_word(1.9), "mse_enter": mse_word(-6.0),
            "mse_exit": mse_word(-4.0)}
    reset = {"k16_enter": 0x188, "k16_exit": 0x192, "mse_enter": 0x1456, "mse_exit": 0x2000}
    forced_dd = {"force_mode": eq.FORCE_DD}
    automatic = {"force_mode": 0}
    return {
        "reset settings": [(0, {})],
        "forced RD": [(0, {"force_mode": eq.FORCE_RD})],
        "forced DD": [(0, forced_dd)],
        "forced DD for 100 blocks": [(0, forced_dd), (100, automatic)],
        "RD for 100 blocks then DD": [(0, {"force_mode": eq.FORCE_RD}), (100, forced_dd)],
        "RD for 200 blocks then DD": [(0, {"force_mode": eq.FORCE_RD}), (200, forced_dd)],
        "RD for 250 blocks then automatic": [(0, {"force_mode": eq.FORCE_RD}), (250, automatic)],
        "K thresholds 1.60 and 1.65": [(0, {"k16_enter": k_word(1.6), "k16_exit": k_word(1.65)})],
        "wide entry": [(0, wide)],
        "wide entry for 200 blocks": [(0, wide), (200, reset)],
        "MSE entry -10.5 dB": [(0, {"mse_enter": mse_word(-10.5)})],
        "MSE entry -10.5 dB K exit 1.53": [(0, {"mse_enter": mse_word(-10.5),
                                             "k16_exit": k_word(1.53)})],
        "MSE entry -11.5 dB": [(0, {"mse_enter": mse_word(-11.5)})],
        "MSE average 4": [(0, {"avg_shift": 4})],
        "MSE average 8": [(0, {"avg_shift": 8})],
        "power window 0.75 to 1.25": [(0, {"power_low": 0x30, "power_high": 0x50})],
        "guard": [(0, {"guard_en": 1})],
        "leakage": [(0, {"leak_shift": 14})],
        "fast phase tracker": [(0, {"kp_shift": 3, "ki_shift": 8})],
        "slow phase tracker": [(0, {"kp_shift": 6, "ki_shift": 12})],
        "forced DD fast phase tracker": [(0, {**forced_dd, "kp_shift": 3, "ki_shift": 8})],
    }


def configure(pending, fields):
    config = pending.copy()
    for name, value in fields.items():
        if name in ("kp_shift", "ki_shift"):
            setattr(config.cpr, name, value)
        elif name == "avg_shift":
            config.mse.avg_shift = value
        else:
            setattr(config.lms, name, value)
    return config


# RUN
def short_k(model):
    shift = model.short_shift
    x2 = min(model.means[2] >> (shift + 7), 65535)
    return 256 * (model.means[3] >> shift) / (x2 * x2) if x2 else 0.0


def run(cache, sequence, blocks, taps=None, p=0):
    """The equalizer model on the cached FFE input: SETTLE_BLOCKS frozen at
    the start settings, then the run settings and the sequence. Returns per
    phase tracker block from the run's tagged block on: z, DD mode, the MSE
    register, the short-span K and the running power in Es."""
    model = eq.Equalizer(LANES)
    pending = eq.EqConfig()
    pending.lms.freeze = 1
    pending.mse.avg_shift = 4
    if taps is not None:
        for index, word in enumerate(targets.tap_words(taps)):
            model.bank.step(1, 0, 0, 0, None, eq.TapWrite(1, index, word), 0)
        model.bank.step(1, 0, 0, 0, None, eq.TapWrite(1, eq.TAP_INDEX_P, int(p)), 0)
        pending.ffe.bank_sel = 1
    changes = {SETTLE_BLOCKS + block: fields for block, fields in sequence}
    changes[SETTLE_BLOCKS] = {"freeze": 0, "step_k": STEP_K, "avg_shift": 6,
                              **changes[SETTLE_BLOCKS]}
    rows = []
    started = False
    x_i, x_q = cache["x_i"], cache["x_q"]
    for block in range(x_i.shape[0]):
        apply = int(block == 0 or block in changes)
        if block in changes:
            pending = configure(pending, changes[block])
        out = model.step(eq.EqCycle(x_valid=1, x_i=x_i[block], x_q=x_q[block], pending=pending,
                                    x_apply=apply))
        cpr = out.cpr
        if cpr.valid and cpr.apply and cpr.block == SETTLE_BLOCKS:
            started = True
        if started and cpr.valid:
            rows.append(((cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE, out.lms.dd_mode,
                         out.mse.mse, short_k(model), model.running / (10 << 18)))
            if len(rows) >= blocks:
                break
    return rows


def block_mse(z, symbols):
    """Output MSE per block, the symbol lag and gain found on the last
    LAG_BLOCKS blocks, as the target test finds them."""
    soft = z.ravel()
    tail = soft[-LAG_BLOCKS * z.shape[1]:]
    lag, fit = targets.find_lag(tail[:6000], symbols)
    lag -= soft.size - tail.size
    reference = np.sqrt(10.0) * symbols[lag:lag + soft.size].reshape(z.shape)
    return targets.data_mse(z, reference), fit


def time_constant(excess, first, last):
    """Blocks per 1/e of the excess MSE over blocks first..last, by a line
    through its logarithm."""
    part = excess[first:last]
    keep = part > 0
    if last - first < 20 or np.sum(keep) < 10:
        return None
    slope = np.polyfit(np.arange(first, last)[keep], np.log(part[keep]), 1)[0]
    return -1.0 / slope if slope < 0 else float("inf")


def figures(rows, optimum, symbols):
    z = np.array([row[0] for row in rows])
    mse, fit = block_mse(z, symbols)
    modes = np.array([row[1] for row in rows])
    smooth = np.convolve(mse, np.ones(MSE_WINDOW) / MSE_WINDOW, mode="valid")  # i ends at i + 9
    limit = optimum * 10 ** (BOUND_DB / 10)
    last_block = CONVERGENCE_SYMBOLS // SYMBOLS - 1
    at_target = smooth[last_block - MSE_WINDOW + 1]
    reached = np.nonzero(smooth <= limit)[0]
    entered = np.nonzero(modes)[0]
    dd_at = int(entered[0]) if entered.size else None
    rd_end = smooth.size if dd_at is None else min(dd_at, smooth.size)
    return {
        "start_db": targets.db(np.mean(mse[:MSE_WINDOW])),
        "dd_at": dd_at,
        "changes": int(np.sum(np.abs(np.diff(modes)))),
        "target_db": targets.db(at_target),
        "above_db": targets.db(at_target / optimum),
        "first_symbols": (int(reached[0]) + MSE_WINDOW) * SYMBOLS if reached.size else None,
        "gain": abs(fit) / np.sqrt(10.0),
        "tau_rd": time_constant(smooth / optimum - 1.0, 0, rd_end),
        "mse_register": targets.db(np.mean([row[2] for row in rows[:MSE_WINDOW]]) / 65536),
        "k_short": float(np.mean([row[3] for row in rows[:MSE_WINDOW]])),
        "power": float(np.mean([row[4] for row in rows[:MSE_WINDOW]])),
        "passed": bool(at_target <= limit),
    }


# MODES OF THE RESET START
def mode_split(cache, blocks=CONVERGENCE_SYMBOLS // SYMBOLS, weak=0.3):
    """Where the reset spike differs from the least-squares taps at its own
    decision delay, by eigenmode of the FFE input correlation, and the MSE
    that the mean DD loop at STEP_K with correct decisions would reach after
    ``blocks`` from the spike. Returns the least-squares MSE, the start, the
    share of the excess in modes below ``weak`` times the input power, the
    range of their time constants and of the in-band ones, and that MSE."""
    x = (cache["x_i"] + 1j * cache["x_q"]).ravel() / targets.FIELD_SCALE
    symbols = np.sqrt(10.0) * cache["symbols"]
    n = np.arange(eq.TAPS, x.size // 2)
    window = np.stack([x[2 * n - t] for t in range(eq.TAPS)], axis=1)
    spike = np.zeros(eq.TAPS, dtype=complex)
    spike[eq.CENTRE] = eq.SPIKE / 2 ** 22
    lag, _ = targets.find_lag((window @ spike)[:20_000], symbols)
    train, test = slice(0, 40_000), slice(40_000, 80_000)
    reference = symbols[(n - n[0] + lag) % symbols.size]
    taps, *_ = np.linalg.lstsq(window[train], reference[train], rcond=None)
    floor = np.mean(np.abs(window[test] @ taps - reference[test]) ** 2) / 10.0

    # the phase tracker removes a common phase, so the spike takes the taps' own
    power = np.mean(np.abs(x) ** 2)
    correlation = window.conj().T @ window / window.shape[0]
    values, vectors = np.linalg.eigh(correlation)
    turn = np.vdot(spike, taps) / abs(np.vdot(spike, taps))
    excess = values * np.abs(vectors.conj().T @ (spike * turn - taps)) ** 2 / 10.0
    rate = 2 * 2.0 ** -STEP_K * values / power  # B = 2, MSE decays at twice the tap rate
    slow = values / power < weak
    reached = floor + np.sum(excess * np.exp(-2 * rate * max(blocks - eq.D_LMS, 0)))
    return {"floor_db": targets.db(floor), "start_db": targets.db(floor + excess.sum()),
            "weak_share": excess[slow].sum() / excess.sum(), "weak_count": int(slow.sum()),
            "weak_tau": (1 / (2 * rate[slow].max()), 1 / (2 * rate[slow].min())),
            "band_tau": (1 / (2 * rate[~slow].max()), 1 / (2 * rate[~slow].min())),
            "reached_db": targets.db(reached)}


def main():
    parser = argparse.ArgumentParser(
        description="convergence from the reset taps behind the 80 km bank, firmware sequences")
    parser.add_argument("--build", default="build/cdc-startup")
    parser.add_argument("--links", default=",".join(BUILDS))
    parser.add_argument("--seeds", default="", help="seeds to run instead of the reference "
                        "and the other seeds of each link")
    parser.add_argument("--sequences", default="", help="names of the sequences, comma separated")
    parser.add_argument("--offset", type=int, default=0,
                        help="blocks of the link skipped before the reconstruction starts")
    args = parser.parse_args()

    # The demapper output is not used here, so it is skipped for speed
    eq.demap_block = lambda *_: (0, None)

    chosen = [name for name in args.sequences.split(",") if name] or list(sequences())
    references = {name: 0 for name in chosen}
    print(f"Reset taps behind the bank for {REACH_KM:.0f} km at k = {STEP_K}, {LANES} lanes, "
          f"{RUN_BLOCKS} blocks; output MSE in dB, the 30,000-symbol figure against the steady "
          f"state from the least-squares taps")
    print(f"{'link':8s} {'seed':>4s} {'phase':>5s} {'sequence':32s} {'start':>6s} {'DD at':>5s} "
          f"{'chg':>3s} {'30k':>6s} {'above':>6s} {'to 1 dB':>7s} {'steady':>6s} {'tauRD':>5s} "
          f"{'MSEreg':>6s} {'Ks':>5s} {'P/Es':>4s}  result")
    for build in args.links.split(","):
        settings = BUILDS[build]
        seeds = ([int(seed) for seed in args.seeds.split(",")] if args.seeds
                 else [settings["seed"], *settings["others"]])
        for seed in seeds:
            started = time.monotonic()
            cache = build_cache(build, seed, args.build, args.offset)
            phase = float(cache["phase"])
            optimum_rows = run(cache, [(0, {})], OPTIMUM_BLOCKS, cache["taps"], cache["p"])
            optimum_mse, _ = block_mse(np.array([row[0] for row in optimum_rows]), cache["symbols"])
            optimum = float(np.mean(optimum_mse[-STEADY_BLOCKS:]))
            for name in chosen:
                rows = run(cache, sequences()[name], RUN_BLOCKS)
                result = figures(rows, optimum, cache["symbols"])
                if seed == settings["seed"]:
                    references[name] += result["passed"]
                tau = result["tau_rd"]
                print(f"{build:8s} {seed:4d} {phase:5.3f} {name:32s} {result['start_db']:6.2f} "
                      f"{str(result['dd_at']):>5s} {result['changes']:3d} "
                      f"{result['target_db']:6.2f} {result['above_db']:+6.2f} "
                      f"{str(result['first_symbols'] or '>' + str(RUN_BLOCKS * SYMBOLS)):>7s} "
                      f"{targets.db(optimum):6.2f} {'-' if tau is None else f'{tau:.0f}':>5s} "
                      f"{result['mse_register']:6.2f} {result['k_short']:5.3f} "
                      f"{result['power']:4.2f}  {'pass' if result['passed'] else 'miss'}",
                      flush=True)
            split = mode_split(cache)
            print(f"# {build} seed {seed}: float FFE {float(cache['float_snr']):.2f} dB; "
                  f"least-squares taps from {targets.db(np.mean(optimum_mse[:MSE_WINDOW])):.2f} dB, steady "
                  f"{targets.db(optimum):.2f} dB; at the spike's delay the least-squares floor is "
                  f"{split['floor_db']:.2f} dB and the spike {split['start_db']:.2f} dB, "
                  f"{100 * split['weak_share']:.0f} % of its excess in {split['weak_count']} modes "
                  f"below 0.3 of the input power (DD time constants {split['weak_tau'][0]:.0f} to "
                  f"{split['weak_tau'][1]:.0f} blocks, in band {split['band_tau'][0]:.0f} to "
                  f"{split['band_tau'][1]:.0f}); the mean DD loop from the spike with correct "
                  f"decisions reaches {split['reached_db']:.2f} dB at 30,000 symbols; "
                  f"{time.monotonic() - started:.0f} s", flush=True)
    passing = [name for name, count in references.items() if count == 2]
    print(f"# sequences that pass on both reference links: {', '.join(passing) or 'none'}")
    return 0 if passing else 1


if __name__ == "__main__":
    sys.exit(main())
