import copy
import os

import cocotb
import numpy as np

import test_startup as startup
import test_targets as bench
from model import float_rx, stimulus, targets
from model import regs as rm

LANES = startup.LANES
SYMBOLS = LANES // 2
SEED = int(os.environ.get("BQK_SEED", "1"))

# LINK
LINK = {"order": 16, "rolloff": 0.01, "cspr_db": 14.0, "length_km": 0.0,
        "offset_hz": 0.255 * stimulus.SAMPLES_PER_SYMBOL * stimulus.BAUD, "adc_scale": 70.0}
BEAT_SNR_DB = 35.0  # against the carrier-signal beat alone
LINK_BLOCKS = 9000  # blocks of stimulus, past every limit below

# START SEQUENCE
RESET_CYCLES = 4
IDLE_CYCLES = 2
SPIKE_TAP = 13
SPIKE_WORD = 0x2A0  # 0.656, 1/16 of the reset spike
SPIKE_P = 1
BANK = 1
SETTINGS = ((rm.AGC_GAIN_SET, 0x3A8), (rm.AGC_CTRL, 0x92), (rm.NCO_FREQ, 0x4147AE14),
            (rm.CARRIER_CTRL, 0x40))

# LIMITS
CHANGE_LIMIT = 1  # mode changes after the first entry, a final re-entry included
CHANGE_STOP = 4  # changes after the first entry that end the run at once
WINDOW_BLOCKS = 100  # output blocks per MSE figure, as in the start-up study
CONVERGED_DB = 1.0  # window MSE over the float receiver's least-squares FFE
# The start-up study of the LMS notes judges a start from the reset spike
# after 4,000 blocks at k = 10. This spike is 24 dB below it, so the RD stage
# first gets one such span to raise the gain and the DD stage a second one.
CONVERGED_LIMIT = 8000  # cycles from the release of i_rst_n
HOLD_BLOCKS = 300  # DD mode held after the converged window
POLL_BLOCKS = 50


def beat_link(rng, symbols):
    """The link with its noise set against the carrier-signal beat. The
    stimulus sets the noise against the whole detected AC power, so a draw
    from a copy of the generator measures the ratio of the two first."""
    config = stimulus.LinkConfig(snr_db=BEAT_SNR_DB, **LINK)
    trial = stimulus.make_link(copy.deepcopy(rng), symbols, config)
    field = trial.extra["fine_field"]
    beat = 2 * trial.carrier * np.real(field - trial.carrier)
    excess = targets.db(np.var(np.abs(field) ** 2) / np.var(beat))
    config = stimulus.LinkConfig(snr_db=BEAT_SNR_DB + excess, **LINK)
    return stimulus.make_link(rng, symbols, config), excess


def float_reference(link):
    """Output MSE of the low-CSPR float receiver's least-squares 25-tap FFE
    on the link's codes, against the sent symbols."""
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    interpolator, decimator = targets.upsampler_filters()
    intensity = targets.float_intensity(link.codes[:200_000])
    baseband = float_rx.receive_upsampled(intensity, word, interpolator, decimator,
                                          floor=targets.LOG_FLOOR_RESET, fir=fir)["baseband"]
    snr, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000)
    z = targets.window_matrix(baseband, 100, 30_000, delay) @ taps
    sent = np.sqrt(10.0) * link.symbols[100:30_100]
    return snr, float(np.mean(targets.data_mse(np.sqrt(10.0) * z[None, :], sent[None, :])))


def start_writes():
    """APB writes of the start, in order."""
    writes = list(SETTINGS)
    for tap in range(targets.TAPS):
        writes += [(rm.TAP_INDEX, BANK << 8 | tap),
                   (rm.TAP_WDATA, SPIKE_WORD if tap == SPIKE_TAP else 0)]
    writes += [(rm.TAP_INDEX, BANK << 8 | targets.TAPS), (rm.TAP_WDATA, SPIKE_P),
               (rm.FFE_CTRL, BANK), (rm.CMD, rm.CMD_APPLY)]
    return writes


class StartupWatch(startup.StartupEnv):
    """Bench that also keeps the cycles of the design's mode change pulses."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.pulses = []

    def compare_lms(self, c):
        super().compare_lms(c)
        if self.sample(self.dut.u_lms.o_mode_change):
            equalizer = self.model.equalizer
            self.pulses.append((c, equalizer.running / (10 << 18), equalizer.current.mse.mse))

    async def until(self, cycle):
        while self.cycle < cycle:
            await self.cycle_event.wait()


@cocotb.test()
async def test_startup_clean_link(dut):
    """Clean 16-QAM link at 14 dB CSPR and 35 dB SNR, from i_rst_n with the
    AGC gain set, the NCO at the offset and a spike of 0.656 at tap 13
    preloaded in bank 1, the LMS at its reset settings: decision-directed
    mode is entered once and held, and the output MSE comes within 1 dB of
    the float receiver's within 8,000 cycles."""
    rng = np.random.default_rng(SEED)
    link, excess = beat_link(rng, LINK_BLOCKS * SYMBOLS)
    float_snr, float_mse = float_reference(link)

    # RESET, IDLE CYCLES AND WRITES
    env = StartupWatch(dut, "low-CSPR start-up")
    await env.start()
    env.background = env.stream_source(link.codes)
    env.queue.extend([{"valid": 0, "data": None, "rst_n": 0}] * RESET_CYCLES)
    released = RESET_CYCLES + 1  # first cycle with i_rst_n high and a valid block
    await env.until(released + IDLE_CYCLES)
    first_write = env.cycle
    aligned = True
    for address, value in start_writes():
        await env.write(address, value, aligned=aligned)
        aligned = False
    apply_cycle = first_write + 2 * len(start_writes()) - 1
    env.log(f"link: excess of the detected AC power over the beat {excess:.3f} dB, mean code "
            f"{np.mean(link.codes):.2f}; float receiver SNR {float_snr:.2f} dB, output MSE "
            f"{targets.db(float_mse):.2f} dB; i_rst_n released in cycle {released}, first APB "
            f"setup in cycle {first_write}, APPLY access in cycle {apply_cycle}")
    cpr = dut.u_cpr
    env.record("z", cpr.o_valid, cpr.o_z_i, cpr.o_z_q)

    # RUN UNTIL HELD, FAILED OR OUT OF TIME
    converged = None
    windows = []
    registers = []
    outcome = "limit"
    while True:
        await env.cycles(POLL_BLOCKS)
        now = env.cycle - released
        registers.append((now, await env.read(rm.MSE)))
        changes = [pulse[0] for pulse in env.pulses]
        after = len(changes) - 1 if changes else 0
        if after >= CHANGE_STOP:
            outcome = "changes"
            break
        records = env.recording["z"][2]
        in_dd = len(changes) % 2 == 1
        since = changes[-1] if changes else None
        if (converged is None and in_dd and len(records) >= WINDOW_BLOCKS
                and records[-WINDOW_BLOCKS][0] > since):
            _, z = startup.unpack(records[-WINDOW_BLOCKS:], SYMBOLS, 12)
            gain, mse = startup.output_figures(z / targets.SOFT_SCALE, link)
            windows.append((records[-1][0] - released, gain, mse))
            if targets.db(mse / float_mse) <= CONVERGED_DB:
                converged = records[-1][0] - released
        if converged is not None and now - converged >= HOLD_BLOCKS:
            outcome = "held"
            break
        if converged is None and now >= CONVERGED_LIMIT:
            break
    end = env.cycle - released
    status = await env.read(rm.STATUS)
    mse_register = await env.read(rm.MSE)
    z2, z4 = await env.read(rm.LMS_Z2), await env.read(rm.LMS_Z4)
    k_end = z4 * 2 ** 16 / z2 ** 2 if z2 else float("nan")
    _, z = startup.unpack(env.recording["z"][2][-WINDOW_BLOCKS:], SYMBOLS, 12)
    end_gain, end_mse = startup.output_figures(z / targets.SOFT_SCALE, link)
    env.background = env.idle_source()
    await env.drain()
    counted = (await env.check_counters(["mode_change"]))["mode_change"]

    # FIGURES
    changes = [(c - released, w, mse) for c, w, mse in env.pulses]
    first_entry = changes[0][0] if changes else None
    after = max(len(changes) - 1, 0)
    dd_end = bool(status & rm.STATUS_DD_MODE)
    held = converged is not None and outcome == "held" and after <= CHANGE_LIMIT and dd_end
    env.log("mode changes (cycle after release, model W in Es, model MSE register): "
            + "; ".join(f"{c} {'DD' if index % 2 == 0 else 'RD'} {w:.3f} 0x{mse:04x}"
                        for index, (c, w, mse) in enumerate(changes)))
    env.log(f"per {WINDOW_BLOCKS}-block window in DD mode (end cycle, gain, output MSE dB): "
            + "; ".join(f"{c} {gain:.3f} {targets.db(mse):.2f}" for c, gain, mse in windows))
    env.log(f"MSE register per {POLL_BLOCKS} cycles from cycle {registers[0][0]}: "
            + " ".join(f"{targets.db(max(value, 1) / 65536):.2f}" for _, value in registers))
    env.log(f"run ended by {outcome} at cycle {end}: first DD entry at {first_entry}, "
            f"{after} changes after it (limit {CHANGE_LIMIT}), MODE_CHANGE_COUNT {counted}; "
            f"converged window ends at {converged} (limit {CONVERGED_LIMIT}); at the end DD "
            f"{dd_end}, MSE register 0x{mse_register:04x} "
            f"({targets.db(max(mse_register, 1) / 65536):.2f} dB), K {k_end:.3f}, output gain "
            f"{end_gain:.3f}, MSE {targets.db(end_mse):.2f} dB against the float receiver's "
            f"{targets.db(float_mse):.2f} dB")
    statistics = env.model.equalizer.statistics
    env.log(f"model in step with the design: {statistics['mode_changes']} mode changes "
            f"({statistics['power_changes']} by the power, {statistics['mse_changes']} by the MSE, "
            f"{statistics['k_changes']} by K), {len(env.mismatches)} mismatches")

    name = "lowcspr_startup"
    bench.record_result(name, "float receiver output MSE", f"{targets.db(float_mse):.2f}", "-",
                        "dB", True)
    bench.record_result(name, "first DD entry", first_entry, "-", "cycles", first_entry is not None)
    bench.record_result(name, "mode changes after the first DD entry", after,
                        f"<= {CHANGE_LIMIT}", "-", after <= CHANGE_LIMIT)
    bench.record_result(name, "cycles to the converged window", converged,
                        f"<= {CONVERGED_LIMIT}", "cycles", converged is not None)
    bench.record_result(name, f"DD mode held {HOLD_BLOCKS} blocks after it", held, "True", "-",
                        held)
    bench.record_result(name, "output MSE, last window", f"{targets.db(end_mse):.2f}", "-", "dB",
                        True)
    assert after <= CHANGE_LIMIT, (f"{after} mode changes after the first DD entry at cycle "
                                   f"{first_entry}, run ended by {outcome} at cycle {end}")
    assert converged is not None, (f"output MSE not within {CONVERGED_DB} dB of the float "
                                   f"receiver's by cycle {CONVERGED_LIMIT}")
    assert held, f"DD mode not held after the converged window at cycle {converged}"
    env.finish(minimum=100)
