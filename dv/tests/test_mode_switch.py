import os

import cocotb
import numpy as np

# The 2-sps suites pass no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_startup as startup  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import regs as rm  # noqa: E402
from model import stimulus, targets  # noqa: E402
from test_startup import StartupEnv, lms_ctrl, top, window  # noqa: E402

LANES = top.LANES
SYMBOLS = LANES // 2
ES = {0: 10, 1: 42}  # by DEMAP_CTRL.QAM64
FOURTH_CLIP = {0: 240, 1: 1008}  # |z|^2 of 3 Es in LSBs of 2^-3, by DEMAP_CTRL.QAM64

# CONSTANT INPUT
# A constant ADC code with the AGC gain and the carrier overridden gives the
# same field on every lane, so every FFE output symbol of a spike bank is the
# same, K is a constant and both running means are exact from the first
# block after a reset. An ADC block repeated in every slot gives the same FFE
# output block in every slot, with a K above one.
LEVEL = 20  # |z|^2 of the constant symbol, constellation units
PATTERN_SEED = 4  # ADC block whose FFE output has a K near 2 at 14 lanes
PATTERN_LEVEL = 10  # mean |z|^2 of the repeated block, so that few symbols reach the clip
SECOND_LEVEL = 6
OPEN_WINDOW = window(1, 0xFF)  # power at the entry level in both orders
MSE_NEVER = startup.MSE_NEVER
K_ALWAYS = 0x03FF03FF  # ENTER and EXIT at full scale: K never blocks the entry nor forces the exit
K_NEVER = 0  # ENTER and EXIT at zero: K never allows the entry and always forces the exit
SETTLE = 40  # blocks from a tagged block to the checks
HOLD_POLL = 8  # cycles between STATUS reads while a mode hold runs

# FALSE STATE
FALSE_GAIN = 0.7
FALSE_JUNK = 0.16  # output power of the junk taps, in Es
FALSE_DD_SYMBOLS = 21_000  # several long spans of K in forced DD
FALSE_EXIT_BLOCKS = 64  # blocks allowed from the end of the hold to RD mode
DD_LIMIT_BLOCKS = startup.DD_LIMIT_BLOCKS
MEASURE_BLOCKS = startup.MEASURE_BLOCKS
GAIN_LIMIT_DB = startup.GAIN_LIMIT_DB


def k_word(enter, exit_):
    return (exit_ & 0x3FF) << 16 | (enter & 0x3FF)


def k_register(qam64):
    return rm.LMS_K64 if qam64 else rm.LMS_K16


def span_blocks(qam64, long):
    """Valid blocks of the long or the short span of K in an order."""
    return 1 << startup.span_shifts(qam64)[0 if long else 1]


# CONSTANT BENCH
class ConstantBench:
    """Spike banks on a constant FFE input, with the restarts and checks of
    the mode switch cases."""

    def __init__(self, env):
        self.env = env
        self.count = 0
        self.failures = []

    async def open(self, settings, codes=None):
        env = self.env
        await env.start()
        await env.reset()
        self.reset_means = (await env.read(rm.LMS_Z2, strict=True),
                            await env.read(rm.LMS_Z4, strict=True))
        pattern = codes is not None
        codes = np.full(LANES, startup.CONSTANT_CODE) if codes is None else codes
        env.background = env.stream_source(codes)
        await env.apply({rm.AGC_CTRL: 0x82, rm.AGC_GAIN_SET: startup.CONSTANT_GAIN,
                         rm.CARRIER_CTRL: startup.CARRIER_CTRL_RESET | 0x2,
                         rm.CARRIER_SET: startup.CARRIER_LEVEL,
                         rm.LMS_CTRL: lms_ctrl(freeze=1), rm.LMS_MSE_ENTER: MSE_NEVER,
                         rm.LMS_MSE_EXIT: MSE_NEVER, rm.LMS_POWER_WINDOW: OPEN_WINDOW,
                         rm.MSE_CTRL: 2, **settings})
        await env.cycles(60)
        if pattern:
            return
        front = env.model.recon.outputs[env.model.front]
        x_i, x_q = (np.asarray(part, dtype=np.int64) for part in front.data)
        assert front.valid and np.all(x_i == x_i[0]) and np.all(x_q == x_q[0]), \
            "the FFE input is not constant"
        self.powers = startup.reachable_powers(int(x_i[0]), int(x_q[0]))
        env.log(f"FFE input {int(x_i[0])} + j{int(x_q[0])}")

    def level(self, power):
        """Reachable block power nearest to |z|^2 = ``power``."""
        want = power * 2 ** 14
        return min(self.powers, key=lambda value: abs(value - want))

    async def swap(self, level, settings=None):
        """Swap in a spike bank, given by its block power on the constant
        input or by its complex tap."""
        env = self.env
        bank = 1 - env.model.equalizer.active_bank()
        if isinstance(level, complex):
            taps = np.zeros(eq.TAPS, dtype=complex)
            taps[eq.CENTRE] = level
        else:
            taps = startup.spike_taps(self.powers[level])
        await env.load_bank(bank, taps, 0)
        await env.apply({**(settings or {}), rm.FFE_CTRL: bank})
        await env.wait_not_busy()

    async def restart(self, level, settings=None):
        """Soft reset with the level's bank swapped in during it, so both
        running means load from a block of that level. The mode changes are
        counted from the reset, which sets RD mode without a count."""
        env = self.env
        await env.write(rm.CTRL, 1)
        await self.swap(level, settings)
        self.count = await env.read(rm.MODE_CHANGE_COUNT, strict=True)
        await env.write(rm.CTRL, 0)
        await env.cycles(100)

    async def settings(self, settings):
        await self.env.apply(settings)
        await self.env.wait_not_busy()

    async def fill(self, qam64, long=True):
        """Wait until a span of K restarted about 100 blocks ago has been
        filled, so that it takes decisions."""
        await self.env.cycles(span_blocks(qam64, long))

    async def wait_hold(self):
        """Wait until STATUS.MODE_HOLD clears, so that the MSE and K can
        change the mode again. In 64-QAM a stage change by K can load a
        second hold on the first block after the hold of a mode change."""
        env = self.env
        limit = env.cycle + 2 * span_blocks(1, False) + 2 * SETTLE
        while await env.read(rm.STATUS) & rm.STATUS_MODE_HOLD:
            if env.cycle > limit:
                self.failures.append("STATUS.MODE_HOLD longer than two short spans of 64-QAM")
                return
            await env.cycles(HOLD_POLL)

    async def check(self, label, expect_dd, changes=0, wait=0):
        """Mode and the mode changes since the last check. A hold that the
        step starts is waited out before the mode is read, and the hold of a
        change it makes before returning, so that every step starts outside
        a hold. ``wait`` adds blocks for a span to fill."""
        env = self.env
        await env.cycles(SETTLE + wait)
        await self.wait_hold()
        await env.cycles(SETTLE)
        dd = await env.dd_mode()
        count = await env.read(rm.MODE_CHANGE_COUNT, strict=True)
        seen = count - self.count
        self.count = count
        z2 = await env.read(rm.LMS_Z2, strict=True)
        z4 = await env.read(rm.LMS_Z4, strict=True)
        env.log(f"{label}: DD {dd}, mode changes {seen}, LMS_Z2 0x{z2:06x}, LMS_Z4 0x{z4:08x}, "
                f"K {k_value(z2, z4):.4f}")
        wrong = []
        if dd != expect_dd:
            wrong.append(f"DD mode {dd}, expected {expect_dd}")
        if seen != changes:
            wrong.append(f"{seen} mode changes, expected {changes}")
        if wrong:
            self.failures.append(f"{label}: " + ", ".join(wrong))
        await self.wait_hold()

    async def finish(self):
        env = self.env
        env.background = env.idle_source()
        await env.drain()
        await env.check_counters(["mode_change"])
        env.finish(minimum=100)
        assert not self.failures, "; ".join(self.failures)


async def constant_bench(dut, name, settings=None):
    env = StartupEnv(dut, name)
    bench = ConstantBench(env)
    await bench.open(settings or {})
    return env, bench


# RUNNING MEANS OF A REPEATED BLOCK
def block_means(y_i, y_q, qam64):
    """Pn (LSB 2^-14) and the clipped Qn (LSB 2^-6) of an FFE output block in
    soft units."""
    y_i, y_q = (np.asarray(part, dtype=np.int64) for part in (y_i, y_q))
    symbols = y_i.size
    scale = round(2 ** 16 / symbols)
    power = y_i * y_i + y_q * y_q
    rounded = np.minimum(np.minimum((power + (1 << 10)) >> 11, 4095), FOURTH_CLIP[qam64])
    pn = (int(np.sum(power)) * scale + (1 << 15)) >> 16
    qn = (int(np.sum(rounded * rounded)) * scale + (1 << 15)) >> 16
    return pn, qn


def expected_means(y_i, y_q, qam64=0):
    """LMS_Z2 and LMS_Z4 once the means have loaded from such blocks: a
    loaded mean of a repeated block stays on its value."""
    pn, qn = block_means(y_i, y_q, qam64)
    return pn & 0xFFFFFF, (qn << 6) & 0xFFFFFFFF


def k_edges(y_i, y_q, qam64):
    """Lowest ENTER that admits the entry, and highest EXIT that the K of
    such blocks exceeds, by the cross-multiplied comparisons."""
    pn, qn = block_means(y_i, y_q, qam64)
    x2 = min(pn >> 7, 65535)
    square = x2 * x2
    assert square > 0, "the constant symbol is too small to judge K"
    lowest_enter = (qn << 16) // square + 1
    highest_exit = ((qn << 16) - 1) // square
    assert 1 <= lowest_enter and highest_exit + 1 <= 0x3FF, "K edge outside the threshold field"
    return lowest_enter, highest_exit


def k_value(z2, z4):
    """K as firmware forms it from LMS_Z2 and LMS_Z4."""
    return z4 * 2 ** 16 / z2 ** 2 if z2 else float("nan")


async def repeated_block(env, constant=True):
    """FFE output block of the active bank, soft units, taken from the model
    twice a few blocks apart to check that the input repeats."""
    blocks = []
    for _ in range(2):
        await wait_valid_block(env)
        cpr = env.model.equalizer.current.cpr
        blocks.append((np.asarray(cpr.y_i, dtype=np.int64), np.asarray(cpr.y_q, dtype=np.int64)))
        await env.cycles(3)
    (y_i, y_q), (later_i, later_q) = blocks
    assert np.array_equal(y_i, later_i) and np.array_equal(y_q, later_q), \
        "the FFE output block does not repeat"
    if constant:
        assert np.all(y_i == y_i[0]) and np.all(y_q == y_q[0]), "the FFE output is not constant"
    return y_i, y_q


async def wait_valid_block(env):
    for _ in range(20):
        if env.model.equalizer.current.cpr.valid:
            return
        await env.cycles(1)
    raise AssertionError("no valid phase tracker block")


def describe_block(y_i, y_q):
    if np.all(y_i == y_i[0]) and np.all(y_q == y_q[0]):
        return f"symbol {int(y_i[0])} + j{int(y_q[0])}"
    return "block |z|^2 " + " ".join(f"{(i * i + q * q) / 2 ** 14:.1f}" for i, q in zip(y_i, y_q))


# TESTS
async def k_edge_cases(env, bench, tap, label):
    """Both edges of K in both orders on a repeated block, with the MSE and
    power rules always met."""
    failures = bench.failures
    for qam64 in (0, 1):
        order = f"{label}, {64 if qam64 else 16}-QAM"
        register = k_register(qam64)
        # STAGE at its top lets a 64-QAM block leave the constant-modulus
        # stage once the short span is filled, whatever its K
        await bench.restart(tap, {rm.DEMAP_CTRL: qam64, rm.LMS_K16: k_word(0, 0x3FF),
                                  rm.LMS_K64: k_word(0, 0x3FF), rm.LMS_CM64: 0x3FF})
        await bench.fill(qam64)
        y_i, y_q = await repeated_block(env, constant=label == "constant input")
        want = expected_means(y_i, y_q, qam64)
        seen = (await env.read(rm.LMS_Z2, strict=True), await env.read(rm.LMS_Z4, strict=True))
        if seen != want:
            failures.append(f"{order}: LMS_Z2, LMS_Z4 read 0x{seen[0]:06x}, 0x{seen[1]:08x}, "
                            f"the block gives 0x{want[0]:06x}, 0x{want[1]:08x}")
        enter, exit_ = k_edges(y_i, y_q, qam64)
        env.log(f"{order}: {describe_block(y_i, y_q)}; K {k_value(*want):.4f}, lowest ENTER that "
                f"admits it 0x{enter:03x}, highest EXIT that it exceeds 0x{exit_:03x}")
        await bench.check(f"{order}, ENTER 0 after the restart", False)

        # entry: one LSB short of the edge, then on it
        await bench.settings({register: k_word(enter - 1, 0x3FF)})
        await bench.check(f"{order}, ENTER one below the edge", False)
        await bench.settings({register: k_word(enter, 0x3FF)})
        await bench.check(f"{order}, ENTER on the edge", True, changes=1)

        # exit: the long span one LSB short of the EXIT edge, then the short
        # span one LSB short of the ENTER edge, then both on their edges
        await bench.settings({register: k_word(0, exit_ + 1)})
        await bench.check(f"{order}, EXIT one above the edge", True)
        await bench.settings({register: k_word(exit_ + 1, exit_)})
        await bench.check(f"{order}, EXIT on the edge, ENTER one above it", True)
        await bench.settings({register: k_word(exit_, exit_)})
        await bench.check(f"{order}, EXIT and ENTER on the edge", False, changes=1)

        # the other order's thresholds play no part
        other = k_register(1 - qam64)
        await bench.settings({other: k_word(0x3FF, 0x3FF), register: k_word(enter - 1, 0x3FF)})
        await bench.check(f"{order}, the other order open", False)
        await bench.settings({other: k_word(0, 0), register: k_word(enter, 0x3FF)})
        await bench.check(f"{order}, the other order closed", True, changes=1)
        await bench.settings({other: k_word(0, 0x3FF), register: k_word(0, exit_)})
        await bench.check(f"{order}, back to RD", False, changes=1)


@cocotb.test()
async def test_k_edges(dut):
    """Entry and exit thresholds of K one LSB either side of the K of a
    constant input (K near 1), in 16-QAM and 64-QAM, with the MSE and power
    rules always met and both spans filled: the entry needs the short-span K
    below ENTER, the exit the long-span K above EXIT and the short-span K
    above ENTER, each change counted and its hold waited out, LMS_Z2 and
    LMS_Z4 exact."""
    env, bench = await constant_bench(dut, "K edges, constant input")
    await k_edge_cases(env, bench, bench.level(LEVEL), "constant input")
    await bench.finish()


@cocotb.test()
async def test_k_edges_pattern(dut):
    """The same edges on one ADC block repeated in every slot, whose FFE
    output has a K near 2 (a Gaussian output's), with a spike scaled to a
    block power near Es of 16-QAM."""
    env = StartupEnv(dut, "K edges, repeated block")
    bench = ConstantBench(env)
    rng = np.random.default_rng(PATTERN_SEED)
    codes = np.full(LANES, startup.CONSTANT_CODE)
    codes[rng.choice(LANES, 3, replace=False)] = rng.integers(0, 255, LANES)[:3]
    await bench.open({}, codes=codes)
    spike = eq.SPIKE / 2 ** 22
    await bench.restart(complex(spike))
    y_i, y_q = await repeated_block(env, constant=False)
    power = block_means(y_i, y_q, 0)[0] / 2 ** 14
    tap = complex(round(spike * np.sqrt(PATTERN_LEVEL / power) * 1024) / 1024)
    env.log(f"spike {spike}: block power {power:.2f}; spike {tap.real:.4f} for {PATTERN_LEVEL}")
    await k_edge_cases(env, bench, tap, "repeated block")
    await bench.finish()


@cocotb.test()
async def test_qam_order_change(dut):
    """An APPLY of DEMAP_CTRL.QAM64 in mid-run switches the thresholds of K
    on the tagged block: 16-QAM thresholds that allow DD mode and 64-QAM
    thresholds that force RD mode, and back. Each order change restarts the
    running means, so every check waits for the span that decides to fill
    with the new order's length."""
    env, bench = await constant_bench(dut, "QAM order change")
    level = bench.level(LEVEL)
    await bench.restart(level, {rm.LMS_K16: K_ALWAYS, rm.LMS_K64: K_NEVER})
    await bench.check("16-QAM, open thresholds", True, changes=1,
                      wait=span_blocks(0, long=False))
    await bench.settings({rm.DEMAP_CTRL: 1})
    await bench.check("to 64-QAM, closed thresholds", False, changes=1, wait=span_blocks(1, True))
    await bench.settings({rm.DEMAP_CTRL: 0})
    await bench.check("back to 16-QAM", True, changes=1, wait=span_blocks(0, long=False))

    # the order and the thresholds in one APPLY
    await bench.settings({rm.DEMAP_CTRL: 1, rm.LMS_K64: K_ALWAYS, rm.LMS_K16: K_NEVER})
    await bench.check("to 64-QAM with its thresholds opened in the same APPLY", True,
                      wait=span_blocks(1, True))
    await bench.settings({rm.DEMAP_CTRL: 0})
    await bench.check("back to 16-QAM, now closed", False, changes=1, wait=span_blocks(0, True))
    await bench.settings({rm.DEMAP_CTRL: 1})
    await bench.check("64-QAM again", True, changes=1, wait=span_blocks(1, long=False))
    await bench.finish()


@cocotb.test()
async def test_forced_modes(dut):
    """FORCE_MODE against the automatic rule in both directions, and the
    return to automatic mode, which keeps the mode and resumes the rule
    after the mode hold that the return starts."""
    env, bench = await constant_bench(dut, "forced modes")
    level = bench.level(LEVEL)
    await bench.restart(level, {rm.LMS_K16: K_ALWAYS})
    await bench.fill(0)
    await bench.check("automatic, rule met", True, changes=1)
    await bench.settings({rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    await bench.check("forced RD with the rule met", False, changes=1)
    await bench.settings({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await bench.check("automatic again", True, changes=1)
    await bench.settings({rm.LMS_CTRL: lms_ctrl(freeze=1, force=2), rm.LMS_K16: K_NEVER})
    await bench.check("forced DD with K forcing the exit", True)
    await bench.settings({rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    await bench.check("forced RD", False, changes=1)
    await bench.settings({rm.LMS_CTRL: lms_ctrl(freeze=1, force=2)})
    await bench.check("forced DD", True, changes=1)
    await bench.settings({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await bench.check("automatic, K forces the exit", False, changes=1)
    await bench.settings({rm.LMS_CTRL: lms_ctrl(freeze=1, force=3)})
    await bench.check("FORCE_MODE 3 is automatic", False)
    await bench.settings({rm.LMS_K16: K_ALWAYS})
    await bench.check("FORCE_MODE 3, rule met", True, changes=1)
    await bench.finish()


@cocotb.test()
async def test_soft_reset_means(dut):
    """LMS_Z2 and LMS_Z4 read zero after i_rst_n, hold the means of the
    constant symbol exactly, and load from the first block after a soft
    reset at a new level instead of moving toward it; the mode returns to RD
    at the reset without a count, stays there until the short span of K has
    been filled, and enters DD again."""
    env, bench = await constant_bench(dut, "soft reset of the means", {rm.LMS_K16: K_ALWAYS})
    failures = bench.failures
    if bench.reset_means != (0, 0):
        failures.append("LMS_Z2, LMS_Z4 read 0x{:x}, 0x{:x} after i_rst_n"
                        .format(*bench.reset_means))

    for label, power in (("first level", LEVEL), ("second level", SECOND_LEVEL),
                         ("first level again", LEVEL)):
        level = bench.level(power)
        await bench.restart(level)
        y_i, y_q = await repeated_block(env)
        want = expected_means(y_i, y_q)
        seen = (await env.read(rm.LMS_Z2, strict=True), await env.read(rm.LMS_Z4, strict=True))
        env.log(f"{label}: {describe_block(y_i, y_q)}, LMS_Z2 0x{seen[0]:06x}, LMS_Z4 "
                f"0x{seen[1]:08x}, expected 0x{want[0]:06x}, 0x{want[1]:08x}")
        if seen != want:
            failures.append(f"{label}: LMS_Z2, LMS_Z4 0x{seen[0]:06x}, 0x{seen[1]:08x} after the "
                            f"soft reset, expected 0x{want[0]:06x}, 0x{want[1]:08x}")
        # the restart drops DD mode without a count, and the rule enters again
        # once the short span is filled
        if await env.dd_mode():
            failures.append(f"{label}: DD mode before the short span of K was filled")
        await bench.check(f"{label}, after the soft reset", True, changes=1,
                          wait=span_blocks(0, long=False))

    # a soft reset held across many blocks, then released
    await env.write(rm.CTRL, 1)
    await env.cycles(200)
    dd = await env.dd_mode()
    if dd:
        failures.append("DD mode during a soft reset")
    await env.write(rm.CTRL, 0)
    await env.cycles(100)
    await bench.check("after a long soft reset", True, changes=0 if dd else 1,
                      wait=span_blocks(0, long=False))
    await bench.finish()


@cocotb.test()
async def test_false_state(dut):
    """Reference link, taps of a gain of 0.7 plus junk of 0.16 Es held in
    forced DD mode, then the LMS at its reset settings: K sends the engine
    back to RD mode while the MSE rule and the power window would keep DD
    mode, and the LMS then reaches DD mode and holds it with the output gain
    within 1 dB of the float taps'."""
    dd_blocks = -(-FALSE_DD_SYMBOLS // SYMBOLS)
    env, link, fit = await startup.reference_env(
        dut, "false state", 2 * startup.STATISTICS_BLOCKS + dd_blocks + DD_LIMIT_BLOCKS
        + 8 * MEASURE_BLOCKS)
    await false_state_case(env, link, fit, dd_blocks)


async def false_state_case(env, link, fit, dd_blocks):
    failures = []
    float_gain, float_mse = startup.float_figures(fit, fit["taps"])
    taps = false_state_taps(fit, env.rng)
    start_gain, start_mse = startup.float_figures(fit, taps)
    await startup.swap_frozen(env, taps, fit["p"])
    await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1, force=2)})
    await env.cycles(dd_blocks)
    z = await startup.output_symbols(env, MEASURE_BLOCKS)
    held_gain, held_mse = startup.output_figures(z, link)
    mse_register = await env.read(rm.MSE)
    z2 = await env.read(rm.LMS_Z2, strict=True)
    z4 = await env.read(rm.LMS_Z4, strict=True)
    k_held = k_value(z2, z4)
    equalizer = env.model.equalizer
    exit_field = rm.SHADOWS[rm.LMS_K16][0] >> 16 & 0x3FF
    mse_exit = rm.SHADOWS[rm.LMS_MSE_EXIT][0]
    power_low = rm.SHADOWS[rm.LMS_POWER_WINDOW][0] & 0xFF
    below = equalizer.running < startup.threshold(power_low)
    env.log(f"false state: float gain {start_gain:.3f}, MSE {targets.db(start_mse):.2f} dB; held "
            f"in forced DD for {dd_blocks} blocks: output gain {held_gain:.3f}, MSE "
            f"{targets.db(held_mse):.2f} dB, MSE register {startup_mse_db(mse_register):.2f} dB "
            f"(EXIT {startup_mse_db(mse_exit):.2f} dB), running power below the reset window "
            f"{below}, K {k_held:.3f} (reset EXIT {exit_field / 256:.3f})")
    if not (mse_register <= mse_exit and not below and k_held > exit_field / 256):
        failures.append(f"the held state is not one that only K rejects: MSE register "
                        f"{startup_mse_db(mse_register):.2f} dB, power below {below}, K "
                        f"{k_held:.3f}")

    # the LMS at its reset settings
    changes_start = await env.read(rm.MODE_CHANGE_COUNT)
    await env.apply({rm.LMS_CTRL: startup.LMS_CTRL_RESET})
    exit_limit = span_blocks(0, long=False) + FALSE_EXIT_BLOCKS
    left = None
    start = env.cycle
    while env.cycle - start < exit_limit + 40:
        if not await env.dd_mode():
            left = env.cycle - start
            break
        await env.cycles(4)
    if left is None or left > exit_limit:
        failures.append(f"DD mode kept {left} blocks after the return to automatic mode "
                        f"(limit {exit_limit}, the hold and {FALSE_EXIT_BLOCKS})")
    blocks = await startup.wait_dd(env, DD_LIMIT_BLOCKS) if left is not None else None
    trace = []
    for _ in range(startup.SETTLE_WINDOWS if blocks is not None else 0):
        trace.append(startup.output_figures(await startup.output_symbols(env, MEASURE_BLOCKS),
                                            link))
    dd_before = await env.dd_mode()
    changes_before = await env.read(rm.MODE_CHANGE_COUNT)
    z = await startup.output_symbols(env, MEASURE_BLOCKS)
    dd_after = await env.dd_mode()
    changes_after = await env.read(rm.MODE_CHANGE_COUNT)
    end_gain, end_mse = startup.output_figures(z, link)
    gain_db = 20 * np.log10(end_gain / float_gain)
    settled = dd_before and dd_after and changes_after == changes_before
    env.log(f"automatic: RD mode after {left} blocks, DD mode again after {blocks} blocks, mode "
            f"changes {changes_after - changes_start}; then per {MEASURE_BLOCKS} blocks "
            + ", ".join(f"{gain:.3f}/{targets.db(mse):.2f}" for gain, mse in trace)
            + f" (gain/MSE dB); last {MEASURE_BLOCKS} blocks: DD held {settled}, output gain "
            f"{end_gain:.3f} ({gain_db:+.2f} dB against the float taps), MSE "
            f"{targets.db(end_mse):.2f} dB (float taps {targets.db(float_mse):.2f} dB)")
    if left is not None and blocks is None:
        failures.append(f"no DD mode within {DD_LIMIT_BLOCKS} blocks after leaving it")
    if blocks is not None and not settled:
        failures.append("DD mode not held over the last blocks")
    if blocks is not None and abs(gain_db) > GAIN_LIMIT_DB:
        failures.append(f"output gain {gain_db:+.2f} dB off the float taps'")
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters(["mode_change"])
    env.finish(minimum=100)
    assert not failures, "; ".join(failures)


def false_state_taps(fit, rng):
    """Float taps scaled to an output gain of FALSE_GAIN plus random taps
    whose output on the calibration record has no part along the sent
    symbols and a power of FALSE_JUNK of Es."""
    matrix, reference, taps = fit["matrix"], fit["reference"], fit["taps"]
    float_gain, _ = startup.float_figures(fit, taps)
    noise = rng.standard_normal(eq.TAPS) + 1j * rng.standard_normal(eq.TAPS)
    noise -= np.vdot(reference, matrix @ noise) / np.vdot(reference, matrix @ taps) * taps
    power = np.mean(np.abs(matrix @ noise) ** 2) / startup.ES_16QAM
    return FALSE_GAIN / float_gain * taps + noise * np.sqrt(FALSE_JUNK / power)


def startup_mse_db(register):
    return targets.db(max(register, 1) / 65536)


# STABILITY IN FORCED RD MODE
# The clean link gives the highest output SNR the ADC band allows, where the
# RD error is stiffest in the ISI directions.
CLEAN_LINK = {"cspr_db": 14.0, "rolloff": 0.01, "snr_db": 30.0}
STEPS = (6, 16)
ADAPT_BLOCKS = 320
FROZEN_BLOCKS = 300
LATE_BLOCKS = 100
STABILITY_DB = 1.0
RESET_LENGTH_KM = 40.0
RESET_SETTLE_BLOCKS = 150


def normalized_mse(z, link, reference_lag=None):
    """Error power against the best complex gain times the sent symbols,
    relative to that gain's signal power, and the symbol lag used."""
    soft = z.ravel()
    lag = reference_lag
    if lag is None:
        lag, _ = targets.find_lag(soft[:min(soft.size, 4000)], link.symbols)
    sent = link.symbols[lag:lag + soft.size]
    gain = np.vdot(sent, soft) / np.vdot(sent, sent)
    error = np.mean(np.abs(soft - gain * sent) ** 2)
    return error / (abs(gain) ** 2 * np.mean(np.abs(sent) ** 2)), abs(gain), lag


async def adapt_window(env, link, step_k):
    """Frozen blocks, then ADAPT_BLOCKS of forced RD at ``step_k``; returns
    the normalized MSE of the frozen blocks and of the last adapting blocks,
    the gains and TAP_SAT."""
    z = await startup.output_symbols(env, FROZEN_BLOCKS)
    frozen, frozen_gain, _ = normalized_mse(z, link)
    await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_TAP_SAT)
    await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=step_k, force=1)})
    z = await startup.output_symbols(env, ADAPT_BLOCKS)
    irq = await env.read(rm.IRQ_STATUS)
    dd = await env.dd_mode()
    late, late_gain, _ = normalized_mse(z[-LATE_BLOCKS:], link)
    trace = [targets.db(normalized_mse(z[first:first + 80], link)[0])
             for first in range(0, ADAPT_BLOCKS, 80)]
    return frozen, late, frozen_gain, late_gain, bool(irq >> rm.IRQ_TAP_SAT & 1), dd, trace


def stability_verdict(env, label, step_k, result, failures):
    frozen, late, frozen_gain, late_gain, saturated, dd, trace = result
    growth = targets.db(late / frozen)
    env.log(f"{label}, k = {step_k}: frozen {targets.db(frozen):.2f} dB at gain "
            f"{frozen_gain:.3f}; adapting per 80 blocks " + ", ".join(f"{v:.2f}" for v in trace)
            + f" dB; last {LATE_BLOCKS} blocks {targets.db(late):.2f} dB at gain {late_gain:.3f}, "
            f"{growth:+.2f} dB; TAP_SAT {saturated}, DD {dd}")
    if growth > STABILITY_DB or saturated or dd:
        failures.append(f"{label}, k = {step_k}: MSE {growth:+.2f} dB, TAP_SAT {saturated}, "
                        f"DD {dd}")


async def forced_rd_stability(dut, order):
    qam64 = int(order == 64)
    env = StartupEnv(dut, f"forced RD stability, {order}-QAM")
    await env.start()
    await env.reset()
    blocks = 400 + len(STEPS) * (startup.STATISTICS_BLOCKS + FROZEN_BLOCKS + ADAPT_BLOCKS + 100)
    link = top.link_codes(env.rng, (blocks + 2 * startup.SETTLE_BLOCKS
                                    + startup.CALIBRATION_BLOCKS) * SYMBOLS,
                          order=order, **CLEAN_LINK)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    env.background = env.stream_source(link.codes)
    await env.apply({**top.base_settings(env.word), rm.DEMAP_CTRL: qam64,
                     rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    await env.cycles(startup.SETTLE_BLOCKS // 2)
    await env.apply({rm.CARRIER_CTRL: startup.CARRIER_CTRL_RESET})
    await env.cycles(startup.SETTLE_BLOCKS)
    fit = startup.firmware_taps(await startup.ffe_input(env, startup.CALIBRATION_BLOCKS), link)
    taps = fit["taps"] * np.sqrt(ES[qam64] / startup.ES_16QAM)
    env.log(f"{order}-QAM clean link: float SNR {fit['snr']:.2f} dB, p {fit['p']}")
    failures = []
    for step_k in STEPS:
        await startup.swap_frozen(env, taps, fit["p"])
        result = await adapt_window(env, link, step_k)
        stability_verdict(env, f"{order}-QAM from the float taps", step_k, result, failures)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=100)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_rd_stability_16qam(dut):
    """Clean link in 16-QAM, float taps, forced RD at k = 6 and 16: the
    output MSE of the last 100 of 320 adapting blocks within 1 dB of the 300
    frozen blocks before, and no tap saturated."""
    await forced_rd_stability(dut, 16)


@cocotb.test()
async def test_rd_stability_64qam(dut):
    """The same in 64-QAM."""
    await forced_rd_stability(dut, 64)


@cocotb.test()
async def test_rd_stability_from_reset(dut):
    """Reference link of the build at 40 km, from i_rst_n with the reset
    taps, forced RD at k = 6 and 16: the output MSE of the last 100 of 320
    adapting blocks no more than 1 dB above the frozen reset taps', and no
    tap saturated."""
    env = StartupEnv(dut, "forced RD stability from reset at 40 km")
    await env.start()
    blocks = len(STEPS) * (RESET_SETTLE_BLOCKS + FROZEN_BLOCKS + ADAPT_BLOCKS + 100)
    link = top.link_codes(env.rng, blocks * SYMBOLS, length_km=RESET_LENGTH_KM)
    env.link = link
    env.word = stimulus.offset_word(link.offset_hz, negate=False)
    failures = []
    for step_k in STEPS:
        env.background = env.idle_source()
        await env.reset()
        env.background = env.stream_source(link.codes)
        await env.apply({**top.base_settings(env.word),
                         rm.LMS_CTRL: lms_ctrl(step_k=step_k, freeze=1, force=1)})
        await env.cycles(RESET_SETTLE_BLOCKS // 2)
        await env.apply({rm.CARRIER_CTRL: startup.CARRIER_CTRL_RESET})
        await env.cycles(RESET_SETTLE_BLOCKS)
        result = await adapt_window(env, link, step_k)
        stability_verdict(env, "40 km from the reset taps", step_k, result, failures)
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=100)
    assert not failures, "; ".join(failures)
