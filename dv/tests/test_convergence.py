import argparse
import os
import sys
import time

import cocotb
import numpy as np

from model import firmware, stimulus, targets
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
CSPR_DB = 6.0 if LOW_CSPR else 10.0
LINK_SYMBOLS = 260_000
SETTLE_CYCLES = 150
RUN_BLOCKS = 3000
STEADY_BLOCKS = 1000
WINDOW = 10  # blocks in the running mean
PRELOAD_BANK = 1
PRELOAD_P = 0


def lms_ctrl(step_k=STEP_K, freeze=0):
    return step_k | freeze << 8


def reference_link(seed, low_cspr):
    """The reference link of a build at 40 km with a random sampling phase."""
    rng = np.random.default_rng(seed)
    sampling_phase = float(rng.uniform(0.0, 2.0))
    cspr_db = 6.0 if low_cspr else 10.0
    config = stimulus.LinkConfig(order=16, cspr_db=cspr_db, snr_db=20.0, rolloff=0.1,
                                 length_km=LENGTH_KM)
    link = stimulus.make_link(rng, LINK_SYMBOLS, config)
    delayed = targets.fractional_delay(link.intensity, sampling_phase)
    codes = stimulus.quantize(delayed, config.adc_scale, config.dark_level)
    return link, codes, sampling_phase


def preload_taps(low_cspr):
    return firmware.inverse_dispersion_taps(LENGTH_KM, firmware.preload_gain(6.0 if low_cspr else 10.0))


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
    rm.FFE_CTRL: PRELOAD_BANK,
    rm.CARRIER_CTRL: 0x60,
    rm.LMS_CTRL: lms_ctrl(),
    rm.MSE_CTRL: 6,
}


def figures(z, symbols):
    """Output MSE per block from the swap on, against the transmitted
    symbols, and the convergence figures of the requirement."""
    soft = z.ravel()
    tail = soft[-STEADY_BLOCKS * z.shape[1]:]
    lag, fit = targets.find_lag(tail[:6000], symbols)
    lag -= soft.size - tail.size
    reference = np.sqrt(10.0) * symbols[lag:lag + soft.size].reshape(z.shape)
    mse = targets.data_mse(z, reference)
    steady = np.mean(mse[-STEADY_BLOCKS:])
    smooth = np.convolve(mse, np.ones(WINDOW) / WINDOW, mode="valid")  # entry i ends at block i+WINDOW-1
    limit = steady * 10 ** (CONVERGENCE_BOUND_DB / 10)
    target_block = CONVERGENCE_SYMBOLS // z.shape[1]  # last block inside the window
    at_target = smooth[target_block - WINDOW + 1]
    reached = np.nonzero(smooth <= limit)[0]
    above = np.nonzero(smooth > limit)[0]
    start = np.mean(mse[:WINDOW])
    return {
        "lag": lag,
        "gain": fit,
        "start_db": targets.db(start),
        "steady_db": targets.db(steady),
        "target_db": targets.db(at_target),
        "above_db": targets.db(at_target / steady),
        "first_symbols": (int(reached[0]) + WINDOW) * z.shape[1] if reached.size else None,
        "settled_symbols": ((int(above[-1]) + 1 + WINDOW) * z.shape[1] if above.size
                            else WINDOW * z.shape[1]),
        "trace_db": [targets.db(np.mean(mse[first:first + 100])) for first in range(0, 1000, 100)],
        "dd_steady_db": targets.db(np.mean(targets.dd_mse(z)[-STEADY_BLOCKS:])),
        "passed": bool(at_target <= limit),
    }


def describe(result):
    return (f"output MSE at start {result['start_db']:.2f} dB, at {CONVERGENCE_SYMBOLS} symbols "
            f"{result['target_db']:.2f} dB ({result['above_db']:.2f} dB above steady state), "
            f"steady state {result['steady_db']:.2f} dB (last {STEADY_BLOCKS} of {RUN_BLOCKS} "
            f"blocks); within 1 dB after {result['first_symbols']} symbols, and from "
            f"{result['settled_symbols']} symbols on; per 100 blocks "
            + " ".join(f"{value:.2f}" for value in result["trace_db"])
            + f" dB; decision-directed MSE steady {result['dd_steady_db']:.2f} dB; output gain "
            f"{abs(result['gain']) / np.sqrt(10.0):.3f} of the grid at "
            f"{np.degrees(np.angle(result['gain'])):.0f} deg")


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
        self.recording = False
        self.records = []  # (cycle, swap, z) of every valid phase tracker block

    def tick(self, rst_n=1, apb=None):
        data = self.blocks[self.position % len(self.blocks)]
        if self.valid:
            self.position += 1
        port = {"rst_n": rst_n, "adc_valid": self.valid, "adc_data": data, "tready": 1,
                **(apb or self.IDLE)}
        regs_out, _, _, _ = self.model.step(port)
        self.cycle += 1
        cpr = self.model.equalizer.current.cpr
        if self.recording and cpr.valid:
            self.records.append((self.cycle, cpr.swap, (cpr.z_i + 1j * cpr.z_q) / targets.SOFT_SCALE))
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

    def apply(self, settings):
        for _ in range(200):
            if not self.transfer(False, rm.STATUS) & rm.STATUS_APPLY_BUSY:
                break
        else:
            raise AssertionError("STATUS.APPLY_BUSY stayed set")
        for address, value in settings.items():
            self.transfer(True, address, value)
        self.transfer(True, rm.CMD, rm.CMD_APPLY)

    def load_bank(self, bank, taps, p):
        for index, word in enumerate(firmware.tap_words(taps)):
            self.transfer(True, rm.TAP_INDEX, index | bank << 8)
            self.transfer(True, rm.TAP_WDATA, word)
        self.transfer(True, rm.TAP_INDEX, firmware.TAPS | bank << 8)
        self.transfer(True, rm.TAP_WDATA, p)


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
    bench.load_bank(PRELOAD_BANK, preload_taps(low_cspr), PRELOAD_P)
    bench.recording = True
    bench.apply(SWAP_SETTINGS)
    while sum(1 for record in bench.records if record[1]) == 0 or len(bench.records) < blocks + 60:
        bench.tick()
    first = next(index for index, record in enumerate(bench.records) if record[1])
    kept = bench.records[first:first + blocks]
    cycles = np.array([record[0] for record in kept])
    assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
    result = figures(np.array([record[2] for record in kept]), link.symbols)
    result["sampling_phase"] = sampling_phase
    result["mode"] = bench.model.equalizer.current.lms.dd_mode
    return result


# SIMULATOR RUN
@cocotb.test()
async def test_convergence(dut):
    """Reference link of the build at 40 km with a random sampling phase:
    taps for 40 km of dispersion alone preloaded into the inactive bank and
    swapped in with the LMS at 2^-10; output MSE within 1 dB of steady state
    in 30,000 symbols."""
    from test_targets import TopEnv, cpr_symbols, record_result

    link, codes, sampling_phase = reference_link(SEED, LOW_CSPR)
    word = stimulus.offset_word(link.offset_hz)
    taps = preload_taps(LOW_CSPR)
    env = TopEnv(dut, "convergence on the reference link")
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("cpr_swap", dut.u_cpr.o_swap)
    await env.apply(start_settings(word, codes))
    await env.cycles(SETTLE_CYCLES)

    await env.wait_not_busy()
    for index, tap_word in enumerate(firmware.tap_words(taps)):
        await env.write(rm.TAP_INDEX, index | PRELOAD_BANK << 8)
        await env.write(rm.TAP_WDATA, tap_word)
    await env.write(rm.TAP_INDEX, firmware.TAPS | PRELOAD_BANK << 8)
    await env.write(rm.TAP_WDATA, PRELOAD_P)
    env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
    env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
    start = await env.apply(SWAP_SETTINGS)
    await env.cycles(RUN_BLOCKS + 60)
    records_i, records_q = env.stop_probe("z_i"), env.stop_probe("z_q")
    status = await env.read(rm.STATUS)
    mse_register = await env.read(rm.MSE)
    seconds = env.finish()

    cycles, z = cpr_symbols(records_i, records_q)
    swaps = [cycle for cycle in env.flags["cpr_swap"][1] if cycle >= start]
    assert swaps, "no phase tracker block flagged with the swap"
    keep = cycles >= swaps[0]
    cycles, z = cycles[keep][:RUN_BLOCKS], z[keep][:RUN_BLOCKS]
    assert cycles.size == RUN_BLOCKS, f"only {cycles.size} blocks recorded"
    assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
    result = figures(z, link.symbols)
    build = "low-CSPR" if LOW_CSPR else "2-sps"
    env.log(f"{build} reference link, CSPR {CSPR_DB:.0f} dB, 40 km, sampling phase "
            f"{sampling_phase:.3f} samples, preload for {LENGTH_KM:.0f} km of dispersion at gain "
            f"{firmware.preload_gain(CSPR_DB):.2f}, p {PRELOAD_P}; " + describe(result)
            + f"; MSE register {targets.db(max(mse_register, 1) / 65536):.2f} dB, DD mode "
            f"{bool(status & rm.STATUS_DD_MODE)}; {seconds:.1f} s wall")

    name = "convergence_reference"
    record_result(name, "link", f"{build} 16-QAM 40 km CSPR {CSPR_DB:.0f} dB SNR 20 dB roll-off "
                  f"0.1 sampling phase {sampling_phase:.3f}", "-", "-", True)
    record_result(name, "output MSE at start", f"{result['start_db']:.2f}", "-", "dB", True)
    record_result(name, "steady-state output MSE", f"{result['steady_db']:.2f}", "-", "dB", True)
    record_result(name, f"MSE above steady state at {CONVERGENCE_SYMBOLS} symbols",
                  f"{result['above_db']:.2f}", f"<= {CONVERGENCE_BOUND_DB}", "dB",
                  result["passed"])
    record_result(name, "symbols to within 1 dB", result["first_symbols"],
                  f"<= {CONVERGENCE_SYMBOLS}", "symbols", result["passed"])
    record_result(name, "steady-state output gain against the grid",
                  f"{abs(result['gain']) / np.sqrt(10.0):.3f}", "-", "-", True)
    record_result(name, "decision-directed mode at the end", bool(status & rm.STATUS_DD_MODE),
                  "-", "-", True)
    record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert result["passed"], (f"MSE {result['above_db']:.2f} dB above steady state at "
                              f"{CONVERGENCE_SYMBOLS} symbols")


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
          f"sampling phase {result['sampling_phase']:.3f}: " + describe(result)
          + f"; DD mode at the end {result['mode']}; "
          f"{'pass' if result['passed'] else 'FAIL'}; {time.monotonic() - started:.0f} s")
    return 0 if result["passed"] else 1


if __name__ == "__main__":
    sys.exit(main())
