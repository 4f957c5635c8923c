import os

import cocotb
import numpy as np

# The 2-sps suites pass no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_mode_switch as ms  # noqa: E402
import test_startup as startup  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import regs as rm  # noqa: E402
from test_startup import StartupEnv, lms_ctrl, window  # noqa: E402

LANES = ms.LANES
SYMBOLS = LANES // 2
ES = ms.ES
SHORT_SHIFT = {order: eq.span_shift(eq.SHORT_SPAN, SYMBOLS) + order * eq.E64 for order in (0, 1)}
LONG_SHIFT = {order: eq.span_shift(eq.LONG_SPAN, SYMBOLS) + order * eq.E64 for order in (0, 1)}
FORCED = (eq.FORCE_RD, eq.FORCE_DD)
AUTOMATIC_REASONS = ("mse", "k")
CLOSED = ms.k_word(0, 0x3FF)  # K never below ENTER and never above EXIT
KEEP_BLOCKS = 3  # blocks into a hold before an apply that must not end it
GAP_VALID = 0.9  # share of cycles with i_adc_valid in the runs with gaps
# LOW of the loss tests as a share of the normal power. The dark input reads
# 0.76 of it, so LOW lies just above that and the entry level, 1.25 LOW, just
# below the normal power. The halved AGC gain reads 0.18, and W falls far
# below LOW before the gain is restored, so that drop lowers LOW to let W
# climb back to the entry level within the hold.
DARK_MARGIN = 0.8
GAIN_LOSS_MARGIN = 0.5


def hold_blocks(order):
    return 1 << SHORT_SHIFT[order]


# TESTBENCH
class HoldEnv(StartupEnv):
    """Top-level bench that also compares o_mode_hold in every cycle and
    keeps a log of each cycle's block on i_zc, from the model, beside the
    mode, pulse and hold that the design shows."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.trace = []
        self.failures = []
        model = self.model
        plain_inputs = model.regs_inputs

        def regs_inputs(port):
            equalizer = model.equalizer
            zc = equalizer.current.cpr
            self.block_now = {"valid": int(bool(zc.valid)), "apply": int(bool(zc.apply)),
                              "qam64": int(zc.qam64 or 0), "w": equalizer.running,
                              "w_loaded": equalizer.running_loaded,
                              "force_before": equalizer.lms_active.force_mode}
            return plain_inputs(port)

        model.regs_inputs = regs_inputs

    def compare_lms(self, c):
        super().compare_lms(c)
        want = self.model.lms_now.mode_hold
        seen = self.sample(self.dut.u_lms.o_mode_hold)
        if seen != want:
            self.mismatch(c, f"u_lms.o_mode_hold {seen} expected {want}")

    def compare(self, c, regs_out, stream):
        super().compare(c, regs_out, stream)
        lms = self.dut.u_lms
        equalizer = self.model.equalizer
        entry = dict(self.block_now)
        entry.update(cycle=c, reset=int(bool(regs_out.soft_rst)),
                     force=equalizer.lms_active.force_mode,
                     low=equalizer.lms_active.power_low,
                     dd=self.sample(lms.o_dd_mode), pulse=self.sample(lms.o_mode_change),
                     hold=self.sample(lms.o_mode_hold))
        if entry["reset"]:
            entry["valid"] = 0
        self.trace.append(entry)

    # TIME
    def position(self, cycle):
        """Index in the log of the first entry at or after ``cycle``."""
        if not self.trace:
            return 0
        return min(max(cycle - self.trace[0]["cycle"], 0), len(self.trace))

    def last_tag(self, since):
        """Cycle of the last apply tag on i_zc after cycle ``since``."""
        tags = [entry["cycle"] for entry in self.trace[self.position(since):] if entry["apply"]]
        assert tags, f"no apply tag reached the LMS engine after cycle {since}"
        return tags[-1]

    async def tagged(self, settings):
        """Apply and wait for its tag; returns the tagged cycle."""
        await self.wait_not_busy()
        start = self.cycle
        await self.apply(settings)
        await self.wait_not_busy()
        return self.last_tag(start)

    async def blocks(self, count):
        """Wait for ``count`` valid blocks on i_zc."""
        start = len(self.trace)
        while sum(entry["valid"] for entry in self.trace[start:]) < count:
            await self.cycles(1)

    def changes(self, since):
        """(block cycle, new mode) of each change that the design showed for
        a block after cycle ``since``."""
        return [(entry["cycle"] - 1, entry["dd"]) for entry in self.trace[self.position(since + 2):]
                if entry["pulse"]]

    async def wait_change(self, since, limit):
        """First change for a block after cycle ``since`` within ``limit``
        valid blocks from now, or None."""
        start = len(self.trace)
        while True:
            found = self.changes(since)
            if found or sum(entry["valid"] for entry in self.trace[start:]) >= limit:
                return found[0] if found else None
            await self.cycles(4)

    def first_valid(self, cycle):
        return next((entry["cycle"] for entry in self.trace[self.position(cycle):]
                     if entry["valid"]), None)

    def previous_valid(self, cycle):
        return next((entry["cycle"] for entry in reversed(self.trace[:self.position(cycle)])
                     if entry["valid"]), None)

    def first_filled(self, block, since, span, label):
        """Check that the block in cycle ``block`` is the first valid block
        whose comparisons see ``span`` blocks in the means restarted in cycle
        ``since``."""
        fill = self.filled(block, since)
        before = self.filled(self.previous_valid(block), since)
        self.expect(fill >= span > before, f"{label} on the first block with the span of {span} "
                                           f"filled: F {fill} there, {before} on the block before")

    def valid_between(self, first, last):
        """Valid blocks on i_zc in cycles first + 1 to last."""
        window = self.trace[self.position(first + 1):self.position(last + 1)]
        return sum(entry["valid"] for entry in window)

    def filled(self, cycle, since):
        """Fill count F as the comparisons of the block in ``cycle`` see it,
        counted from the restart of the means in cycle ``since``: valid
        blocks in cycles since to cycle - 3."""
        window = self.trace[self.position(since):self.position(cycle - 2)]
        return sum(entry["valid"] for entry in window)

    def hold_end(self, start):
        """Last cycle of the o_mode_hold run that begins after cycle ``start``."""
        for entry in self.trace[self.position(start + 2):]:
            if not entry["hold"]:
                return entry["cycle"] - 1
        return None

    def expect(self, condition, text):
        if not condition:
            self.failures.append(text)
        self.log(("" if condition else "FAIL: ") + text)

    async def hold_status(self, expected, label):
        """STATUS.MODE_HOLD over APB, compared with the register model by the
        read itself and with the state the test expects."""
        data = await self.read(rm.STATUS, strict=True)
        seen = int(bool(data & rm.STATUS_MODE_HOLD))
        self.expect(seen == expected, f"{label}: STATUS.MODE_HOLD {seen}, expected {expected}")

    # RULE
    def check_rule(self):
        """The switch and hold rule on the whole log, with the hold counter
        kept here from the rule: no MSE or K change in a held block, DD left
        at once on a power below the window, o_mode_hold as the counter, the
        model's reason for every change, and two automatic changes by MSE or
        K at least 2^NS + 1 valid blocks apart."""
        failures = []
        reasons = dict(getattr(self.model.equalizer, "mode_reasons", None) or [])
        if not hasattr(self.model.equalizer, "mode_reasons"):
            failures.append("the model gives no log of mode change reasons")
        counter = 0
        valid_count = 0
        last_automatic = None
        gaps = []
        counts = {"mse/k": 0, "power": 0, "forced": 0, "stage": 0}
        stage_cycles = {cycle for cycle, _ in getattr(self.model.equalizer, "stage_changes", [])}
        for entry, after in zip(self.trace, self.trace[1:]):
            c = entry["cycle"]
            if entry["reset"]:
                counter = 0
                continue
            order = entry["qam64"]
            valid_count += entry["valid"]
            returning = (entry["apply"] and entry["force"] not in FORCED
                         and entry["force_before"] in FORCED)
            held = counter != 0 or returning
            change = after["pulse"] == 1
            automatic = entry["force"] not in FORCED
            below = entry["w_loaded"] and entry["w"] < entry["low"] * ES[order] << 12
            if change and not automatic:
                kind = "forced"
            elif change and entry["dd"] and below:
                kind = "power"
            elif change:
                kind = "mse/k"
            else:
                kind = None
            if change and not entry["valid"]:
                failures.append(f"cycle {c}: mode change without a valid block")
            if kind:
                counts[kind] += 1
                model = reasons.get(c)
                model_kind = "mse/k" if model in AUTOMATIC_REASONS else model
                if model_kind != kind:
                    failures.append(f"cycle {c}: change by {kind} here, the model logs {model}")
            if kind == "mse/k" and held:
                failures.append(f"cycle {c}: change by MSE or K in a held block (H {counter})")
            stage_change = c in stage_cycles
            counts["stage"] += stage_change
            if stage_change and held:
                failures.append(f"cycle {c}: 64-QAM stage change by K in a held block")
            if (entry["valid"] and automatic and entry["dd"] and below and not change):
                failures.append(f"cycle {c}: DD kept with the power below the window")
            if kind == "mse/k":
                if last_automatic is not None:
                    gap = valid_count - last_automatic[0]
                    gaps.append(gap)
                    if gap < hold_blocks(last_automatic[1]) + 1:
                        failures.append(f"cycle {c}: changes by MSE or K {gap} valid blocks apart")
                last_automatic = (valid_count, order)

            # hold counter, which a 64-QAM stage change by K loads as well
            if change and automatic or returning or stage_change:
                counter = hold_blocks(order)
            elif entry["valid"] and counter:
                counter -= 1
            if after["hold"] != int(counter != 0) and not after["reset"]:
                failures.append(f"cycle {after['cycle']}: o_mode_hold {after['hold']}, the rule "
                                f"gives H {counter}")
        self.log(f"rule: changes {counts}, valid blocks {valid_count}, gaps between changes by "
                 f"MSE or K {gaps}")
        if len(failures) > 8:
            failures = failures[:8] + [f"{len(failures) - 8} more rule failures"]
        self.failures += failures

    async def finish_hold(self):
        self.background = self.idle_source()
        await self.drain()
        await self.check_counters(["mode_change"])
        self.check_rule()
        statistics = self.model.equalizer.statistics
        self.log("model: " + ", ".join(f"{key} {statistics.get(key)}" for key in
                                       ("mode_changes", "mse_changes", "k_changes",
                                        "power_changes", "forced_changes", "mode_held_blocks")))
        self.finish(minimum=100)
        assert not self.failures, "; ".join(self.failures)


async def hold_bench(dut, name):
    env = HoldEnv(dut, name)
    bench = ms.ConstantBench(env)
    await bench.open({rm.LMS_K16: CLOSED, rm.LMS_K64: CLOSED})
    return env, bench


async def constant_edges(env, bench, level, settings=None, qam64=0):
    """Soft reset onto the level's bank with K closed, and the K edges of its
    FFE output: the lowest ENTER that admits an entry and the highest EXIT
    that K exceeds."""
    await bench.restart(level, {rm.LMS_K16: CLOSED, rm.LMS_K64: CLOSED, **(settings or {})})
    await env.blocks(1 << LONG_SHIFT[qam64])
    y_i, y_q = await ms.repeated_block(env)
    enter, exit_ = ms.k_edges(y_i, y_q, qam64)
    pn = ms.block_means(y_i, y_q, qam64)[0]
    env.log(f"{ms.describe_block(y_i, y_q)}, Pn {pn}, K edges ENTER 0x{enter:03x}, "
            f"EXIT 0x{exit_:03x}")
    return enter, exit_, pn


def log_change(env, label, change, reference=None):
    if change is None:
        env.log(f"{label}: no change")
        return None
    cycle, mode = change
    text = f"{label}: {'DD' if mode else 'RD'} from the block in cycle {cycle}"
    if reference is not None:
        text += f", {env.valid_between(reference, cycle)} valid blocks after cycle {reference}"
    env.log(text)
    return cycle


# TESTS
@cocotb.test()
async def test_short_low_long_high(dut):
    """Short-span K below the K ENTER threshold and long-span K above the K
    EXIT threshold at once (thresholds set on the edges of a constant
    output's K): the engine enters and does not leave, and leaves at the
    tagged block once the short-span K is above ENTER too."""
    env, bench = await hold_bench(dut, "short-span K low, long-span K high")
    enter, exit_, _ = await constant_edges(env, bench, bench.level(ms.LEVEL))
    hold = hold_blocks(0)

    tag = await env.tagged({rm.LMS_K16: ms.k_word(enter, exit_)})
    entry = log_change(env, "ENTER above and EXIT below K", await env.wait_change(tag - 1, 40), tag)
    env.expect(entry == env.first_valid(tag),
               f"entry at the tagged block (cycle {tag}), seen {entry}")
    await env.blocks(3 * (hold + 1))
    seen = env.changes(tag - 1)
    env.expect(len(seen) == 1, f"one change in {3 * (hold + 1)} valid blocks after the tag, "
                               f"seen {len(seen)}")
    await env.hold_status(0, "long after the entry")

    tag = await env.tagged({rm.LMS_K16: ms.k_word(exit_, exit_)})
    left = log_change(env, "short-span K above ENTER as well", await env.wait_change(tag - 1, 40),
                      tag)
    env.expect(left == env.first_valid(tag), f"exit at the tagged block (cycle {tag}), seen {left}")
    await env.blocks(hold + 20)
    await env.finish_hold()


@cocotb.test()
async def test_lucky_entry_left_after_hold(dut):
    """ADC gaps throughout. An entry on a short-span K below ENTER, whose
    short-span K then reads above ENTER inside the hold: the exit comes on
    the first valid block after the hold, 2^NS + 1 valid blocks after the
    entry, and the entry back likewise after the exit's hold."""
    env, bench = await hold_bench(dut, "lucky entry")
    enter, exit_, _ = await constant_edges(env, bench, bench.level(ms.LEVEL))
    env.background = env.stream_source(np.full(LANES, startup.CONSTANT_CODE), GAP_VALID)
    await env.cycles(50)
    hold = hold_blocks(0)
    low, high = ms.k_word(enter, exit_), ms.k_word(exit_, exit_)

    tag = await env.tagged({rm.LMS_K16: low})
    entry = log_change(env, "entry", await env.wait_change(tag - 1, 40), tag)
    env.expect(entry == env.first_valid(tag),
               f"entry at the tagged block (cycle {tag}), seen {entry}")
    previous = entry
    for label, setting in (("exit", high), ("entry back", low)):
        if previous is None:
            env.expect(False, f"{label}: no change to start from")
            break
        await env.blocks(KEEP_BLOCKS)
        late = await env.tagged({rm.LMS_K16: setting})
        env.expect(env.valid_between(previous, late) < hold,
                   f"{label}: thresholds applied {env.valid_between(previous, late)} valid "
                   f"blocks into the hold")
        await env.hold_status(1, f"{label}: hold before it")
        change = log_change(env, label, await env.wait_change(previous, 2 * hold), previous)
        env.expect(change is not None and env.valid_between(previous, change) == hold + 1,
                   f"{label}: {change and env.valid_between(previous, change)} valid blocks "
                   f"after the change before, expected {hold + 1}")
        previous = change
    await env.blocks(hold + 20)
    await env.finish_hold()


@cocotb.test()
async def test_power_loss_in_hold(dut):
    """Inside the hold after an entry, the input falls to the dark level with
    i_adc_valid kept, and later the AGC gain is halved: DD mode is left on
    the first block whose running power is below the window, inside the
    hold, and that change starts a hold of its own before the entry back."""
    env, bench = await hold_bench(dut, "power loss in a hold")
    _, _, pn = await constant_edges(env, bench, bench.level(ms.LEVEL))
    hold = hold_blocks(0)
    low = int(DARK_MARGIN * 16 * pn / (ES[0] << 12))
    gain_low = int(GAIN_LOSS_MARGIN * 16 * pn / (ES[0] << 12))
    env.log(f"window LOW 0x{low:02x}, then 0x{gain_low:02x} for the gain loss, for W {16 * pn}")
    dark = np.full(LANES, rm.SHADOWS[rm.DARK_LEVEL][0])
    bright = np.full(LANES, startup.CONSTANT_CODE)
    tag = await env.tagged({rm.LMS_K16: ms.K_ALWAYS, rm.LMS_POWER_WINDOW: window(low, 0xFF)})
    entry = log_change(env, "entry", await env.wait_change(tag - 1, 40), tag)

    for label, drop, restore in (
            ("input at the dark level", dark, bright),
            ("AGC gain halved", {rm.AGC_GAIN_SET: startup.CONSTANT_GAIN // 2,
                                 rm.LMS_POWER_WINDOW: window(gain_low, 0xFF)},
             {rm.AGC_GAIN_SET: startup.CONSTANT_GAIN})):
        if entry is None:
            env.expect(False, f"{label}: no entry to start from")
            break
        await env.blocks(KEEP_BLOCKS)
        if isinstance(drop, dict):
            start = await env.tagged(drop)
        else:
            env.background = env.stream_source(drop)
            start = env.cycle
        left = log_change(env, label, await env.wait_change(entry, hold), entry)
        if left is None:
            env.expect(False, f"{label}: DD kept through the hold")
            break
        env.expect(start <= left and env.valid_between(entry, left) <= hold,
                   f"{label}: DD left {env.valid_between(entry, left)} valid blocks after the "
                   f"entry, after the drop and inside the hold of {hold}")
        await env.blocks(KEEP_BLOCKS)
        await env.hold_status(1, f"{label}: hold after the exit")
        if isinstance(restore, dict):
            await env.tagged(restore)
        else:
            env.background = env.stream_source(restore)
        back = log_change(env, f"{label}, restored", await env.wait_change(left, 2 * hold), left)
        env.expect(back is not None and env.valid_between(left, back) == hold + 1,
                   f"{label}: entry back {back and env.valid_between(left, back)} valid blocks "
                   f"after the exit, expected {hold + 1}")
        entry = back
    await env.blocks(hold + 20)
    await env.finish_hold()


@cocotb.test()
async def test_forced_return_hold(dut):
    """Forced RD with the rule met, then the return to automatic: the tagged
    block starts a hold, STATUS.MODE_HOLD reads 1 in it, and the entry comes
    2^NS + 1 valid blocks after the tag. A forced change starts no hold.
    With ADC gaps, forced DD with K asking for the exit, and a second return
    inside the hold of a first: the hold is loaded again."""
    env, bench = await hold_bench(dut, "forced mode and return")
    await constant_edges(env, bench, bench.level(ms.LEVEL))
    hold = hold_blocks(0)
    tag = await env.tagged({rm.LMS_K16: ms.K_ALWAYS})
    log_change(env, "automatic entry", await env.wait_change(tag - 1, 40), tag)
    await env.blocks(hold + 10)
    await env.hold_status(0, "after the entry's hold")

    # forced RD, then automatic with the rule met
    forced = await env.tagged({rm.LMS_CTRL: lms_ctrl(freeze=1, force=1)})
    left = log_change(env, "forced RD", await env.wait_change(forced - 1, 40), forced)
    env.expect(left == env.first_valid(forced),
               f"forced RD at the tagged block (cycle {forced}), seen {left}")
    await env.blocks(10)
    await env.hold_status(0, "forced RD, no hold")
    back = await env.tagged({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await env.hold_status(1, "after the return to automatic")
    await env.blocks(hold // 2)
    await env.hold_status(1, "half a hold after the return")
    entry = log_change(env, "entry after the return", await env.wait_change(back, 2 * hold), back)
    env.expect(entry is not None and env.valid_between(back, entry) == hold + 1,
               f"entry {entry and env.valid_between(back, entry)} valid blocks after the "
               f"return, expected {hold + 1}")
    await env.blocks(hold + 10)
    await env.hold_status(0, "after the hold of the entry")

    # a second return inside the hold of a first, with gaps so that the
    # applies fit in one hold
    env.background = env.stream_source(np.full(LANES, startup.CONSTANT_CODE), GAP_VALID)
    await env.tagged({rm.LMS_CTRL: lms_ctrl(freeze=1, force=2), rm.LMS_K16: ms.K_NEVER})
    await env.blocks(20)
    first = await env.tagged({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    await env.tagged({rm.LMS_CTRL: lms_ctrl(freeze=1, force=2)})
    await env.hold_status(1, "forced DD inside the hold of a return")
    second = await env.tagged({rm.LMS_CTRL: lms_ctrl(freeze=1)})
    env.expect(env.valid_between(first, second) < hold,
               f"second return {env.valid_between(first, second)} valid blocks after the first")
    left = log_change(env, "K exit after the second return", await env.wait_change(first, 3 * hold),
                      second)
    env.expect(left is not None and env.valid_between(second, left) == hold + 1,
               f"exit {left and env.valid_between(second, left)} valid blocks after the second "
               f"return, expected {hold + 1}")
    await env.blocks(hold + 20)
    await env.finish_hold()


@cocotb.test()
async def test_soft_reset_fill(dut):
    """A soft reset with the entry rule met from the first block: no entry
    before the short span is filled, and with K asking for the exit from
    inside the entry's hold, no exit before the long span is filled."""
    env, bench = await hold_bench(dut, "spans filling after a soft reset")
    level = bench.level(ms.LEVEL)
    await constant_edges(env, bench, level)
    short, long_ = 1 << SHORT_SHIFT[0], 1 << LONG_SHIFT[0]
    await env.write(rm.CTRL, 1)
    await bench.swap(level, {rm.LMS_K16: ms.k_word(0x3FF, 0)})
    await env.write(rm.CTRL, 0)
    released = env.cycle
    await env.hold_status(0, "after the soft reset")
    entry = log_change(env, "entry", await env.wait_change(released, long_), released)
    restart = env.first_valid(released)
    if entry is None or restart is None:
        env.expect(False, "entry after the soft reset seen")
    else:
        env.first_filled(entry, restart, short, "entry")
        await env.blocks(KEEP_BLOCKS)
        await env.tagged({rm.LMS_K16: ms.k_word(0, 0)})
        left = log_change(env, "K exit", await env.wait_change(entry, 2 * long_), entry)
        if left is None:
            env.expect(False, "K exit after the long span filled")
        else:
            env.expect(env.valid_between(entry, left) > hold_blocks(0),
                       "K exit after the entry's hold")
            env.first_filled(left, restart, long_, "K exit")
    await env.blocks(hold_blocks(0) + 20)
    await env.finish_hold()


@cocotb.test()
async def test_qam_order_in_hold(dut):
    """An apply of DEMAP_CTRL.QAM64 inside the hold of an entry: the hold
    ends 2^NS valid blocks after the entry as loaded in 16-QAM, neither
    restarted nor cleared, and the running means restart from the tagged
    block, so the K exit that the 64-QAM thresholds ask for waits for the
    long 64-QAM span. The exit's hold is one 64-QAM short span, and the order
    change back outside a hold restarts the means, so an entry opened a few
    blocks later waits for the 16-QAM short span."""
    env, bench = await hold_bench(dut, "QAM order change in a hold")
    await constant_edges(env, bench, bench.level(ms.LEVEL))
    tag = await env.tagged({rm.LMS_K16: ms.K_ALWAYS, rm.LMS_K64: ms.k_word(0, 0)})
    entry = log_change(env, "16-QAM entry", await env.wait_change(tag - 1, 40), tag)
    if entry is None:
        env.expect(False, "16-QAM entry seen")
        await env.finish_hold()
        return
    await env.blocks(KEEP_BLOCKS)
    # STAGE 0 keeps 64-QAM RD mode in the constant-modulus stage, so no stage
    # change loads a hold that would reach into the order change back
    change = await env.tagged({rm.DEMAP_CTRL: 1, rm.LMS_CM64: 0})
    env.expect(env.valid_between(entry, change) < hold_blocks(0),
               f"order change {env.valid_between(entry, change)} valid blocks into the hold")
    await env.blocks(5)
    z2 = await env.read(rm.LMS_Z2, strict=True)
    z4 = await env.read(rm.LMS_Z4, strict=True)
    env.log(f"64-QAM means after the restart: LMS_Z2 0x{z2:06x}, LMS_Z4 0x{z4:08x}, K "
            f"{ms.k_value(z2, z4):.4f}")
    await env.blocks(hold_blocks(0) + 5)
    end = env.hold_end(entry)
    held = end and env.valid_between(entry, end)
    env.expect(held == hold_blocks(0), f"hold of the 16-QAM entry over {held} valid blocks, "
                                       f"expected {hold_blocks(0)}")

    long_ = 1 << LONG_SHIFT[1]
    left = log_change(env, "64-QAM K exit", await env.wait_change(entry, 2 * long_), change)
    if left is None:
        env.expect(False, "64-QAM K exit seen")
    else:
        env.first_filled(left, change, long_, "64-QAM K exit")
        await env.blocks(hold_blocks(1) + 5)
        end = env.hold_end(left)
        held = end and env.valid_between(left, end)
        env.expect(held == hold_blocks(1), f"hold of the 64-QAM exit over {held} valid blocks, "
                                           f"expected {hold_blocks(1)}")

        # Back to 16-QAM outside a hold with the entry closed, then opened a
        # few blocks later. The tagged block and the two after it still judge
        # the means held before the restart.
        back = await env.tagged({rm.DEMAP_CTRL: 0, rm.LMS_K16: CLOSED})
        await env.blocks(KEEP_BLOCKS)
        opened = await env.tagged({rm.LMS_K16: ms.K_ALWAYS})
        env.expect(env.valid_between(back, opened) < hold_blocks(0),
                   f"entry opened {env.valid_between(back, opened)} valid blocks after the "
                   f"order change")
        again = log_change(env, "16-QAM entry after the order change",
                           await env.wait_change(back - 1, 4 * hold_blocks(0)), back)
        if again is None:
            env.expect(False, "16-QAM entry after the order change seen")
        else:
            env.first_filled(again, back, 1 << SHORT_SHIFT[0], "16-QAM entry")
    await env.blocks(hold_blocks(0) + 20)
    await env.finish_hold()
