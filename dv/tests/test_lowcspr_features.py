from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import equalizer as eq
from model import regs as rm
from model import stimulus
from test_lowcspr import LANES, SEED, SYMBOLS, link_env, lms_ctrl

SHORT_SPAN_BLOCKS = 1 << int(round(np.log2(1000 / SYMBOLS)))  # short span of K in 16-QAM


# MODEL EVENTS
def count_register_events(env):
    """Counts the rules the register model acts on, cycle by cycle."""
    counts = Counter()
    step = env.model.regs.step

    def counted(inputs):
        events = step(inputs)
        counts.update(events)
        return events
    env.model.regs.step = counted
    return counts


class BoundaryWatch:
    """Cycles in which the apply tag is at the FFE input, and the block
    boundaries at which the model took a snapshot together with a swap or a
    guard shift."""

    def __init__(self, env):
        self.env = env
        self.tags = []
        self.shifts = []
        self.landed = {"swap": [], "shift": []}
        env.watchers.append(self.watch)

    def watch(self, cycle, entry):
        model = self.env.model
        if model.recon.outputs[model.front].apply:
            self.tags.append(cycle)
        events = model.equalizer.bank_events.get(cycle - 1, {})
        if events.get("shift"):
            self.shifts.append(cycle - 1)
        if events.get("snap"):
            for kind in ("swap", "shift"):
                if events.get(kind):
                    self.landed[kind].append(cycle - 1)

    async def tag_after(self, access, limit=200):
        for _ in range(limit):
            later = [cycle for cycle in self.tags if cycle > access]
            if later:
                return later[0]
            await self.env.cycles(1)
        raise AssertionError(f"no apply tag at the FFE input after cycle {access}")


# SNAPSHOT
async def snapshot(env, edge=None):
    """CMD.SNAPSHOT, its access cycle at ``edge + 2`` when an edge is given.
    Returns the access cycle."""
    if edge is None:
        result = await env.apb.transfer(True, rm.CMD, rm.CMD_SNAPSHOT)
    else:
        assert env.edge_cycle_now() <= edge, \
            f"edge {edge} for the snapshot is already past (now {env.edge_cycle_now()})"
        while env.edge_cycle_now() < edge:
            await RisingEdge(env.dut.i_clk)
        result = await env.apb.transfer(True, rm.CMD, rm.CMD_SNAPSHOT, aligned=True)
    cycle = env.edge_cycle_now()
    assert not result.error, "CMD.SNAPSHOT got PSLVERR"
    if edge is not None:
        assert cycle == edge + 2, f"snapshot access in cycle {cycle}, aimed at {edge + 2}"
    return cycle


async def snapshot_words(env, label, indices=range(32)):
    """SNAP_DATA read back; every read is also compared by the testbench."""
    words = {}
    wrong = []
    for index in indices:
        await env.write(rm.SNAP_INDEX, index)
        seen = await env.read(rm.SNAP_DATA)
        want = env.model.equalizer.snapshot_word(index) if index <= eq.TAP_INDEX_P else 0
        words[index] = seen
        if seen != want:
            wrong.append((label, index, hex(seen), hex(want)))
    return words, wrong


async def snapshot_flags(env):
    """STATUS.SNAP_BUSY and IRQ_STATUS.SNAP_DONE, both compared with the
    register model in the read; SNAP_DONE is cleared after it is seen."""
    status = await env.read(rm.STATUS)
    irq = await env.read(rm.IRQ_STATUS)
    if irq >> rm.IRQ_SNAP_DONE & 1:
        await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_SNAP_DONE)
    return bool(status & rm.STATUS_SNAP_BUSY), bool(irq >> rm.IRQ_SNAP_DONE & 1)


def spike_taps(rng, centre=10.0):
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[eq.CENTRE] = centre
    taps += rng.uniform(-0.3, 0.3, eq.TAPS) + 1j * rng.uniform(-0.3, 0.3, eq.TAPS)
    return taps


# TESTS
@cocotb.test()
async def test_qam64(dut):
    """64-QAM link with the 64-QAM thresholds, every quadrant rotation, and a
    switch to 16-QAM ordering and back mid-stream."""
    env = await link_env(dut, "64-QAM", 1100 * SYMBOLS, order=64, snr_db=26.0, tready=0.9,
                         settings={rm.DEMAP_CTRL: 1, rm.LMS_MSE_ENTER: 0x019E,
                                   rm.LMS_MSE_EXIT: 0x040F})
    blocks = Counter()

    def watch(cycle, entry):
        equalizer = env.model.equalizer
        if equalizer.demap_blocks.get(cycle - 1, {}).get("valid"):
            setting = equalizer.demap_active
            blocks[setting.qam64, setting.rotation] += 1
    env.watchers.append(watch)
    await env.cycles(150)
    blocks.clear()

    for rotation in (1, 2, 3, 0):
        await env.apply({rm.DEMAP_CTRL: 1 | rotation << 8})
        await env.cycles(50)
    await env.apply({rm.DEMAP_CTRL: 0})
    await env.cycles(50)
    await env.apply({rm.DEMAP_CTRL: 1})
    await env.cycles(50)
    env.background = env.idle_source()
    await env.drain()
    seen = {f"{64 if qam64 else 16}-QAM, rotation {rotation}": count
            for (qam64, rotation), count in sorted(blocks.items())}
    dut._log.info(f"blocks demapped per setting {seen}")
    env.finish(minimum=200)
    wanted = [(1, rotation) for rotation in range(4)] + [(0, 0)]
    missing = [setting for setting in wanted if blocks[setting] < 20]
    assert not missing, f"fewer than 20 blocks demapped with (QAM64, ROTATION) {missing}"


@cocotb.test()
async def test_snapshot_at_swap(dut):
    """CMD.SNAPSHOT aimed at the block where an apply swaps the banks and at
    the blocks either side, a second command while SNAP_BUSY is set, and the
    snapshot read back."""
    env = await link_env(dut, "snapshot at swap", 1100 * SYMBOLS, tready=0.9)
    events = count_register_events(env)
    watch = BoundaryWatch(env)
    rng = np.random.default_rng(SEED + 40)
    await env.cycles(40)

    # apply tag latency to the FFE input
    await env.apply({rm.MSE_CTRL: 6})
    access = env.edge_cycle_now()
    latency = await watch.tag_after(access) - access

    wrong = []
    flags = []
    bank = 1
    for offset in (-1, 0, 1):
        await env.load_bank(bank, spike_taps(rng), p=offset & 1)
        await env.apply({rm.FFE_CTRL: bank})
        swap = env.edge_cycle_now() + latency
        await snapshot(env, edge=swap + offset - 3)
        flags.append(await snapshot_flags(env))
        await env.cycles(6)
        flags.append(await snapshot_flags(env))
        wrong += (await snapshot_words(env, f"offset {offset}"))[1]
        bank ^= 1

    # a second command two cycles after the first is ignored
    before = events["snapshot"]
    first = await snapshot(env)
    await snapshot(env, edge=first)
    await env.cycles(6)
    flags.append(await snapshot_flags(env))
    wrong += (await snapshot_words(env, "while busy"))[1]
    taken = events["snapshot"] - before

    env.background = env.idle_source()
    await env.drain()
    dut._log.info(f"tag latency {latency} cycles, snapshots with a swap at "
                  f"{watch.landed['swap']}, (SNAP_BUSY, SNAP_DONE) reads {flags}, "
                  f"snapshots from the last two commands {taken}")
    env.finish(minimum=50)
    assert env.model.equalizer.statistics["swaps"] == 3, "the model did not swap at every apply"
    assert len(watch.landed["swap"]) == 1, "one snapshot must fall in the block of a swap"
    assert taken == 1, f"{taken} snapshots from two commands two cycles apart"
    assert sum(done for _, done in flags) == 4, "SNAP_DONE not seen once for each snapshot"
    assert not wrong, f"SNAP_DATA differs (case, index, seen, expected): {wrong}"


@cocotb.test()
async def test_snapshot_at_shift(dut):
    """CMD.SNAPSHOT aimed at the block of a guard shift and at the blocks
    either side, with frozen taps and a hold-off of 200 blocks so the shifts
    come 201 cycles apart."""
    holdoff = 200
    env = await link_env(dut, "snapshot at shift", 1100 * SYMBOLS,
                         settings={rm.LMS_CTRL: lms_ctrl(freeze=1, guard=1),
                                   rm.GUARD_CTRL: holdoff << 16 | 64})
    watch = BoundaryWatch(env)
    await env.cycles(30)

    # spike seven taps late, so that several shifts follow
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[eq.CENTRE + 7] = 10.5
    await env.load_bank(1, taps, p=0)
    await env.apply({rm.FFE_CTRL: 1})
    for _ in range(300):
        if watch.shifts:
            break
        await env.cycles(1)
    assert watch.shifts, "the model made no guard shift"

    wrong = []
    for offset in (-1, 0, 1):
        last = watch.shifts[-1]
        count = len(watch.shifts)
        await snapshot(env, edge=last + holdoff + 1 + offset - 3)
        await env.cycles(6)
        await snapshot_flags(env)
        wrong += (await snapshot_words(env, f"offset {offset}"))[1]
        for _ in range(holdoff + 10):
            if len(watch.shifts) > count:
                break
            await env.cycles(1)
        assert len(watch.shifts) > count, "the model made no further guard shift"

    env.background = env.idle_source()
    await env.drain()
    dut._log.info(f"guard shifts at {watch.shifts}, snapshots with a shift at "
                  f"{watch.landed['shift']}")
    env.finish(minimum=50)
    assert len(watch.landed["shift"]) == 1, "one snapshot must fall in the block of a shift"
    assert not wrong, f"SNAP_DATA differs (case, index, seen, expected): {wrong}"


def rail_source(env, codes, every):
    """Link blocks with every ``every``-th block at random rails (0 and 255),
    so clips and floor hits come in bursts."""
    blocks = stimulus.blocks(np.asarray(codes), LANES)
    index = 0
    while True:
        if index % every == every - 1:
            data = env.rng.choice([0, 255], LANES)
        else:
            data = blocks[index % len(blocks)]
        valid = int(env.rng.random() < 0.97)
        yield {"valid": valid, "data": data}
        index += valid


@cocotb.test()
async def test_clear_counters(dut):
    """CMD.CLEAR_COUNTERS under traffic with clips, floor hits, gaps, drops
    and mode changes, so that clears meet increments; the counters against
    the model once the pipeline is idle, then a clear of an idle pipeline."""
    # The widest power window and K thresholds leave the mode to the MSE
    # thresholds alone. The entry is made on the link before the rail bursts,
    # because it waits for the short span of K to fill and the bursts then
    # hold the running power above the widest window. The exit after the
    # last clear comes once the hold of the entry has ended.
    env = await link_env(dut, "clear counters", 900 * SYMBOLS, tready=0.6,
                         settings={rm.LMS_MSE_ENTER: 0xFFF0, rm.LMS_MSE_EXIT: 0xFFFF,
                                   rm.LMS_POWER_WINDOW: 0xFF00, rm.LMS_K16: 0x03FF03FF})
    events = count_register_events(env)
    await env.cycles(120 + SHORT_SPAN_BLOCKS)
    await wait_mode_hold(env)
    env.background = rail_source(env, env.link.codes, 4)
    await env.cycles(60)
    for _ in range(6):
        await env.write(rm.CMD, rm.CMD_CLEAR_COUNTERS)
        await env.cycles(int(env.rng.integers(2, 20)))
    await env.write(rm.CMD, rm.CMD_CLEAR_COUNTERS)
    await env.apply({rm.LMS_MSE_ENTER: 0x0008, rm.LMS_MSE_EXIT: 0x0010})
    await env.cycles(80)
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()

    # idle clear
    await env.write(rm.CMD, rm.CMD_CLEAR_COUNTERS)
    await env.cycles(4)
    cleared = await env.check_counters()
    dut._log.info(f"register model events {dict(events)}")
    env.finish(minimum=50)
    empty = [name for name in ("clip", "floor", "lost", "drop", "mode_change")
             if not counts[name]]
    assert not empty, f"no count after the last clear in {empty}"
    assert events["clear_with_increment"] >= 3, "fewer than three clears met an increment"
    assert not any(cleared.values()), f"counters after an idle clear {cleared}"


async def wait_mode_hold(env):
    """Wait until STATUS.MODE_HOLD clears."""
    for _ in range(2 * SHORT_SPAN_BLOCKS):
        if not await env.read(rm.STATUS) & rm.STATUS_MODE_HOLD:
            return
        await env.cycles(8)
    raise AssertionError("STATUS.MODE_HOLD set for longer than the short span")


async def irq_status(env, clear=True):
    value = await env.read(rm.IRQ_STATUS)
    if clear and value:
        await env.write(rm.IRQ_STATUS, value)
    return value


@cocotb.test()
async def test_tap_saturation(dut):
    """A weak signal makes the LMS raise the gain until the centre tap
    saturates, at the upper rail in one bank and the lower rail in the other;
    the saturated tap in the snapshot, and IRQ_STATUS.TAP_SAT sticky until
    cleared."""
    base_ctrl = lms_ctrl(step_k=6, force=1)
    env = await link_env(dut, "tap saturation", 1100 * SYMBOLS, cspr_db=30.0,
                         settings={rm.LMS_CTRL: base_ctrl, rm.AGC_GAIN_SET: 0x040})
    statistics = env.model.equalizer.statistics
    await env.cycles(20)
    wrong = []
    for bank, value, rail in ((1, 31.99, "upper_rail"), (0, -31.99, "lower_rail")):
        taps = np.zeros(eq.TAPS, dtype=complex)
        taps[eq.CENTRE] = value
        await env.load_bank(bank, taps)
        await env.apply({rm.FFE_CTRL: bank, rm.LMS_CTRL: base_ctrl})
        await env.wait_not_busy()
        for _ in range(15):
            await env.cycles(30)
            if statistics[rail]:
                break
        name = rail.replace("_", " ")
        view = env.model.equalizer.bank.view()
        dut._log.info(f"bank {bank}: {name} hits {statistics[rail]}, centre tap "
                      f"0x{int(view.acc_i[eq.CENTRE]) & 0xFFFFFFF:07x}")
        assert statistics[rail], f"no tap reached the {name}"

        await env.apply({rm.LMS_CTRL: base_ctrl | 1 << 8})
        await env.wait_not_busy()
        await env.cycles(30)
        await env.write(rm.CMD, rm.CMD_SNAPSHOT)
        await env.cycles(6)
        words, errors = await snapshot_words(env, name, (eq.CENTRE, eq.TAP_INDEX_P))
        wrong += errors
        dut._log.info(f"bank {bank}: centre tap in the snapshot 0x{words[eq.CENTRE]:08x}")
        irq = await irq_status(env, clear=True)
        assert irq >> rm.IRQ_TAP_SAT & 1, "IRQ_STATUS.TAP_SAT not set, or not sticky"
        irq = await irq_status(env, clear=False)
        assert not irq >> rm.IRQ_TAP_SAT & 1, "IRQ_STATUS.TAP_SAT did not clear"
    env.background = env.idle_source()
    await env.drain()
    env.finish(minimum=50)
    assert not wrong, f"SNAP_DATA differs (case, index, seen, expected): {wrong}"


@cocotb.test()
async def test_freeze_and_leakage(dut):
    """FREEZE with a leakage shift set holds every tap while the pipeline
    runs; without FREEZE the leakage pulls the taps toward zero. The taps are
    read through snapshots."""
    env = await link_env(dut, "freeze and leakage", 1100 * SYMBOLS, tready=0.9)
    await env.cycles(100)
    await env.apply({rm.LMS_CTRL: lms_ctrl(freeze=1, leak=6)})
    await env.wait_not_busy()
    await env.cycles(30)
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(6)
    frozen, wrong = await snapshot_words(env, "frozen", range(eq.TAP_INDEX_P + 1))
    view = env.model.equalizer.bank.view()
    await env.cycles(80)
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(6)
    held, errors = await snapshot_words(env, "held", range(eq.TAP_INDEX_P + 1))
    wrong += errors
    after = env.model.equalizer.bank.view()
    assert np.array_equal(view.acc_i, after.acc_i) and np.array_equal(view.acc_q, after.acc_q), \
        "the model's taps moved under FREEZE"
    assert env.model.equalizer.statistics["frozen"] > 0, "no update was dropped by FREEZE"

    await env.apply({rm.LMS_CTRL: lms_ctrl(step_k=12, leak=6)})
    await env.wait_not_busy()
    await env.cycles(150)
    await env.write(rm.CMD, rm.CMD_SNAPSHOT)
    await env.cycles(6)
    leaked, errors = await snapshot_words(env, "leaked", (eq.CENTRE,))
    wrong += errors
    leaked_view = env.model.equalizer.bank.view()
    env.background = env.idle_source()
    await env.drain()
    centre = [words[eq.CENTRE] & 0xFFFF for words in (frozen, held, leaked)]
    dut._log.info(f"centre tap I in the snapshots (frozen, held, leaked) "
                  f"{[hex(value) for value in centre]}")
    env.finish(minimum=50)
    assert not wrong, f"SNAP_DATA differs (case, index, seen, expected): {wrong}"
    assert frozen == held, "the snapshots before and after the frozen interval differ"
    assert abs(leaked_view.acc_i[eq.CENTRE]) < abs(after.acc_i[eq.CENTRE]), \
        "leakage did not pull the centre tap down"
