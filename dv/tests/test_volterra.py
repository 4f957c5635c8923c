import os

import cocotb
import numpy as np

# The 2-sps suite passes no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_lowcspr as top  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import out as out_model  # noqa: E402
from model import regs as rm  # noqa: E402
from model import firmware, stimulus, volterra  # noqa: E402

LANES = top.LANES
LOW_CSPR = top.LOW_CSPR
VOLTERRA = int(os.environ.get("BQK_VOLTERRA", "0"))
SYMBOLS = LANES // 2
# The kernel earns its cost at 8 dB CSPR in the 2-sps build and 6 dB in the
# low-CSPR build, so the tests run there.
CSPR_DB = 6.0 if LOW_CSPR else 8.0
QUIET_LMS = top.lms_ctrl(freeze=1, force=eq.FORCE_RD)
IRQ_KERNEL = 1 << rm.IRQ_KERNEL_SAT


# WHOLE-BLOCK MODEL WITH THE KERNEL
class VolterraTopModel(top.TopModel):
    """The shared chain with the kernel in the equalizer and its registers
    in the register model. The kernel takes the NCO phase and word of the
    block at the FFE input, its settings from the pending set and its bank
    writes from the register model."""

    def __init__(self, lanes, low_cspr):
        super().__init__(lanes, low_cspr)
        self.kernel = volterra.Kernel(lanes, low_cspr)
        self.equalizer = eq.Equalizer(lanes, kernel=self.kernel)
        self.equalizer.cycle = 1
        self.regs = rm.RegsModel(lanes, low_cspr, self.kernel.d_lms, volterra=1)

    def regs_inputs(self, port):
        inputs = super().regs_inputs(port)
        kernel = self.kernel
        index = self.regs.plain[rm.SNAP_INDEX]
        if index >= volterra.SNAP_FIRST:
            inputs.snap_data = kernel.snapshot_word(index - volterra.SNAP_FIRST)
        inputs.kernel_sat = kernel.sat_out
        word = self.regs.plain[rm.KERNEL_INDEX]
        inputs.kernel_rdata = kernel.bank.word(word >> volterra.INDEX_BANK_BIT & 1,
                                               word & volterra.INDEX_MASK)
        return inputs

    def step(self, port):
        front = self.recon.outputs[self.front]
        self.kernel.side_inputs(
            nco=(front.extra.get("theta", 0), front.extra.get("freq", 0)),
            pending=volterra.settings(self.regs.pending),
            write=self.regs.kernel_wr)
        return super().step(port)


# TESTBENCH
class VolterraEnv(top.TopEnv):
    def __init__(self, dut, name, tready=1.0):
        assert VOLTERRA == 1, \
            f"the kernel tests need a VOLTERRA = 1 build, the suite passes {VOLTERRA}"
        super().__init__(dut, name, tready=tready)
        self.model = VolterraTopModel(LANES, LOW_CSPR)

    @property
    def equalizer(self):
        return self.model.equalizer

    @property
    def kernel(self):
        return self.model.kernel

    def log(self, text):
        self.dut._log.info(f"{self.name}: {text}")

    # KERNEL BANK ACCESS
    async def kernel_transfer(self, write, data=0):
        result = await self.apb.transfer(write, rm.KERNEL_DATA, data)
        access = self.access_at(self.edge_cycle_now())
        if access is None:
            self.mismatch(self.cycle, "KERNEL_DATA access not seen by the model")
        elif bool(result.error) != bool(access[3]):
            self.mismatch(self.cycle, f"KERNEL_DATA PSLVERR {int(result.error)}, model "
                                      f"{int(access[3])}")
        elif not write and result.data != access[2]:
            self.mismatch(self.cycle, f"KERNEL_DATA read 0x{result.data:08x}, model "
                                      f"0x{access[2]:08x}")
        return result

    async def load_kernel(self, bank, coefficients, psi=0.0):
        """Write the 15 coefficients (real units) and psi (turns) of a bank,
        every write accepted."""
        await self.wait_not_busy()
        await self.write(rm.KERNEL_INDEX, bank << volterra.INDEX_BANK_BIT)
        for word in volterra.bank_words(coefficients, psi):
            result = await self.kernel_transfer(True, word)
            assert not result.error, f"KERNEL_DATA write to bank {bank} refused"

    async def read_kernel(self, bank):
        await self.write(rm.KERNEL_INDEX, bank << volterra.INDEX_BANK_BIT)
        return [(await self.kernel_transfer(False)).data for _ in range(volterra.WORDS)]

    async def snapshot(self):
        """Snapshot of the active bank, every index read and compared."""
        await self.write(rm.CMD, rm.CMD_SNAPSHOT)
        for _ in range(50):
            if not await self.read(rm.STATUS) & rm.STATUS_SNAP_BUSY:
                break
        words = []
        for index in range(volterra.SNAP_WORDS):
            await self.write(rm.SNAP_INDEX, index)
            words.append(await self.read(rm.SNAP_DATA))
        return words


def link_codes(rng, symbols, **options):
    options.setdefault("cspr_db", CSPR_DB)
    return top.link_codes(rng, symbols, **options)


async def volterra_env(dut, name, symbols, tready=1.0, settings=None, **options):
    env = VolterraEnv(dut, name, tready=tready)
    await env.start()
    await env.reset()
    env.link = link_codes(env.rng, symbols, **options)
    env.word = stimulus.offset_word(env.link.offset_hz, negate=False)
    first = top.base_settings(env.word)
    first[rm.LMS_CTRL] = QUIET_LMS
    first.update(settings or {})

    # Traffic starts once the first settings are in use, so that the LMS
    # makes no update at its reset settings.
    await env.apply(first)
    await env.wait_not_busy()
    env.background = env.stream_source(env.link.codes)
    return env


def spike_taps(position=eq.CENTRE, value=None):
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[position] = firmware.preload_gain(CSPR_DB) if value is None else value
    return taps


def random_kernel(rng, scale=0.5):
    """A kernel with every term set, which moves the soft symbols by about
    25 LSB rms on the test links."""
    values = rng.uniform(-1, 1, volterra.TERM_COUNT) + 1j * rng.uniform(-1, 1, volterra.TERM_COUNT)
    return np.round(scale * values * volterra.APB_SCALE) / volterra.APB_SCALE


async def swap_in(env, taps, kernel, psi=0.0, p=0, settings=None):
    """Load the inactive bank with taps, p, kernel and ψ and swap it in."""
    bank = 1 - env.equalizer.active_bank()
    await env.load_bank(bank, taps, p=p)
    await env.load_kernel(bank, kernel, psi)
    await env.apply({**(settings or {}), rm.FFE_CTRL: bank})
    await env.wait_not_busy()
    return bank


def bank_image(env, bank=None):
    """The model's kernel words of a bank, the active one by default."""
    if bank is None:
        bank = env.equalizer.active_bank()
    return env.kernel.bank.words(bank)


def tap_image(env):
    view = env.equalizer.bank.view()
    return np.concatenate([view.acc_i, view.acc_q])


async def finish(env, minimum=50, irq=False):
    env.background = env.idle_source()
    await env.drain()
    counts = await env.check_counters()
    if irq:
        counts["irq"] = await env.read(rm.IRQ_STATUS)
    statistics = {key: value for key, value in env.kernel.statistics.items() if value}
    env.log(f"kernel model {statistics}")
    env.finish(minimum=minimum)
    return counts


# REGISTERS
@cocotb.test()
async def test_registers(dut):
    """The kernel registers without traffic: reset values, writable bits,
    the STEP clamp, KERNEL_INDEX increment and wrap, KERNEL_DATA with byte
    strobes on the inactive bank, refusals on the active bank and while
    APPLY_BUSY is set, SNAP_INDEX and IRQ_ENABLE widths and the unmapped
    neighbours. Every read and PSLVERR against the register model."""
    env = VolterraEnv(dut, "kernel registers")
    await env.start()
    await env.reset()
    build = await env.read(rm.BUILD)
    assert build & rm.BUILD_VOLTERRA, f"BUILD.VOLTERRA not set: 0x{build:08x}"
    assert await env.read(rm.KERNEL_CTRL) == volterra.control_word(), "KERNEL_CTRL reset value"
    for address in (rm.KERNEL_INDEX, rm.STATUS, rm.SNAP_INDEX, rm.IRQ_ENABLE, rm.IRQ_STATUS):
        await env.read(address)

    # KERNEL_CTRL bits and STEP clamp
    for value, strobe, want in ((0xFFFFFFFF, 0xF, 0x10110), (0, 0xF, 0x00006),
                                (0x3, 0x1, 0x00006), (0x1F, 0x1, 0x00010),
                                (0x1010C, 0xF, 0x1010C), (0, 0x4, 0x0010C),
                                (0x0007, 0x2, 0x0000C), (0x0B, 0x1, 0x0000B)):
        await env.write(rm.KERNEL_CTRL, value, strobe)
        seen = await env.read(rm.KERNEL_CTRL)
        assert seen == want, (f"KERNEL_CTRL 0x{value:x} with strobe 0x{strobe:x} read "
                              f"0x{seen:05x}, expected 0x{want:05x}")
    await env.write(rm.KERNEL_CTRL, volterra.control_word())

    # KERNEL_INDEX bits, increment and wrap with BANK kept
    await env.write(rm.KERNEL_INDEX, 0xFFFFFFFF)
    assert await env.read(rm.KERNEL_INDEX) == 0x10F, "KERNEL_INDEX writable bits"
    await env.write(rm.KERNEL_INDEX, 1 << 8 | 14)
    for _ in range(3):
        assert (await env.kernel_transfer(False)).data == 0, "a reset kernel entry reads nonzero"
    assert await env.read(rm.KERNEL_INDEX) == 1 << 8 | 1, "KERNEL_INDEX did not wrap from 15 to 0"

    # writes with byte strobes to the inactive bank, read back
    words = [int(word) for word in env.rng.integers(0, 1 << 32, volterra.WORDS, dtype=np.uint64)]
    await env.write(rm.KERNEL_INDEX, 1 << 8)
    expected = []
    for index, word in enumerate(words):
        strobe = (0xF, 0x3, 0xC, 0x5, 0xA, 0x1, 0x8)[index % 7]
        result = await env.apb.transfer(True, rm.KERNEL_DATA, word, strobe)
        assert not result.error, f"KERNEL_DATA write {index} to the inactive bank refused"
        expected.append(rm.merge_bytes(0, word, strobe))
    seen = await env.read_kernel(1)
    assert seen == expected, (f"bank 1 read back {[hex(value) for value in seen]}, written "
                              f"{[hex(value) for value in expected]}")
    assert await env.read_kernel(0) == [0] * volterra.WORDS, "bank 0 changed"

    # refused on the active bank and while APPLY_BUSY, reads accepted
    await env.write(rm.KERNEL_INDEX, 5)
    result = await env.kernel_transfer(True, 0x12345678)
    assert result.error, "KERNEL_DATA write to the active bank accepted"
    assert await env.read(rm.KERNEL_INDEX) == 5, "a refused write moved KERNEL_INDEX"
    await env.write(rm.KERNEL_INDEX, 1 << 8 | 6)
    await env.write(rm.CMD, rm.CMD_APPLY)
    result = await env.kernel_transfer(True, 0x0BADCAFE)
    assert result.error, "KERNEL_DATA write while APPLY_BUSY accepted"
    result = await env.kernel_transfer(False)
    assert not result.error, "KERNEL_DATA read while APPLY_BUSY refused"
    assert await env.read(rm.KERNEL_INDEX) == 1 << 8 | 7, \
        "KERNEL_INDEX after a refused write and a read"
    await env.wait_not_busy()

    # swap: bank 1 becomes active and refuses, bank 0 accepts
    await env.apply({rm.FFE_CTRL: 1})
    await env.wait_not_busy()
    await env.write(rm.KERNEL_INDEX, 1 << 8)
    assert (await env.kernel_transfer(True, 1)).error, "write to the new active bank accepted"
    await env.write(rm.KERNEL_INDEX, 0)
    assert not (await env.kernel_transfer(True, 0x00400040)).error, "write to bank 0 refused"

    # snapshot index and data, interrupt enable, unmapped neighbours
    await env.write(rm.SNAP_INDEX, 0xFF)
    assert await env.read(rm.SNAP_INDEX) == 0x3F, "SNAP_INDEX writable bits"
    await env.snapshot()
    await env.write(rm.IRQ_ENABLE, 0xFFFFFFFF)
    assert await env.read(rm.IRQ_ENABLE) == 0x17F, "IRQ_ENABLE bits of a VOLTERRA build"
    await env.write(rm.IRQ_ENABLE, 0)
    for address in (0x174, 0x178, 0x248, 0x24C):
        result = await env.apb.transfer(False, address)
        assert result.error and result.data == 0, f"0x{address:03x} is mapped"
    env.finish(minimum=0)


# PRELOAD, SWAP AND ENABLE
@cocotb.test()
async def test_preload_and_swap(dut):
    """A preloaded kernel swapped in with its taps, p and ψ under random
    TREADY, a second kernel swapped in with ENABLE clear in the same apply,
    ENABLE set again alone, a swap back, and a refused write to the active
    bank in traffic; every beat against the model."""
    env = await volterra_env(dut, "preload and swap", 1400 * SYMBOLS, tready=0.8)
    await env.cycles(40)
    first, second = random_kernel(env.rng), random_kernel(env.rng)
    psi_first, psi_second = env.rng.random(), env.rng.random()
    bank = await swap_in(env, spike_taps(), first, psi_first, p=0)
    assert await env.read_kernel(bank) == volterra.bank_words(first, psi_first), "read back"
    await env.cycles(150)
    on = env.kernel.statistics["blocks_on"]
    assert on > 100, f"only {on} blocks with the kernel on"

    await env.write(rm.KERNEL_INDEX, bank << 8 | 3)
    result = await env.kernel_transfer(True, 0x1234)
    assert result.error, "write to the active bank accepted in traffic"

    disc = env.tuser["disc"]
    await swap_in(env, spike_taps(), second, psi_second, p=1,
                  settings={rm.KERNEL_CTRL: volterra.control_word(enable=0)})
    await env.cycles(150)
    off = env.kernel.statistics["blocks_off"]
    await env.apply({rm.KERNEL_CTRL: volterra.control_word()})
    await env.cycles(150)
    await env.apply({rm.FFE_CTRL: bank})
    await env.cycles(120)
    assert env.tuser["disc"] >= disc + 2, "no discontinuity bit after the swaps"
    assert off > 100, f"only {off} blocks with the kernel off"
    moved = env.kernel.statistics["symbols_moved"]
    assert moved > SYMBOLS * on // 2, \
        f"the kernel moved only {moved} soft symbols by an LSB or more"
    await finish(env)


# ADAPTATION
async def settled_phase(env, settings, cycles=220):
    """Apply settings, let the tag and the updates in flight pass, and return
    the kernel and taps of the model at the start and end of a run."""
    await env.apply(settings)
    await env.wait_not_busy()
    await env.cycles(2 * env.kernel.d_lms + 10)
    start = (bank_image(env), tap_image(env), dict(env.kernel.statistics))
    await env.cycles(cycles)
    end = (bank_image(env), tap_image(env), dict(env.kernel.statistics))
    await env.read_kernel(env.equalizer.active_bank())
    return start, end


@cocotb.test()
async def test_adaptation(dut):
    """Kernel adaptation in forced decision-directed mode from a zero kernel,
    its hold in radius-directed mode, the kernel's own freeze, the LMS
    freeze of both, ENABLE clear and set again; the kernel read back after
    each phase and every beat against the model."""
    env = await volterra_env(dut, "adaptation", 2600 * SYMBOLS)
    await env.cycles(40)
    await swap_in(env, spike_taps(), np.zeros(volterra.TERM_COUNT))
    dd = top.lms_ctrl(step_k=10, force=eq.FORCE_DD)
    phases = (
        ("DD", {rm.LMS_CTRL: dd, rm.KERNEL_CTRL: volterra.control_word(step=8)}, True, True),
        ("RD", {rm.LMS_CTRL: top.lms_ctrl(step_k=10, force=eq.FORCE_RD)}, False, True),
        ("kernel freeze", {rm.LMS_CTRL: dd,
                           rm.KERNEL_CTRL: volterra.control_word(step=8, freeze=1)}, False, True),
        ("LMS freeze", {rm.LMS_CTRL: dd | 1 << 8,
                        rm.KERNEL_CTRL: volterra.control_word(step=8)}, False, False),
        ("ENABLE clear", {rm.LMS_CTRL: dd,
                          rm.KERNEL_CTRL: volterra.control_word(step=8, enable=0)}, False, True),
        ("ENABLE set", {rm.KERNEL_CTRL: volterra.control_word(step=9)}, True, True),
    )
    wrong = []
    for name, settings, kernel_moves, taps_move in phases:
        (kernel_start, taps_start, counts_start), (kernel_end, taps_end, counts_end) = \
            await settled_phase(env, settings)
        kernel_moved = kernel_start != kernel_end
        taps_moved = not np.array_equal(taps_start, taps_end)
        counts = {key: counts_end[key] - counts_start[key] for key in counts_end
                  if counts_end[key] != counts_start[key]}
        env.log(f"{name}: kernel moved {kernel_moved}, taps moved {taps_moved}, "
                f"kernel model {counts}")
        if (kernel_moved, taps_moved) != (kernel_moves, taps_move):
            wrong.append(f"{name}: kernel moved {kernel_moved}, taps moved {taps_moved}")
    await finish(env, minimum=100)
    assert not wrong, "model against the adaptation rules: " + "; ".join(wrong)
    latency = sorted(set(env.latencies))
    specified = out_model.top_latency(LANES, LOW_CSPR, volterra=True)
    assert latency == [specified], f"ADC-to-o_tdata latency {latency}, specified {specified}"


# NCO WORD CHANGE
@cocotb.test()
async def test_nco_word_change(dut):
    """NCO word changes mid-stream with a preloaded kernel on, one of them in
    the apply of a swap, so the rotation switches with the samples that the
    NCO rotated with the new word, also for a centre in the previous block."""
    env = await volterra_env(dut, "NCO word change", 1000 * SYMBOLS, tready=0.9)
    await env.cycles(40)
    await swap_in(env, spike_taps(), random_kernel(env.rng), env.rng.random())
    await env.cycles(40)
    for change in range(8):
        await env.cycles(int(env.rng.integers(5, 40)))
        word = int(env.rng.integers(0, 1 << 32)) if change % 2 else env.word
        settings = {rm.NCO_FREQ: word}
        if change == 4:
            bank = 1 - env.equalizer.active_bank()
            await env.load_kernel(bank, random_kernel(env.rng), env.rng.random())
            settings[rm.FFE_CTRL] = bank
        await env.apply(settings)
    await env.cycles(60)
    await finish(env, minimum=100)


# ADC GAPS
@cocotb.test()
async def test_adc_gaps(dut):
    """Gaps in i_adc_valid with a preloaded kernel adapting, so that blocks
    drop out of the running means and a centre in the previous block meets
    an invalid slot; each gap counts once."""
    env = await volterra_env(dut, "ADC gaps", 1200 * SYMBOLS, tready=0.95)
    await env.cycles(40)
    await kernel_running(env)
    blocks = stimulus.blocks(env.link.codes, LANES)
    gaps = (1, 2, 1, 4, 1, 3, 9, 1)
    for gap in gaps:
        env.queue.extend([{"valid": 0, "data": blocks[3]}] * gap)
        await env.cycles(gap + int(env.rng.integers(2, 30)))
    await env.cycles(60)
    counts = await finish(env, minimum=100)
    assert counts["lost"] == len(gaps) + 1, f"LOST_VALID_COUNT {counts['lost']}"


# GUARD SHIFT
@cocotb.test()
async def test_guard_shift(dut):
    """Guard shifts in both directions at both window phases with a kernel
    and ψ preloaded and the LMS frozen: the snapshot after each shift holds
    the kernel moved with zero fill and ψ stepped by s·F, and the LLR stream,
    TUSER slip bits, SLIP_COUNT and IRQ_STATUS.SLIP follow the model."""
    env = await volterra_env(dut, "guard shift", 1500 * SYMBOLS, tready=0.9)
    await env.cycles(40)
    await env.apply({rm.LMS_CTRL: top.lms_ctrl(freeze=1, guard=1),
                     rm.GUARD_CTRL: env.kernel.d_lms << 16 | 64})
    statistics = env.equalizer.statistics
    wrong = []
    for position, p in ((eq.CENTRE + 2, 0), (eq.CENTRE + 2, 1), (eq.CENTRE - 2, 0),
                        (eq.CENTRE - 2, 1)):
        kernel = random_kernel(env.rng)
        psi = env.rng.random()
        shifts = statistics["shifts"]
        await swap_in(env, spike_taps(position), kernel, psi, p=p)
        await env.cycles(70)
        assert statistics["shifts"] == shifts + 1, f"not one guard shift from a spike at {position}"
        s = 1 if position > eq.CENTRE else -1
        words = volterra.bank_words(kernel, psi)
        want = [int(word) for word in volterra.shift_terms(np.array(words[:-1], dtype=np.int64), s)]
        want.append((words[-1] + s * env.word) & volterra.PHASE_MASK)
        seen = (await env.snapshot())[volterra.SNAP_FIRST:]
        env.log(f"spike at {position}, p = {p}: s = {s:+d}, ψ 0x{words[-1]:08x} to "
                f"0x{seen[-1]:08x}, F 0x{env.word:08x}")
        if seen != want:
            wrong.append((position, p, [hex(word) for word in seen], [hex(word) for word in want]))
    await env.cycles(20)
    counts = await finish(env, minimum=100, irq=True)
    irq = counts["irq"]
    dut._log.info(f"slips {counts['slip']}, TUSER slip bits {env.tuser['slip']}, "
                  f"IRQ_STATUS 0x{irq:03x}")
    assert not wrong, f"snapshot after a shift (position, p, seen, spec rule): {wrong}"
    assert counts["slip"] == 2, "not two slips in the four cases"
    assert env.tuser["slip"] == counts["slip"], "TUSER slip bits differ from SLIP_COUNT"
    assert irq >> rm.IRQ_SLIP & 1, "IRQ_STATUS.SLIP not set"


@cocotb.test()
async def test_shift_and_swap_while_adapting(dut):
    """Guard shifts and bank swaps with the taps and the kernel adapting in
    forced decision-directed mode, so that kernel gradients in flight are
    discarded at every shift and swap; every beat against the model."""
    env = await volterra_env(dut, "shift and swap while adapting", 1600 * SYMBOLS, tready=0.9)
    await env.cycles(40)
    settings = {rm.LMS_CTRL: top.lms_ctrl(step_k=10, force=eq.FORCE_DD, guard=1),
                rm.GUARD_CTRL: env.kernel.d_lms << 16 | 64,
                rm.KERNEL_CTRL: volterra.control_word(step=7)}
    statistics = env.equalizer.statistics
    for position, p in ((eq.CENTRE + 2, 1), (eq.CENTRE - 2, 0), (eq.CENTRE + 2, 0),
                        (eq.CENTRE - 2, 1), (eq.CENTRE, 0)):
        await swap_in(env, spike_taps(position), random_kernel(env.rng, 0.25), env.rng.random(),
                      p=p, settings=settings)
        await env.cycles(int(env.rng.integers(90, 140)))
    await env.cycles(60)
    counts = await finish(env, minimum=100)
    kernel = env.kernel.statistics
    env.log(f"shifts {statistics['shifts']}, swaps {statistics['swaps']}, slips {counts['slip']}, "
            f"linear updates suppressed {statistics['suppressed']}, kernel updates "
            f"{kernel['updates']}")
    assert statistics["shifts"] >= 4 and kernel["updates"] > 100, \
        "too few shifts or kernel updates"


# SATURATION
@cocotb.test()
async def test_saturation(dut):
    """A kernel coefficient preloaded at each rail with zero taps and the
    field at a quarter of its amplitude, so that the decision-directed error
    pushes it outward: the coefficient saturates without wrapping,
    STATUS.KERNEL_SAT stays set and IRQ_STATUS.KERNEL_SAT clears by W1C."""
    env = await volterra_env(dut, "saturation", 1400 * SYMBOLS,
                             settings={rm.AGC_GAIN_SET: 0x40})
    await env.write(rm.IRQ_ENABLE, IRQ_KERNEL)
    await env.cycles(40)
    rails = []
    rails_seen = 0
    limit = 1 << (volterra.COEF_ACC_W - 1)
    for index, value, rail_value in ((2, 32767 / 1024, limit - 1), (7, -32768 / 1024, -limit)):
        kernel = np.zeros(volterra.TERM_COUNT, dtype=complex)
        kernel[index] = value
        before = env.kernel.statistics["saturations"]
        bank = await swap_in(env, np.zeros(eq.TAPS), kernel,
                             settings={rm.LMS_CTRL: top.lms_ctrl(step_k=16, force=eq.FORCE_DD),
                                       rm.KERNEL_CTRL: volterra.control_word(step=6)})
        await env.cycles(150)
        await env.apply({rm.LMS_CTRL: top.lms_ctrl(freeze=1, force=eq.FORCE_DD)})
        await env.wait_not_busy()
        await env.cycles(2 * env.kernel.d_lms)
        words = await env.read_kernel(bank)
        saturated = env.kernel.statistics["saturations"] - before
        at_rail = [entry for entry in env.kernel.rails[rails_seen:] if entry[1] == index]
        rails_seen = len(env.kernel.rails)
        rails.append((index, hex(words[index] & 0xFFFF), saturated, len(at_rail)))
        env.log(f"coefficient {index} preloaded at {value:+.3f}: {saturated} saturating updates, "
                f"{len(at_rail)} of them left it at the rail, I word at the end "
                f"0x{words[index] & 0xFFFF:04x}")
        irq_line = env.sample(dut.o_irq)
        status = await env.read(rm.STATUS)
        irq = await env.read(rm.IRQ_STATUS)
        await env.write(rm.IRQ_STATUS, 1 << rm.IRQ_KERNEL_SAT, strobe=0x2)
        cleared = await env.read(rm.IRQ_STATUS)
        status_after = await env.read(rm.STATUS)
        assert saturated, f"coefficient {index} never saturated in the model"
        assert at_rail and all(entry[2] == rail_value for entry in at_rail), \
            f"coefficient {index} not held at the rail by its saturating updates: {at_rail[:4]}"
        assert irq_line == 1, "o_irq not raised by the kernel saturation"
        assert status & rm.STATUS_KERNEL_SAT and status_after & rm.STATUS_KERNEL_SAT, \
            "STATUS.KERNEL_SAT not set or not sticky"
        assert irq >> rm.IRQ_KERNEL_SAT & 1 and not cleared >> rm.IRQ_KERNEL_SAT & 1, \
            f"IRQ_STATUS.KERNEL_SAT 0x{irq:03x}, after W1C 0x{cleared:03x}"
    await finish(env, minimum=100)
    env.log(f"rails reached (index, I word, saturating updates): {rails}")


# RESETS
async def kernel_running(env):
    """A preloaded kernel adapting in decision-directed mode."""
    await swap_in(env, spike_taps(), random_kernel(env.rng, 0.25), env.rng.random(),
                  settings={rm.LMS_CTRL: top.lms_ctrl(step_k=10, force=eq.FORCE_DD),
                            rm.KERNEL_CTRL: volterra.control_word(step=7)})


@cocotb.test()
async def test_hard_reset_under_traffic(dut):
    """i_rst_n alone in mid-traffic with the kernel adapting and gradients in
    flight, an APB write in the first cycle after each pulse, and both kernel
    banks, KERNEL_CTRL and STATUS.KERNEL_SAT back at their reset values."""
    env = await volterra_env(dut, "i_rst_n under traffic", 1500 * SYMBOLS, tready=0.9)
    for length, setup_in_reset in ((1, False), (3, True), (2, False)):
        await kernel_running(env)
        await env.cycles(int(env.rng.integers(60, 120)))
        result, waits = await top.pulse_rst_n(env, length, setup_in_reset)
        assert not result.error and result.wait_states == waits, (
            f"APB write after i_rst_n: error {result.error}, {result.wait_states} wait "
            f"states, {waits} expected")
        for bank in (0, 1):
            assert await env.read_kernel(bank) == [0] * volterra.WORDS, f"bank {bank} not cleared"
        assert await env.read(rm.KERNEL_CTRL) == volterra.control_word(), "KERNEL_CTRL not reset"
        assert not await env.read(rm.STATUS) & rm.STATUS_KERNEL_SAT, "STATUS.KERNEL_SAT set"
        settings = top.base_settings(env.word)
        settings[rm.LMS_CTRL] = QUIET_LMS
        await env.apply(settings)
    await env.cycles(120)
    await finish(env, minimum=100)


@cocotb.test()
async def test_soft_reset_under_traffic(dut):
    """CTRL.SOFT_RST alone in mid-traffic with the kernel adapting, an apply
    of KERNEL_CTRL and NCO_FREQ during one, an APB write set up in the first
    cycle after each; the kernel and ψ are kept, the means restart, and the
    kernel adapts again once the hold after the soft reset has passed."""
    env = await volterra_env(dut, "soft reset under traffic", 2200 * SYMBOLS, tready=0.6)
    await kernel_running(env)
    await env.cycles(120)
    for hold in (0, 4, 40):
        await env.write(rm.CTRL, 1)
        image = bank_image(env)
        if hold == 40:
            await env.apply({rm.KERNEL_CTRL: volterra.control_word(step=6),
                             rm.NCO_FREQ: env.word ^ 0x1000})
        await env.cycles(hold)
        await env.write(rm.CTRL, 0)
        result = await env.write(rm.LMS_MSE_ENTER, 0x0800)
        assert result.wait_states == 0, "a soft reset must not stall the APB port"
        status = await env.read(rm.STATUS)
        assert not status & rm.STATUS_SOFT_RST, "STATUS.SOFT_RST still set"
        await env.cycles(int(env.rng.integers(60, 120)))
        assert bank_image(env) == image, "the model's kernel changed in a soft reset or its hold"
        await env.read_kernel(env.equalizer.active_bank())
    updates = env.kernel.statistics["updates"]
    await env.cycles(eq.RESET_HOLD + 150)
    resumed = env.kernel.statistics["updates"] - updates
    await finish(env, minimum=100)
    assert resumed > 50, f"only {resumed} kernel updates after the hold"
