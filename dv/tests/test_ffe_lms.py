import os

import cocotb
import numpy as np
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge

from model import equalizer as eq
from model import regs as rm
from model import stimulus
from model.fixed import pack_lanes
from test_equalizer import EqEnv, lms_ctrl, saturate_both_rails

LANES = int(os.environ.get("BQK_LANES", "14"))
SEED = int(os.environ.get("BQK_SEED", "1"))
SHORT = LANES > 28
SYMBOLS = LANES // 2


def baseband(rng, symbols, order=16, rms=0.30, channel=None, phase_deg=0.0, snr_db=30.0):
    """Shaped QAM at 2 samples per symbol, through a T/2 channel, rotated, with
    noise, as signed 3.7 codes."""
    points, _ = stimulus.random_symbols(rng, symbols, order)
    upsampled = np.zeros(2 * symbols, dtype=complex)
    upsampled[::2] = points
    shaped = np.convolve(upsampled, stimulus.raised_cosine(0.1, 2, 16), mode="same")
    if channel is not None:
        shaped = np.convolve(shaped, channel, mode="same")
    shaped *= np.exp(1j * np.deg2rad(phase_deg))
    shaped *= rms / np.sqrt(np.mean(np.abs(shaped) ** 2))
    noise = rng.standard_normal((2, shaped.size)) * rms / np.sqrt(2) * 10 ** (-snr_db / 20)
    shaped = shaped + noise[0] + 1j * noise[1]
    codes_i = np.clip(np.round(shaped.real * 128), -512, 511).astype(np.int64)
    codes_q = np.clip(np.round(shaped.imag * 128), -512, 511).astype(np.int64)
    return codes_i, codes_q


class ForcedSource:
    """Drives the NCO output nets with a synthetic baseband, one block per
    cycle, so the FFE and the LMS engine see a controlled signal."""

    def __init__(self, env, codes_i, codes_q, valid_probability=1.0):
        self.env = env
        self.nco = env.units["nco"]
        self.blocks_i = stimulus.blocks(codes_i, LANES)
        self.blocks_q = stimulus.blocks(codes_q, LANES)
        self.index = 0
        self.valid_probability = valid_probability
        self.enabled = True
        env.watchers.append(self.drive)
        cocotb.start_soon(self.force_loop())

    async def force_loop(self):
        # Force at the falling edge, because a force made at the rising edge
        # can reach the registers that this same edge loads.
        while self.enabled:
            await FallingEdge(self.env.dut.i_clk)
            if self.enabled and self.env.forced is not None:
                valid, block_i, block_q = self.env.forced
                self.nco.o_valid.value = Force(valid)
                self.nco.o_i.value = Force(pack_lanes(block_i, 10))
                self.nco.o_q.value = Force(pack_lanes(block_q, 10))

    def drive(self, cycle, entry):
        if not self.enabled:
            return
        valid = 1
        if self.valid_probability < 1.0 and self.env.rng.random() > self.valid_probability:
            valid = 0
        block = self.index % len(self.blocks_i)
        self.env.forced = (valid, self.blocks_i[block], self.blocks_q[block])
        if valid:
            self.index += 1

    def release(self):
        self.enabled = False
        self.env.forced = None
        self.nco.o_valid.value = Release()
        self.nco.o_i.value = Release()
        self.nco.o_q.value = Release()


async def forced_env(dut, name, symbols, settings=None, valid_probability=1.0, **options):
    rng = np.random.default_rng(SEED + sum(map(ord, name)))
    env = EqEnv(dut, name)
    await env.start()
    await env.reset()
    codes_i, codes_q = baseband(rng, symbols, **options)
    env.source = ForcedSource(env, codes_i, codes_q, valid_probability)
    if settings:
        await env.apply(settings)
    return env


async def finish(env, minimum=50):
    await env.drain()
    env.source.release()
    env.finish(minimum=minimum, required=("ffe", "cpr", "lms", "tap_bank"))


ISI = np.array([0.05 - 0.02j, -0.12 + 0.05j, 1.0, 0.25 - 0.1j, -0.08 + 0.04j])


# TESTS
@cocotb.test()
async def test_convergence(dut):
    """A channel with ISI and a 20 degree rotation: the taps adapt in RD and
    then DD mode, and every update, accumulator and mode change is checked."""
    cycles = 600 if SHORT else 2500
    env = await forced_env(dut, "convergence", (cycles + 200) * SYMBOLS, channel=ISI,
                           phase_deg=20.0, snr_db=28.0,
                           settings={rm.LMS_CTRL: lms_ctrl(step_k=7),
                                     rm.LMS_MSE_ENTER: 0x1000, rm.LMS_MSE_EXIT: 0x1800})
    await env.cycles(cycles)
    start = env.history.get(env.cycle)
    dut._log.info(f"running MSE {start.mse.mse if start else None}, mode {env.model.mode}")
    await finish(env)
    assert env.model.statistics["dd_blocks"] > 0, "the model never reached DD mode"


@cocotb.test()
async def test_step_limits(dut):
    """Steps 2^-6 and 2^-16 (and clamped writes of 3 and 20), with leakage."""
    env = await forced_env(dut, "step limits", 900 * SYMBOLS, channel=ISI, phase_deg=-10.0)
    for step, leak in ((6, 0), (16, 0), (3, 9), (20, 0), (6, 12)):
        await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=step, leak=leak)})
        await env.cycles(120 if not SHORT else 60)
    await finish(env)


@cocotb.test()
async def test_gaps(dut):
    """Invalid block slots at the FFE input: gradients whose window holds a
    gap are dropped and the error symbol counter steps on valid blocks only."""
    env = await forced_env(dut, "gaps", 900 * SYMBOLS, valid_probability=0.9, channel=ISI,
                           settings={rm.LMS_CTRL: lms_ctrl(step_k=7)})
    await env.cycles(400 if not SHORT else 150)
    await finish(env)


@cocotb.test()
async def test_swap_with_updates_in_flight(dut):
    """Bank swaps while updates are in flight; updates computed for the old
    bank must be dropped, and the new bank adapts from its preload."""
    env = await forced_env(dut, "swap in flight", 900 * SYMBOLS, channel=ISI,
                           settings={rm.LMS_CTRL: lms_ctrl(step_k=6)})
    await env.cycles(60)
    rng = np.random.default_rng(SEED + 40)
    for bank in (1, 0, 1):
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[eq.CENTRE] = 10.5 + rng.uniform(-1, 1)
        taps[eq.CENTRE + 1] = rng.uniform(-1, 1) + 1j * rng.uniform(-1, 1)
        await env.wait_not_busy()
        await env.load_bank(bank, taps, p=int(rng.integers(0, 2)))
        await env.apply({rm.FFE_CTRL: bank})
        await env.cycles(int(rng.integers(40, 80)))
    await finish(env)


@cocotb.test()
async def test_guard_cases(dut):
    """All four (s, p) guard cases with adaptation running and the smallest
    threshold, then a soft reset after a shift and a snapshot of p."""
    env = await forced_env(dut, "guard cases", 1500 * SYMBOLS, channel=ISI,
                           settings={rm.LMS_CTRL: lms_ctrl(step_k=9, guard=1),
                                     rm.GUARD_CTRL: eq.D_LMS << 16 | 48})
    await env.cycles(40)
    bank = 1
    for position, p in ((14, 0), (14, 1), (10, 0), (10, 1)):
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[position] = 10.5
        await env.wait_not_busy()
        await env.load_bank(bank, taps, p=p)
        await env.apply({rm.FFE_CTRL: bank})
        await env.cycles(70)
        bank ^= 1
    shifts = env.model.statistics["shifts"]
    await env.write(rm.CTRL, 1)
    await env.cycles(5)
    await env.write(rm.CTRL, 0)
    await env.cycles(60)
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(6)
    await env.write(rm.SNAP_INDEX, 25)
    seen = await env.read(rm.SNAP_DATA)
    want = env.model.snapshot_word(25)
    await finish(env)
    assert shifts >= 4, f"only {shifts} guard shifts in the four cases"
    assert env.counts["slip"] >= 2, "fewer than two slips"
    assert seen == want, f"snapshot p {seen}, model {want}"


@cocotb.test()
async def test_saturation(dut):
    """A weak signal drives the centre tap into both rails; TAP_SAT is sticky."""
    base_ctrl = lms_ctrl(step_k=6, force=1)
    env = await forced_env(dut, "saturation", 1200 * SYMBOLS, rms=0.02,
                           settings={rm.LMS_CTRL: base_ctrl})
    await env.cycles(20)
    await saturate_both_rails(env, base_ctrl, cycles=20)
    await finish(env)


@cocotb.test()
async def test_soft_reset_in_loop(dut):
    """Soft resets while gradients are in flight, at several depths."""
    env = await forced_env(dut, "soft reset in loop", 900 * SYMBOLS, channel=ISI,
                           settings={rm.LMS_CTRL: lms_ctrl(step_k=7)})
    for hold in (0, 2, 9, 25):
        await env.cycles(50 + hold)
        await env.write(rm.CTRL, 1)
        await env.cycles(hold)
        await env.write(rm.CTRL, 0)
    await env.cycles(60)
    await finish(env)


# NEAR FULL SCALE
# The upper clamp of rho cannot act. An FFE output within its 12 bits has a
# block power of at most 512 and a ring error of at most FULL_SCALE_RHO
# (found over every power and every ring interval), so the probe only counts
# the clamp, and the test aims at that bound instead.
RHO_LIMIT = (1 << 17) - 1
R_LIMIT = 1 << 13  # sat14 of the RD factor r
FULL_SCALE_RHO = 26_224


class RingProbe:
    """Counts, per radius-directed block of the model, the ring errors that
    reach the upper clamp of rho and the factors r that saturate. It wraps
    the model's RD error for the length of one test."""

    def __init__(self):
        self.blocks = 0
        self.rho_max = 0
        self.power_max = 0
        self.power_last = 0
        self.clamp_blocks = 0
        self.r_high_blocks = [0, 0]  # by DEMAP_CTRL.QAM64
        self.r_low_blocks = [0, 0]
        self.e_sat_blocks = 0
        self.original = eq.lms_rd_error
        eq.lms_rd_error = self.rd_error

    def rd_error(self, a, b, qam64, power_n, offset=0, cm=0):
        s = a * a + b * b
        rho = (eq.nearest_ring(s, qam64, power_n, cm) - s + 64) >> 7
        rho = np.maximum(rho, -((power_n * eq.LMS_RING_FLOOR + (1 << 18)) >> 19))
        shift = eq.LMS_CM_COMMON_SHIFT if cm and qam64 else eq.LMS_COMMON_SHIFT
        common = ((eq.LMS_ES[qam64] << 14) - power_n) >> shift
        r = np.minimum(rho, RHO_LIMIT) + common - offset
        e_i, e_q = self.original(a, b, qam64, power_n, offset, cm)
        self.blocks += 1
        self.rho_max = max(self.rho_max, int(rho.max()))
        self.power_max = max(self.power_max, int(power_n))
        self.power_last = int(power_n)
        self.clamp_blocks += int(np.any(rho > RHO_LIMIT))
        self.r_high_blocks[qam64] += int(np.any(r >= R_LIMIT))
        self.r_low_blocks[qam64] += int(np.any(r < -R_LIMIT))
        rail = (1 << (eq.SOFT_W - 1))
        self.e_sat_blocks += int(np.any(np.abs(e_i) >= rail - 1) or np.any(np.abs(e_q) >= rail - 1))
        return e_i, e_q

    def close(self):
        eq.lms_rd_error = self.original

    def summary(self):
        return (f"{self.blocks} RD blocks, ring power up to {self.power_max / 2 ** 14:.1f}, rho up "
                f"to {self.rho_max} (clamp {RHO_LIMIT}, reached in {self.clamp_blocks} blocks), r "
                f"saturated high in {self.r_high_blocks} and low in {self.r_low_blocks} blocks "
                f"(16-QAM, 64-QAM), "
                f"errors at the rail in {self.e_sat_blocks} blocks, last ring power "
                f"{self.power_last / 2 ** 14:.1f}")


@cocotb.test()
async def test_full_scale_power(dut):
    """The FFE output near full scale in forced RD mode, from a centre tap
    near the rail on a strong input, in both QAM orders: the ring error comes
    within a quarter of the largest value that the output allows, r
    saturates upward (16-QAM) and downward (both orders), and the output
    power then falls at the largest RD step."""
    probe = RingProbe()
    try:
        segment = 120 if SHORT else 500
        env = await forced_env(dut, "full-scale power", (6 * segment + 400) * SYMBOLS,
                               rms=1.5, channel=ISI, phase_deg=15.0, snr_db=25.0)
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[eq.CENTRE] = 31.9
        taps[eq.CENTRE + 1] = 4.0 - 3.0j
        taps[eq.CENTRE - 1] = -2.5 + 2.0j
        await env.load_bank(1, taps)
        await env.apply({rm.FFE_CTRL: 1, rm.LMS_CTRL: lms_ctrl(step_k=16, force=1)})
        await env.cycles(segment)
        full = (probe.rho_max, probe.power_max)
        await env.apply({rm.DEMAP_CTRL: 1})
        await env.cycles(segment)
        await env.apply({rm.DEMAP_CTRL: 0, rm.LMS_CTRL: lms_ctrl(step_k=6, force=1)})
        await env.cycles(4 * segment)
        dut._log.info(f"full-scale power: first segment rho up to {full[0]}, ring power up to "
                      f"{full[1] / 2 ** 14:.1f}; {probe.summary()}")
        await finish(env)
    finally:
        probe.close()
    assert env.model.statistics["dd_blocks"] == 0, "DD mode in forced RD"
    assert probe.rho_max >= FULL_SCALE_RHO * 3 // 4, f"rho only reached {probe.rho_max}"
    # r reaches its upper rail in 16-QAM only, where the ring error can reach 0.4
    # of the power (0.29 in 64-QAM)
    assert probe.r_high_blocks[0] and all(probe.r_low_blocks), "r did not saturate both ways"
    assert probe.power_last < full[1] * 0.85, "the output power did not fall at the larger step"
