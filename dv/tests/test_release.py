import os

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

# The 2-sps suites pass no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_lowcspr as top  # noqa: E402
from model import equalizer as eq
from model import regs as rm

LANES = top.LANES
SYMBOLS = LANES // 2
HOLDOFF = 32
GUARD_THRESH_MIN = 48
TUSER_DISC = 1
TUSER_SLIP = 2
BUFFER_DEPTH = 8
LONG_SOFT_RESET = 24  # cycles, longer than the FFE-to-buffer delay
IRQ_WATCHED = 1 << rm.IRQ_SLIP | 1 << rm.IRQ_DROP


def lms_ctrl(step_k=10, freeze=0, force=0, guard=0, leak=0):
    return step_k | freeze << 8 | force << 9 | guard << 12 | leak << 16


class ReleaseEnv(top.TopEnv):
    """Top-level bench that also keeps the beats taken at the port with the
    o_tuser seen there, the soft reset of the register model per cycle, and
    what the output buffer did with every block that carried a slip."""

    def __init__(self, dut, name, tready=1.0):
        super().__init__(dut, name, tready=tready)
        self.port_beats = []  # (cycle, o_tuser)
        self.soft = {}
        self.slip_blocks = []  # (cycle, what the buffer did)

    def compare(self, c, regs_out, stream):
        super().compare(c, regs_out, stream)
        self.soft[c] = regs_out.soft_rst

    def account(self, c, ready, events, demap):
        super().account(c, ready, events, demap)
        if self.sample(self.dut.o_tvalid) and ready:
            self.port_beats.append((c, self.sample(self.dut.o_tuser)))
        if events.dropped and demap.slip:
            self.slip_blocks.append((c, "dropped"))
        if events.written is not None and events.written.slip:
            self.slip_blocks.append((c, "written"))
        if any(entry.slip for entry in events.flushed):
            self.slip_blocks.append((c, "flushed"))

    def beats_from(self, cycle):
        return [(c, user) for c, user in self.port_beats if c >= cycle]

    def soft_window(self, first):
        """First and last cycle of the soft reset that starts at or after ``first``."""
        cycles = sorted(c for c, value in self.soft.items() if value and c >= first)
        assert cycles, "no soft reset seen"
        last = cycles[0]
        while self.soft.get(last + 1):
            last += 1
        return cycles[0], last


async def release_env(dut, name, tready=1.0):
    env = ReleaseEnv(dut, name, tready=tready)
    await env.start()
    await env.reset()
    env.link = top.link_codes(env.rng, 1200 * SYMBOLS)
    env.word = top.stimulus.offset_word(env.link.offset_hz, negate=False)
    env.background = env.stream_source(env.link.codes)
    await settle(env)
    return env


async def settle(env):
    settings = top.base_settings(env.word)
    settings.update({rm.LMS_CTRL: lms_ctrl(freeze=1, guard=1),
                     rm.GUARD_CTRL: HOLDOFF << 16 | GUARD_THRESH_MIN})
    await env.apply(settings)
    await env.write(rm.IRQ_ENABLE, IRQ_WATCHED)


async def arm_slip(env):
    """Swap in a bank whose spike is one tap late with p = 0, so the guard
    makes exactly one shift and that shift slips. Returns the cycle in which
    the tap bank applies the shift, known three cycles ahead from the
    hold-off that the swap loads."""
    equalizer = env.model.equalizer
    assert equalizer.reset_hold == 0, "a soft-reset hold is still running"
    bank = 1 - equalizer.active_bank()
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[eq.CENTRE + 1] = 10.5
    await env.load_bank(bank, taps, p=0)
    await env.write(rm.IRQ_STATUS, 0x7F)
    await env.apply({rm.FFE_CTRL: bank})
    start = env.cycle
    while not (equalizer.hold == 1 and equalizer.active_bank() == bank):
        await env.cycles(1)
        assert env.cycle - start < 400, "the swap loaded no hold-off"
    return env.edge_cycle_now() + 3


async def write_at(env, access, address, data):
    """APB write whose access phase is in cycle ``access``."""
    edge = access - 2
    assert env.edge_cycle_now() <= edge, f"cycle {access} for the write is already past"
    while env.edge_cycle_now() < edge:
        await RisingEdge(env.dut.i_clk)
    result = await env.apb.transfer(True, address, data, aligned=True)
    assert not result.error and env.edge_cycle_now() == access, \
        f"write to 0x{address:03x} landed in cycle {env.edge_cycle_now()}, aimed at {access}"


def slip_beats(beats):
    return [(c, user) for c, user in beats if user & TUSER_SLIP]


# SOFT RESET AROUND A SLIP
# Each case is (name, soft reset start after the shift, long soft reset,
# TREADY, where the slip must show). A soft reset that starts up to six
# cycles after the shift makes the slipped block invalid at the FFE, which
# carries the flag; from seven cycles on the block leaves the FFE valid.
SOFT_RESET_CASES = (
    ("slip flagged in the soft reset", 1, True, "high", "first block after"),
    ("slip flagged in the cycle before the soft reset", 3, False, "high", "first block after"),
    ("slipped block invalid at the FFE", 6, False, "high", "first block after"),
    ("slipped block past the FFE, long soft reset", 7, True, "high", "lost"),
    ("slipped block past the FFE, short soft reset", 7, False, "high", "first block after"),
    ("slipped block between the FFE and the buffer", 12, True, "high", "lost"),
    ("slipped block in the buffer behind the head", 20, True, "stall", "lost"),
    ("slipped block presented and held", 20, True, "hold", "held beat"),
)


async def soft_reset_case(env, case):
    name, delay, long, ready_mode, outcome = case
    slips_before = await env.read(rm.SLIP_COUNT, strict=True)
    shift = await arm_slip(env)
    start = shift + delay
    state = {"holding": False, "release": None}

    # A stall from 12 cycles after the shift stores the slipped block behind
    # the head; the hold keeps the slipped block on the port once presented.
    def ready(c):
        if ready_mode == "stall":
            low = shift + 12 <= c and (state["release"] is None or c <= state["release"])
            return int(not low)
        if ready_mode == "hold":
            if not state["holding"] and c > shift and env.model.out.presentable() \
                    and env.model.out.queue[0].slip:
                state["holding"] = True
            if state["holding"] and (state["release"] is None or c <= state["release"]):
                return 0
        return 1
    env.tready = ready

    # soft reset aimed at the shift
    await write_at(env, start - 1, rm.CTRL, 1)
    slipped = env.model.equalizer.bank_events.get(shift, {}).get("slip", 0)
    found = []
    if delay == 1:
        await env.cycles(2)
        inside = await env.read(rm.SLIP_COUNT, strict=True)
        irq = await env.read(rm.IRQ_STATUS)
        status = await env.read(rm.STATUS)
        found.append(("SLIP_COUNT in the soft reset", inside - slips_before, 1))
        found.append(("IRQ_STATUS.SLIP in the soft reset", irq >> rm.IRQ_SLIP & 1, 1))
        found.append(("STATUS.SOFT_RST at those reads", int(bool(status & rm.STATUS_SOFT_RST)), 1))
    if long:
        while env.cycle < start + LONG_SOFT_RESET:
            await env.cycles(1)
    await env.write(rm.CTRL, 0)
    first, last = env.soft_window(start - 1)
    state["release"] = last + 3
    reached = slipped == 1 and first == start

    await env.cycles(80)
    slips = await env.read(rm.SLIP_COUNT, strict=True) - slips_before
    irq = await env.read(rm.IRQ_STATUS)
    env.tready = 1.0

    # TUSER against the rule of the specification; with TREADY low the beat
    # presented when the soft reset starts is kept and leaves first
    beats = env.beats_from(shift)
    after = [(c, user) for c, user in beats if c > last]
    written = after[1:] if ready_mode in ("stall", "hold") else after
    flagged = slip_beats(beats)
    if outcome == "first block after":
        found.append(("slip beats", flagged, written[:1]))
        found.append(("o_tuser of the first block written after",
                      written[0][1] if written else None, TUSER_DISC | TUSER_SLIP))
    elif outcome == "lost":
        found.append(("slip beats", flagged, []))
        found.append(("o_tuser of the first block written after",
                      written[0][1] if written else None, TUSER_DISC))
    else:
        found.append(("slip beats", flagged, after[:1]))
        found.append(("o_tuser of the first block written after",
                      written[0][1] if written else None, TUSER_DISC))
    found.append(("SLIP_COUNT increment", slips, 1))
    found.append(("IRQ_STATUS.SLIP", irq >> rm.IRQ_SLIP & 1, 1))
    wrong = [(quantity, seen, want) for quantity, seen, want in found if seen != want]
    buffer = [what for c, what in env.slip_blocks if c >= shift]
    env.dut._log.info(f"{env.name}: {name}: shift in cycle {shift}, soft reset {first} to "
                      f"{last}, slipped block in the buffer {buffer or 'never'}, beats after "
                      f"the shift {beats[:12]}, case reached {reached}, differences {wrong}")
    assert reached, f"{name}: no slip at cycle {shift}, or the soft reset did not start at {start}"
    if ready_mode in ("stall", "hold"):
        assert buffer and buffer[0] == "written", f"{name}: the slipped block was not stored"

    # i_rst_n ends the hold of the soft reset, which would otherwise keep the
    # guard quiet for 512 blocks
    await env.reset()
    await settle(env)
    return wrong


@cocotb.test()
async def test_slip_around_soft_reset(dut):
    """A guard slip at fixed distances before a soft reset, from the slip
    flag inside the soft reset to a slipped block held on the port: TUSER,
    SLIP_COUNT and IRQ_STATUS.SLIP against the rule of the specification,
    every beat and o_irq against the model."""
    env = await release_env(dut, "slip around a soft reset")
    failures = []
    for case in SOFT_RESET_CASES:
        wrong = await soft_reset_case(env, case)
        if wrong:
            failures.append((case[0], wrong))
    env.background = env.idle_source()
    await env.drain()
    await env.check_counters()
    env.finish(minimum=50)
    assert not failures, "; ".join(f"{name}: {wrong}" for name, wrong in failures)


# SLIP IN AN OUTPUT STALL
STALL_CASES = (
    ("slipped block dropped at the full buffer", 4, "dropped"),
    ("slipped block stored before the drops", 12, "written"),
)
STALL_END = 48  # cycles after the shift


@cocotb.test()
async def test_slip_in_stall(dut):
    """TREADY low past the buffer depth around a guard slip, once so that
    the slipped block is dropped and once so that it is stored and the drops
    come after it; TUSER, DROP_COUNT, SLIP_COUNT and the interrupt."""
    env = await release_env(dut, "slip in a stall")
    failures = []
    for name, stall, fate in STALL_CASES:
        shift = await arm_slip(env)
        env.tready = lambda c, low=shift + stall, high=shift + STALL_END: int(not low <= c <= high)
        await env.cycles(4)
        slipped = env.model.equalizer.bank_events.get(shift, {}).get("slip", 0)
        await env.cycles(STALL_END + 36)
        irq = await env.read(rm.IRQ_STATUS)
        env.tready = 1.0

        # the stored blocks leave first, then the first block written after the drops
        beats = env.beats_from(shift + stall)
        stored, later = beats[:BUFFER_DEPTH], beats[BUFFER_DEPTH:]
        buffer = [what for c, what in env.slip_blocks if c >= shift]
        found = [("beats taken after the stall", len(beats) > BUFFER_DEPTH, True),
                 ("IRQ_STATUS.SLIP and DROP", irq & IRQ_WATCHED, IRQ_WATCHED)]
        if fate == "dropped":
            found += [("slip beats among the stored blocks", slip_beats(stored), []),
                      ("o_tuser of the first block after the drops",
                       later[0][1] if later else None, TUSER_DISC | TUSER_SLIP),
                      ("slip beats after it", slip_beats(later[1:]), [])]
        else:
            found += [("slip beats among the stored blocks", len(slip_beats(stored)), 1),
                      ("o_tuser of the slipped block",
                       slip_beats(stored)[0][1] if slip_beats(stored) else None, TUSER_SLIP),
                      ("o_tuser of the first block after the drops",
                       later[0][1] if later else None, TUSER_DISC),
                      ("slip beats after the stored blocks", slip_beats(later), [])]
        wrong = [(quantity, seen, expected) for quantity, seen, expected in found
                 if seen != expected]
        env.dut._log.info(f"{env.name}: {name}: shift in cycle {shift}, slipped block "
                          f"{buffer or 'never seen'}, beats {beats[:12]}, differences {wrong}")
        assert slipped, f"{name}: no slip at cycle {shift}"
        assert buffer and buffer[0] == fate, f"{name}: slipped block {buffer}, {fate} expected"
        if wrong:
            failures.append((name, wrong))

        # With blocks arriving every cycle the buffer keeps its fill after a
        # stall, so a gap in the ADC input drains it for the next case.
        env.queue.extend([{"valid": 0, "data": None}] * 12)
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()
    env.finish(minimum=50)
    assert counts["slip"] == len(STALL_CASES), f"SLIP_COUNT {counts['slip']}"
    assert counts["drop"] > 0, "no block was dropped"
    assert not failures, "; ".join(f"{name}: {wrong}" for name, wrong in failures)
