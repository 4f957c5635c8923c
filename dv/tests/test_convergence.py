import argparse
import os
import sys
import time

import cocotb
import numpy as np

from model import firmware, float_rx, stimulus, targets
from model import regs as rm

LANES = int(os.environ.get("BQK_LANES", "140"))
LOW_CSPR = int(os.environ.get("BQK_LOW_CSPR", "0"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SYMBOLS = LANES // 2

# REQUIREMENTS
CONVERGENCE_SYMBOLS = 30_000
CONVERGENCE_BOUND_DB = 1.0
STEP_K = 10
LENGTH_KM = 40.0

# REFERENCE LINK
CSPR_DB = {0: 10.0, 1: 6.0}  # by build
LINK_SYMBOLS = 720_000  # the search, the run and the reference run without a wrap of the stream
SETTLE_CYCLES = 150
RUN_BLOCKS = 3000
STEADY_BLOCKS = 1000
REFERENCE_BLOCKS = RUN_BLOCKS
ALIGN_BLOCKS = 24
WINDOW = 10  # blocks in the running mean
TRIAL_SYMBOLS = 16_000  # from a trial swap to its readings, about four long spans of K
READINGS = 4


def lms_ctrl(step_k=STEP_K, freeze=0):
    return step_k | freeze << 8


def reference_link(seed, low_cspr):
    """The reference link of a build at 40 km with a random sampling phase."""
    rng = np.random.default_rng(seed)
    sampling_phase = float(rng.uniform(0.0, 2.0))
    config = stimulus.LinkConfig(order=16, cspr_db=CSPR_DB[low_cspr], snr_db=20.0, rolloff=0.1,
                                 length_km=LENGTH_KM)
    link = stimulus.make_link(rng, LINK_SYMBOLS, config)
    delayed = targets.fractional_delay(link.intensity, sampling_phase)
    codes = stimulus.quantize(delayed, config.adc_scale, config.dark_level)
    return link, codes, sampling_phase


def preload_candidates(low_cspr):
    """The firmware helper's candidates for 40 km: (label, taps, p)."""
    gain = firmware.preload_gain(CSPR_DB[low_cspr])
    return [(label, taps, p) for label, taps, p in firmware.preload_candidates(LENGTH_KM, gain)]


def trial_blocks(lanes):
    return -(-TRIAL_SYMBOLS // (lanes // 2))


def start_settings(word, codes):
    """AGC gain at the table scale, NCO at the link offset, a fast carrier
    loop while the LMS is frozen."""
    gain = int(round(256 * 256 / np.mean(codes)))
    return {
        rm.AGC_CTRL: 0x82,
        rm.AGC_GAIN_SET: gain,
        rm.CARRIER_CTRL: 0x30,
        rm.NCO_FREQ: (-word) % (1 << 32),
        rm.LMS_CTRL: lms_ctrl(freeze=1),
        rm.MSE_CTRL: 4,
    }


SWAP_SETTINGS = {
    rm.CARRIER_CTRL: 0x60,
    rm.LMS_CTRL: lms_ctrl(),
    rm.MSE_CTRL: 6,
}


def float_baseband(codes, word, low_cspr):
    """Float receiver of the build with the 63-tap least-squares Hilbert FIR."""
    fir = targets.hilbert_firs()["least-squares 63"]
    intensity = targets.float_intensity(codes)
    if not low_cspr:
        return float_rx.receive(intensity, word, fir=fir)["baseband"]
    interpolator, decimator = targets.upsampler_filters()
    return float_rx.receive_upsampled(intensity, word, interpolator, decimator,
                                      floor=targets.LOG_FLOOR_RESET, fir=fir)["baseband"]


def optimum_taps(baseband, symbols, offset, gain):
    """Least-squares float taps as FFE taps and window phase p, for a build
    whose baseband sample n is float sample offset + n times gain."""
    _, delay, taps = targets.best_float_ffe(baseband, symbols, 100, 30_000)
    return np.sqrt(10.0) * taps / gain, (delay - offset) % 2


def block_mse(z, symbols):
    """Output MSE per block against the transmitted symbols, with the symbol
    lag and complex gain found on the last STEADY_BLOCKS blocks."""
    soft = z.ravel()
    tail = soft[-STEADY_BLOCKS * z.shape[1]:]
    lag, fit = targets.find_lag(tail[:6000], symbols)
    lag -= soft.size - tail.size
    reference = np.sqrt(10.0) * symbols[lag:lag + soft.size].reshape(z.shape)
    return targets.data_mse(z, reference), lag, fit


def figures(z, symbols, optimum_z, dd_block):
    """The convergence figures of the requirement for the run from the
    preload (z), counted from the swap, against the steady state of the run
    from the least-squares taps (optimum_z)."""
    mse, lag, fit = block_mse(z, symbols)
    optimum_mse, _, optimum_fit = block_mse(optimum_z, symbols)
    steady = np.mean(mse[-STEADY_BLOCKS:])
    optimum = np.mean(optimum_mse[-STEADY_BLOCKS:])
    smooth = np.convolve(mse, np.ones(WINDOW) / WINDOW, mode="valid")  # entry i ends at block i+WINDOW-1
    limit = optimum * 10 ** (CONVERGENCE_BOUND_DB / 10)
    last_block = CONVERGENCE_SYMBOLS // z.shape[1] - 1  # last block that ends by symbol 30,000
    at_target = smooth[last_block - WINDOW + 1]
    reached = np.nonzero(smooth <= limit)[0]
    above = np.nonzero(smooth > limit)[0]
    start = np.mean(mse[:WINDOW])
    return {
        "lag": lag,
        "gain": fit,
        "start_db": targets.db(start),
        "dd_block": dd_block,
        "steady_db": targets.db(steady),
        "target_db": targets.db(at_target),
        "above_db": targets.db(at_target / optimum),
        "first_symbols": (int(reached[0]) + WINDOW) * z.shape[1] if reached.size else None,
        "settled_symbols": ((int(above[-1]) + 1 + WINDOW) * z.shape[1] if above.size
                            else WINDOW * z.shape[1]),
        "trace_db": [targets.db(np.mean(mse[first:first + 100])) for first in range(0, 1000, 100)],
        "dd_steady_db": targets.db(np.mean(targets.dd_mse(z)[-STEADY_BLOCKS:])),
        "optimum_db": targets.db(optimum),
        "optimum_start_db": targets.db(np.mean(optimum_mse[:WINDOW])),
        "optimum_gain": abs(optimum_fit) / np.sqrt(10.0),
        "steady_above_db": targets.db(steady / optimum),
        "passed": bool(at_target <= limit),
    }


def describe(result):
    return (f"output MSE at the swap {result['start_db']:.2f} dB, DD mode from block "
            f"{result['dd_block']} after the swap, at {CONVERGENCE_SYMBOLS} symbols "
            f"{result['target_db']:.2f} dB ({result['above_db']:+.2f} dB against the steady state "
            f"{result['optimum_db']:.2f} dB that the LMS holds from the least-squares taps); "
            f"within 1 dB of it after {result['first_symbols']} symbols, and from "
            f"{result['settled_symbols']} symbols on; per 100 blocks "
            + " ".join(f"{value:.2f}" for value in result["trace_db"])
            + f" dB; the run's own steady state {result['steady_db']:.2f} dB (last {STEADY_BLOCKS} "
            f"of {RUN_BLOCKS} blocks, {result['steady_above_db']:+.2f} dB against the "
            f"least-squares taps' run, which starts at {result['optimum_start_db']:.2f} dB at gain "
            f"{result['optimum_gain']:.3f}); decision-directed MSE steady "
            f"{result['dd_steady_db']:.2f} dB; output gain "
            f"{abs(result['gain']) / np.sqrt(10.0):.3f} of the grid at "
            f"{np.degrees(np.angle(result['gain'])):.0f} deg")


def reading(values):
    """Mean of repeated (LMS_Z2, LMS_Z4, MSE) reads, as register values."""
    return tuple(int(round(value)) for value in np.mean(np.array(values, dtype=float), axis=0))


def trial_figures(values):
    """K and the MSE register in dB of one trial's reading."""
    z2, z4, mse = values
    return firmware.k_reading(z2, z4), targets.db(max(mse, 1) / 65536)


def search_text(trials, best):
    return "; ".join("{} : K {:.3f}, MSE register {:.2f} dB".format(label, *trial_figures(values))
                     + (" (chosen)" if index == best else "")
                     for index, (label, _, values) in enumerate(trials))


# MODEL RUN
class ModelBench:
    """The bit-exact model of the whole top, driven through its register port
    with the same sequence as the simulator run."""

    IDLE = {"psel": 0, "penable": 0, "pwrite": 0, "paddr": 0, "pwdata": 0, "pstrb": 0}

    def __init__(self, lanes, low_cspr, codes):
        from test_lowcspr import TopModel

        self.model = TopModel(lanes, low_cspr)
        self.blocks = stimulus.blocks(np.asarray(codes), lanes)
        self.position = 0
        self.valid = 0
        self.cycle = 0
        self.records = None  # (cycle, swap, z) of every valid phase tracker block
        self.inputs = None  # FFE input blocks, for the alignment

    def tick(self, rst_n=1, apb=None):
        data = self.blocks[self.position % len(self.blocks)]
        if self.valid:
            self.position += 1
        port = {"rst_n": rst_n, "adc_valid": self.valid, "adc_data": data, "tready": 1,
                **(apb or self.IDLE)}
        regs_out, _, _, _ = self.model.step(port)
        self.cycle += 1
        cpr = self.model.equalizer.current.cpr
        if self.records is not None and cpr.valid:
            self.records.append((self.cycle, cpr.swap,
                                 (cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE))
        front = self.model.recon.outputs[self.model.front]
        if self.inputs is not None and front.valid:
            self.inputs.append((self.cycle, (front.data[0] + 1j * front.data[1])
                                / targets.FIELD_SCALE))
        return regs_out

    def transfer(self, write, address, data=0):
        setup = {"psel": 1, "penable": 0, "pwrite": int(write), "paddr": address,
                 "pwdata": data if write else 0, "pstrb": 0xF if write else 0}
        self.tick(apb=setup)
        for _ in range(64):
            regs_out = self.tick(apb={**setup, "penable": 1})
            if regs_out.pready:
                assert not regs_out.pslverr, f"PSLVERR at 0x{address:03x}"
                return regs_out.prdata
        raise AssertionError(f"no PREADY at 0x{address:03x}")

    def cycles(self, count):
        for _ in range(count):
            self.tick()

    def wait_not_busy(self):
        for _ in range(200):
            if not self.transfer(False, rm.STATUS) & rm.STATUS_APPLY_BUSY:
                return
        raise AssertionError("STATUS.APPLY_BUSY stayed set")

    def apply(self, settings):
        self.wait_not_busy()
        for address, value in settings.items():
            self.transfer(True, address, value)
        self.transfer(True, rm.CMD, rm.CMD_APPLY)

    def inactive_bank(self):
        return int(not self.transfer(False, rm.STATUS) & rm.STATUS_ACTIVE_BANK)

    def load_bank(self, bank, taps, p):
        self.wait_not_busy()
        for index, word in enumerate(firmware.tap_words(taps)):
            self.transfer(True, rm.TAP_INDEX, index | bank << 8)
            self.transfer(True, rm.TAP_WDATA, word)
        self.transfer(True, rm.TAP_INDEX, firmware.TAPS | bank << 8)
        self.transfer(True, rm.TAP_WDATA, p)

    def search(self, candidates):
        """Each candidate swapped in with the LMS frozen, ranked by the
        running K; returns the index of the best and the trials."""
        trials = []
        for index, (label, taps, p) in enumerate(candidates):
            bank = self.inactive_bank()
            self.load_bank(bank, taps, p)
            self.apply({rm.FFE_CTRL: bank})
            self.cycles(trial_blocks(self.model.equalizer.lanes))
            values = []
            for _ in range(READINGS):
                values.append([self.transfer(False, address)
                               for address in (rm.LMS_Z2, rm.LMS_Z4, rm.MSE)])
                self.cycles(10)
            trials.append((label, p, reading(values)))
        return firmware.rank_candidates([trial[2] for trial in trials])[0], trials

    def swap_run(self, bank, taps, p, settings, blocks):
        """Load a bank, swap it in and return ``blocks`` phase tracker blocks
        from the first one equalized with it, and the block of the first
        DD mode from there."""
        self.load_bank(bank, taps, p)
        self.records = []
        self.modes = []
        self.apply({**settings, rm.FFE_CTRL: bank})
        while not any(record[1] for record in self.records) or len(self.records) < blocks + 60:
            self.tick()
            self.modes.append((self.cycle, self.model.equalizer.current.lms.dd_mode))
        first = next(index for index, record in enumerate(self.records) if record[1])
        kept = self.records[first:first + blocks]
        self.records = None
        cycles = np.array([record[0] for record in kept])
        assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
        entries = [cycle for cycle, dd in self.modes if dd and cycle > cycles[0]]
        dd_block = int(entries[0] - 1 - cycles[0]) if entries else None
        return np.array([record[2] for record in kept]), dd_block

    def alignment(self, baseband):
        """Offset and gain of the FFE input against the float baseband."""
        self.inputs = []
        while len(self.inputs) < ALIGN_BLOCKS:
            self.tick()
        samples = np.concatenate([block for _, block in self.inputs])
        self.inputs = None
        return targets.find_lag(samples, baseband)


def model_run(lanes, low_cspr, seed, blocks=RUN_BLOCKS):
    """The convergence run on the model alone; returns the figures."""
    link, codes, sampling_phase = reference_link(seed, low_cspr)
    word = stimulus.offset_word(link.offset_hz)
    bench = ModelBench(lanes, low_cspr, codes)
    for _ in range(5):
        bench.tick(rst_n=0)
    bench.valid = 1
    bench.apply(start_settings(word, codes))
    bench.cycles(SETTLE_CYCLES)
    candidates = preload_candidates(low_cspr)
    best, trials = bench.search(candidates)
    label, taps, p = candidates[best]
    z, dd_block = bench.swap_run(bench.inactive_bank(), taps, p, SWAP_SETTINGS, blocks)
    mode = bench.model.equalizer.current.lms.dd_mode

    baseband = float_baseband(codes, word, low_cspr)
    offset, gain = bench.alignment(baseband)
    taps, optimum_p = optimum_taps(baseband, link.symbols, offset, gain)
    optimum_z, _ = bench.swap_run(bench.inactive_bank(), taps, optimum_p, {}, REFERENCE_BLOCKS)
    result = figures(z, link.symbols, optimum_z, dd_block)
    result["sampling_phase"] = sampling_phase
    result["mode"] = mode
    result["search"] = search_text(trials, best)
    return result


# SIMULATOR RUN
@cocotb.test()
async def test_convergence(dut):
    """Reference link of the build at 40 km with a random sampling phase: the
    firmware helper's candidates for 40 km tried with the LMS frozen and
    ranked by the running K, the best swapped in with the LMS at 2^-10.
    Counted from the swap, the output MSE over the blocks just before symbol
    30,000 must lie within 1 dB of the steady state that the LMS holds from
    the least-squares float taps of the same link."""
    from test_targets import TopEnv, cpr_symbols, measure_alignment, record_result

    link, codes, sampling_phase = reference_link(SEED, LOW_CSPR)
    word = stimulus.offset_word(link.offset_hz)
    env = TopEnv(dut, "convergence on the reference link")
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("cpr_swap", dut.u_cpr.o_swap)
    env.flag("dd_mode", dut.u_lms.o_dd_mode)
    await env.apply(start_settings(word, codes))
    await env.cycles(SETTLE_CYCLES)

    async def inactive_bank():
        return int(not await env.read(rm.STATUS) & rm.STATUS_ACTIVE_BANK)

    async def load(bank, taps, p):
        await env.wait_not_busy()
        for index, tap_word in enumerate(firmware.tap_words(taps)):
            await env.write(rm.TAP_INDEX, index | bank << 8)
            await env.write(rm.TAP_WDATA, tap_word)
        await env.write(rm.TAP_INDEX, firmware.TAPS | bank << 8)
        await env.write(rm.TAP_WDATA, p)

    async def swap_run(bank, taps, p, settings, blocks):
        await load(bank, taps, p)
        env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
        env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
        start = await env.apply({**settings, rm.FFE_CTRL: bank})
        await env.cycles(blocks + 60)
        cycles, z = cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
        swaps = [cycle for cycle in env.flags["cpr_swap"][1] if cycle >= start]
        assert swaps, "no phase tracker block flagged with the swap"
        keep = cycles >= swaps[0]
        cycles, z = cycles[keep][:blocks], z[keep][:blocks]
        assert cycles.size == blocks, f"only {cycles.size} blocks recorded"
        assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
        entries = [cycle for cycle in env.flags["dd_mode"][1] if cycle > cycles[0]]
        dd_block = int(entries[0] - 1 - cycles[0]) if entries else None
        return z, dd_block

    # preload search with the LMS frozen, ranked by the running K
    candidates = preload_candidates(LOW_CSPR)
    trials = []
    for index, (label, taps, p) in enumerate(candidates):
        bank = await inactive_bank()
        await load(bank, taps, p)
        await env.apply({rm.FFE_CTRL: bank})
        await env.cycles(trial_blocks(LANES))
        values = []
        for _ in range(READINGS):
            values.append([await env.read(address) for address in (rm.LMS_Z2, rm.LMS_Z4, rm.MSE)])
            await env.cycles(10)
        trials.append((label, p, reading(values)))
    best = firmware.rank_candidates([trial[2] for trial in trials])[0]
    label, taps, p = candidates[best]
    env.log(f"preload search: {search_text(trials, best)}")

    env.flags["dd_mode"][1].clear()
    z, dd_block = await swap_run(await inactive_bank(), taps, p, SWAP_SETTINGS, RUN_BLOCKS)
    status = await env.read(rm.STATUS)
    mse_register = await env.read(rm.MSE)
    changes = await env.read(rm.MODE_CHANGE_COUNT)

    fir = targets.hilbert_firs()["least-squares 63"]
    floor = targets.LOG_FLOOR_RESET if LOW_CSPR else 1e-6
    _, offset, gain, _ = await measure_alignment(env, codes, word, fir, floor=floor)
    taps, optimum_p = optimum_taps(float_baseband(codes, word, LOW_CSPR), link.symbols, offset,
                                   gain)
    optimum_z, _ = await swap_run(await inactive_bank(), taps, optimum_p, {}, REFERENCE_BLOCKS)
    seconds = env.finish()

    result = figures(z, link.symbols, optimum_z, dd_block)
    build = "low-CSPR" if LOW_CSPR else "2-sps"
    cspr_db = CSPR_DB[LOW_CSPR]
    env.log(f"{build} reference link, CSPR {cspr_db:.0f} dB, 40 km, sampling phase "
            f"{sampling_phase:.3f} samples, preload {label} (p {optimum_p} for the float "
            f"taps); " + describe(result)
            + "; at the end of the run MSE register "
            f"{targets.db(max(mse_register, 1) / 65536):.2f} dB, DD mode "
            f"{bool(status & rm.STATUS_DD_MODE)}, MODE_CHANGE_COUNT {changes}; "
            f"{seconds:.1f} s wall")

    name = "convergence_reference"
    record_result(name, "link", f"{build} 16-QAM 40 km CSPR {cspr_db:.0f} dB SNR 20 dB roll-off "
                  f"0.1 sampling phase {sampling_phase:.3f}", "-", "-", True)
    record_result(name, "preload chosen by the running K", label, "-", "-", True)
    for trial_label, _, values in trials:
        k, mse = trial_figures(values)
        record_result(name, f"trial {trial_label}: K, MSE register", f"{k:.3f} {mse:.2f}", "-",
                      "-, dB", True)
    record_result(name, "output MSE at the swap", f"{result['start_db']:.2f}", "-", "dB", True)
    record_result(name, "block of the DD entry after the swap", result["dd_block"], "-", "blocks",
                  True)
    record_result(name, "steady-state output MSE from the least-squares float taps",
                  f"{result['optimum_db']:.2f}", "-", "dB", True)
    record_result(name, f"output MSE just before {CONVERGENCE_SYMBOLS} symbols",
                  f"{result['target_db']:.2f}", "-", "dB", True)
    record_result(name, f"MSE against that steady state at {CONVERGENCE_SYMBOLS} symbols",
                  f"{result['above_db']:+.2f}", f"<= {CONVERGENCE_BOUND_DB}", "dB",
                  result["passed"])
    record_result(name, "symbols to within 1 dB", result["first_symbols"],
                  f"<= {CONVERGENCE_SYMBOLS}", "symbols", result["passed"])
    record_result(name, "symbols to stay within 1 dB", result["settled_symbols"], "-", "symbols",
                  True)
    record_result(name, "the run's own steady-state output MSE", f"{result['steady_db']:.2f}", "-",
                  "dB", True)
    record_result(name, "steady-state output gain against the grid",
                  f"{abs(result['gain']) / np.sqrt(10.0):.3f}", "-", "-", True)
    record_result(name, "decision-directed mode at the end of the run, mode changes",
                  f"{bool(status & rm.STATUS_DD_MODE)} {changes}", "-", "-", True)
    record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert result["passed"], (f"MSE {result['above_db']:+.2f} dB against the steady state from "
                              f"the least-squares taps at {CONVERGENCE_SYMBOLS} symbols")


def main():
    parser = argparse.ArgumentParser(description="convergence run on the model alone")
    parser.add_argument("--lanes", type=int, default=140)
    parser.add_argument("--low-cspr", type=int, default=0)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--blocks", type=int, default=RUN_BLOCKS)
    options = parser.parse_args()
    started = time.monotonic()
    result = model_run(options.lanes, options.low_cspr, options.seed, options.blocks)
    print(f"model, {options.lanes} lanes, low-CSPR {options.low_cspr}, seed {options.seed}, "
          f"sampling phase {result['sampling_phase']:.3f}; preload search: {result['search']}; "
          + describe(result)
          + f"; DD mode at the end {result['mode']}; "
          f"{'pass' if result['passed'] else 'FAIL'}; {time.monotonic() - started:.0f} s")
    return 0 if result["passed"] else 1


if __name__ == "__main__":
    sys.exit(main())
