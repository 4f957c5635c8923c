import argparse
import os
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import float_rx, recon, regs, stimulus, targets  # noqa: E402
from model.fixed import saturate, to_signed  # noqa: E402

SEED = 48
SYMBOLS = 40_000
SNR_DB = 20.0
REFERENCE_CSPR_DB = {False: 10.0, True: 6.0}
FFE_FIRST = 100
FFE_COUNT = 20_000
LOG_SCALE = 1 << 9  # log amplitude LSBs per log unit
PHASE_SCALE = 1 << recon.PHASE_W  # phase LSBs per turn
FIELD_SCALE = 128  # field LSBs per unit of field
CARRIER_SHIFT = 3  # CARRIER_CTRL loop shift of the target tests
SPECIFIED_INTERP_EDGE = 0.025  # cycles per 4-sps sample, 0.05 per 2-sps sample
SPECIFIED_DECIM_EDGE = 0.1375


# STIMULUS
def load_link(seed, symbols, cspr_db, cache=None):
    """Codes, symbols and NCO word of one reference link, kept as an .npz
    in ``cache`` when given."""
    path = None
    if cache:
        path = Path(cache) / f"link_{seed}_{symbols}_{cspr_db:g}_{SNR_DB:g}.npz"
        if path.exists():
            stored = np.load(path)
            return stored["codes"], stored["symbols"], int(stored["word"])
    config = stimulus.LinkConfig(cspr_db=cspr_db, snr_db=SNR_DB)
    link = stimulus.make_link(np.random.default_rng(seed), symbols, config)
    word = stimulus.offset_word(link.offset_hz)
    if path:
        path.parent.mkdir(parents=True, exist_ok=True)
        np.savez(path, codes=link.codes, symbols=link.symbols, word=word)
    return link.codes, link.symbols, word


# CIRCULAR HELPERS
def wrapped(samples, before, after):
    samples = np.asarray(samples)
    return np.concatenate([samples[samples.size - before:], samples, samples[:after]])


def to_code(value, scale, width):
    return saturate(np.round(np.asarray(value, dtype=float) * scale).astype(np.int64), width)


def field_codes(field):
    return (to_code(field.real, FIELD_SCALE, recon.FIELD_W),
            to_code(field.imag, FIELD_SCALE, recon.FIELD_W))


def nco_freq(word, low_cspr):
    """Signed NCO frequency in units of 2^-(32 + extra) turn per sample,
    from the float receiver's word, as ``Nco`` loads it."""
    register = (-word) % (1 << 32)
    extra = 1 if low_cspr else 0
    mask = (1 << (recon.NCO_W + extra)) - 1
    return to_signed(register, recon.NCO_W) & mask, extra


# FLOAT STAGES
class FloatStages:
    """The float receiver of the target tests, one stage at a time."""

    def __init__(self, low_cspr, floor_level, interpolator=None, decimator=None):
        self.low_cspr = low_cspr
        self.floor = floor_level / recon.IREF
        default_interpolator, default_decimator = targets.upsampler_filters()
        self.interpolator = default_interpolator if interpolator is None else interpolator
        self.decimator = default_decimator if decimator is None else decimator
        self.fir = targets.hilbert_firs()["least-squares 63"]

    def ingress(self, codes):
        return targets.float_intensity(codes)

    def interp(self, intensity):
        return float_rx.polyphase_interpolate(intensity, self.interpolator)

    def log(self, intensity):
        return float_rx.log_amplitude(intensity, self.floor)

    def hilbert(self, log_amp):
        return float_rx.kk_phase(log_amp, self.fir)

    def exp(self, log_amp, phase):
        return np.exp(log_amp + 1j * phase)

    def carrier(self, field):
        return float_rx.remove_carrier(field)[0]

    def nco(self, field, word):
        signed = (int(word) + (1 << 31)) % (1 << 32) - (1 << 31)
        return float_rx.frequency_shift(field, signed / 2 if self.low_cspr else signed)

    def decim(self, baseband):
        return float_rx.halfband_decimate(baseband, self.decimator)


# BIT-EXACT STAGES
class FixedStages:
    """The arithmetic of recon.py on whole sequences, circular at the ends,
    in the float receiver's units. Each stage first rounds its input to the
    format of its input port."""

    def __init__(self, low_cspr, floor_level, lanes=140):
        self.low_cspr = low_cspr
        self.floor_level = floor_level
        self.lanes = lanes

    def ingress(self, codes):
        gain = int(round(256 * 256 / np.mean(codes)))
        intensity, _ = recon.ingress_samples(codes, 0, gain)
        return intensity / recon.IREF

    def interp(self, intensity):
        samples = to_code(intensity, recon.IREF, recon.INT_W)
        return recon.interp_block(wrapped(samples, 2, 3), 2, samples.size) / recon.IREF

    def log(self, intensity):
        samples = to_code(intensity, recon.IREF, recon.INT_W)
        return recon.log_samples(samples, self.floor_level)[0] / LOG_SCALE

    def hilbert(self, log_amp):
        samples = to_code(log_amp, LOG_SCALE, recon.INT_W)
        total = recon.hilbert_sum(wrapped(samples, 31, 31), 31, samples.size)
        return 2 * np.pi * recon.hilbert_output(total) / PHASE_SCALE

    def exp(self, log_amp, phase):
        log_code = to_code(log_amp, LOG_SCALE, recon.INT_W)
        turns = np.round(np.asarray(phase) * PHASE_SCALE / (2 * np.pi)).astype(np.int64)
        in_phase, quadrature = recon.field_samples(log_code, turns % PHASE_SCALE)
        return (in_phase + 1j * quadrature) / FIELD_SCALE

    def carrier(self, field):
        """The level loop of recon.Carrier, run once over the sequence to
        settle and then again for the output."""
        lanes = 2 * self.lanes if self.low_cspr else self.lanes
        in_phase, quadrature = field_codes(field)
        unit = recon.Carrier(lanes)
        unit.active.loop_shift = CARRIER_SHIFT
        cycle = recon.Cycle(pending=recon.ReconConfig())
        count = in_phase.size // lanes * lanes
        for _ in range(2):
            out = []
            for first in range(0, count, lanes):
                block = (in_phase[first:first + lanes], quadrature[first:first + lanes])
                out.append(unit.step(recon.Port(valid=1, data=block), cycle).data[0])
        stripped = np.concatenate(out + [in_phase[count:] - unit.level()])
        return (stripped + 1j * quadrature) / FIELD_SCALE

    def nco(self, field, word):
        in_phase, quadrature = field_codes(field)
        freq, extra = nco_freq(word, self.low_cspr)
        phase = recon.nco_phases(0, freq, in_phase.size, extra)
        out_i, out_q = recon.rotate(in_phase, quadrature, phase)
        return (out_i + 1j * out_q) / FIELD_SCALE

    def decim(self, baseband):
        parts = []
        for component in field_codes(baseband):
            rounded = recon.decim_rounded(wrapped(component, 3, 3), 3, component.size // 2)
            parts.append(saturate(rounded, recon.FIELD_W))
        return (parts[0] + 1j * parts[1]) / FIELD_SCALE


# CHAIN
def stage_names(low_cspr):
    if low_cspr:
        return ("ingress", "interp", "log", "hilbert", "exp", "carrier", "nco", "decim")
    return ("ingress", "log", "hilbert", "exp", "carrier", "nco")


def run_chain(codes, word, low_cspr, choose):
    """Field and baseband of the chain where ``choose(stage)`` gives the
    stage object to use (float or bit-exact)."""
    intensity = choose("ingress").ingress(codes)
    if low_cspr:
        intensity = choose("interp").interp(intensity)
    log_amp = choose("log").log(intensity)
    phase = choose("hilbert").hilbert(log_amp)
    field = choose("exp").exp(log_amp, phase)
    baseband = choose("nco").nco(choose("carrier").carrier(field), word)
    if low_cspr:
        baseband = choose("decim").decim(baseband)
    return field, baseband


def figures(field, baseband, reference, symbols, with_field=True):
    """Field error and baseband error against ``reference`` in dB, and the
    output SNR of the best float 25-tap T/2 FFE on the baseband."""
    field_error = float_rx.error_db(field, reference[0]) if with_field else None
    baseband_error = float_rx.error_db(baseband, reference[1], reference[1])
    return field_error, baseband_error, ffe_snr(baseband, symbols)


def ffe_snr(baseband, symbols):
    return targets.best_float_ffe(baseband, symbols, FFE_FIRST, FFE_COUNT)[0]


def recon_model_field(codes, word, low_cspr, floor_level, lanes=140):
    """Field of the cycle model recon.Recon with the target tests' settings."""
    model = recon.Recon(lanes, low_cspr=low_cspr)
    pending = recon.ReconConfig()
    pending.agc.override = 1
    pending.agc.gain_set = int(round(256 * 256 / np.mean(codes)))
    pending.carrier.loop_shift = CARRIER_SHIFT
    pending.log.floor_level = floor_level
    pending.nco.freq = (-word) % (1 << 32)
    model.pending = pending
    fields = []
    for index, block in enumerate(stimulus.blocks(codes, lanes)):
        out = model.step(recon.Cycle(adc_valid=1, adc_data=block, apply=int(index == 0)))
        if out["field"].valid:
            in_phase, quadrature = out["field"].data
            fields.append((in_phase + 1j * quadrature) / FIELD_SCALE)
    return np.concatenate(fields)


def specified_filters():
    """Float half-band filters by the upsampler's design rule, whose rounded
    weights are the constants of bqk_interp and bqk_decim."""
    return (float_rx.halfband(targets.INTERP_TAPS, SPECIFIED_INTERP_EDGE),
            float_rx.halfband(targets.DECIM_TAPS, SPECIFIED_DECIM_EDGE))


def budget(codes, symbols, word, low_cspr, floor_level, filters, lanes=140):
    """Rows of (label, field error, baseband error, SNR) in dB against the
    float receiver with ``filters``, and the number of field samples where
    the cycle model differs from the bit-exact chain."""
    floats = FloatStages(low_cspr, floor_level, *filters)
    fixed = FixedStages(low_cspr, floor_level, lanes)
    names = stage_names(low_cspr)
    with_field = names[:names.index("exp") + 1]
    reference = run_chain(codes, word, low_cspr, lambda name: floats)
    rows = [("float receiver", None, None, ffe_snr(reference[1], symbols))]

    # one stage bit-exact
    for stage in names:
        result = run_chain(codes, word, low_cspr,
                           lambda name, stage=stage: fixed if name == stage else floats)
        rows.append((f"{stage} alone", *figures(*result, reference, symbols,
                                                stage in with_field)))

    # bit-exact from the ADC through each stage
    for count in range(1, len(names) + 1):
        chosen = names[:count]
        result = run_chain(codes, word, low_cspr,
                           lambda name, chosen=chosen: fixed if name in chosen else floats)
        rows.append((f"ADC through {names[count - 1]}", *figures(*result, reference, symbols)))
    fixed_field = result[0]

    # cycle model, middle half of its field, aligned by correlation
    model_field = recon_model_field(codes, word, low_cspr, floor_level, lanes)
    middle = model_field[model_field.size // 4:3 * model_field.size // 4]
    lag, _ = targets.find_lag(middle, reference[0])
    model_error = float_rx.error_db(middle, reference[0][lag:lag + middle.size])
    rows.append(("recon.Recon cycle model", model_error, None, None))
    mismatch = np.count_nonzero(np.round((middle - fixed_field[lag:lag + middle.size])
                                         * FIELD_SCALE))
    return rows, mismatch


def frozen_snr(baseband, trained_on, symbols):
    """SNR of the taps trained on ``trained_on`` when they equalize
    ``baseband``, as the target tests load float taps into the design."""
    _, delay, taps = targets.best_float_ffe(trained_on, symbols, FFE_FIRST, FFE_COUNT)
    z = targets.window_matrix(baseband, FFE_FIRST, FFE_COUNT, delay) @ taps
    return targets.gain_snr_db(z, symbols[FFE_FIRST:FFE_FIRST + FFE_COUNT])


def unconstrained_halfband(taps, passband):
    """Least-squares half-band fit as float_rx.halfband, without the unit
    gain at DC."""
    offsets = np.arange(1, taps // 2 + 1, 2)
    frequency = np.linspace(0.0, passband, 4000)
    basis = 2.0 * np.cos(2.0 * np.pi * np.outer(frequency, offsets))
    weights, *_ = np.linalg.lstsq(basis, np.full(frequency.size, 0.5), rcond=None)
    response = np.zeros(taps)
    response[taps // 2] = 0.5
    response[taps // 2 + offsets] = weights
    response[taps // 2 - offsets] = weights
    return response


def design_rows(codes, symbols, word, floor_level):
    """The bit-exact chain against float receivers whose half-band filters
    have other pass bands or no DC constraint."""
    fixed = FixedStages(True, floor_level)
    result = run_chain(codes, word, True, lambda name: fixed)
    interp_taps, decim_taps = targets.INTERP_TAPS, targets.DECIM_TAPS
    designs = (
        ("pass band 0.2, no DC constraint",
         (unconstrained_halfband(interp_taps, 0.2),
          unconstrained_halfband(decim_taps, SPECIFIED_DECIM_EDGE))),
        ("pass band 0.2, unit DC gain",
         (float_rx.halfband(interp_taps, 0.2), float_rx.halfband(decim_taps, SPECIFIED_DECIM_EDGE))),
        ("design rule", specified_filters()),
    )
    rows = []
    for label, filters in designs:
        stages = FloatStages(True, floor_level, *filters)
        reference = run_chain(codes, word, True, lambda name, stages=stages: stages)
        float_snr = ffe_snr(reference[1], symbols)
        rows.append((label, *figures(*result, reference, symbols)[:2], float_snr,
                     frozen_snr(result[1], reference[1], symbols)))
    return rows


def format_table(title, header, rows, width=34):
    lines = [title, f"{header[0]:{width}s}" + "".join(f"{name:>12s}" for name in header[1:])]
    for label, *values in rows:
        cells = [f"{value:12.2f}" if value is not None else f"{'-':>12s}" for value in values]
        lines.append(f"{label:{width}s}" + "".join(cells))
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(
        description="Field error of the bit-exact reconstruction against the float "
                    "receiver, one stage at a time, on the reference links.")
    parser.add_argument("--build", choices=("lowcspr", "2sps", "both"), default="both")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    parser.add_argument("--floor", type=int, default=regs.SHADOWS[regs.LOG_FLOOR][0],
                        help="LOG_FLOOR, by default its reset value")
    parser.add_argument("--cache", help="folder for the stimulus")
    args = parser.parse_args()

    started = time.monotonic()
    builds = {"lowcspr": (True,), "2sps": (False,), "both": (True, False)}[args.build]
    differing = 0
    for low_cspr in builds:
        cspr_db = REFERENCE_CSPR_DB[low_cspr]
        codes, symbols, word = load_link(args.seed, args.symbols, cspr_db, args.cache)
        rows, mismatch = budget(codes, symbols, word, low_cspr, args.floor, specified_filters())
        differing += mismatch
        name = "low-CSPR" if low_cspr else "2-sps"
        print(format_table(
            f"{name} build, 16-QAM, {cspr_db:g} dB CSPR, {SNR_DB:g} dB SNR, seed {args.seed}, "
            f"{args.symbols} symbols, LOG_FLOOR {args.floor}",
            ("chain", "field", "baseband", "SNR"), rows))
        print(f"cycle model against the bit-exact chain: {mismatch} field samples differ")
        if low_cspr:
            print()
            print(format_table(
                "bit-exact chain against float receivers by half-band design",
                ("float interpolator", "field", "baseband", "float SNR", "frozen SNR"),
                design_rows(codes, symbols, word, args.floor)))
        print()
    print("errors in dB against the float receiver (field before the carrier removal, "
          "baseband at the FFE input); SNR in dB of a least-squares 25-tap T/2 FFE, "
          "frozen SNR of the bit-exact baseband with the float receiver's taps")
    print(f"{time.monotonic() - started:.0f} s")
    return 1 if differing else 0


if __name__ == "__main__":
    sys.exit(main())
