import os

import cocotb
import numpy as np

# The 2-sps suite passes no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_lowcspr as top  # noqa: E402
import test_release as release  # noqa: E402
import test_targets as port_bench  # noqa: E402
from model import cdc as cdc_model  # noqa: E402
from model import cdc_response  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import out as out_model  # noqa: E402
from model import recon, stimulus, targets  # noqa: E402
from model import regs as rm  # noqa: E402
from model.fixed import unpack_lanes  # noqa: E402

LANES = top.LANES
LOW_CSPR = top.LOW_CSPR
CDC = int(os.environ.get("BQK_CDC", "0"))
SEED = top.SEED
SHORT = LANES > 28
CDC_N = cdc_model.cdc_n(LANES)
CDC_DELAY = cdc_model.cdc_delay(LANES)
CDC_LATENCY = cdc_model.latency(LANES)
HISTORY = cdc_model.history_blocks(LANES)
REACH_KM = stimulus.LONG_REACH_KM
IRQ_CDC = 1 << rm.IRQ_CDC_SAT
UNIT_PATH = ("gen_cdc", "u_cdc")  # the compensator inside bqk_top
UNIT_WORD = cdc_model.coefficient_word(cdc_model.COEF_ONE, 0)
FLOAT_TOLERANCE = 1.0  # LSB, float overlap-save against the bit-exact output
LONG_HOLDOFF = 160  # guard hold-off that outlasts the apply in flight
# The compensator tests hold the LMS frozen in radius-directed mode unless
# they are about the LMS, so the beats do not depend on its mode decisions.
QUIET_LMS = top.lms_ctrl(freeze=1, force=eq.FORCE_RD)

# The 140-lane target runs the 10,000-cycle measurement alone, because the
# bit-exact model of the other tests is too slow at that width. The 14-lane
# suites run every test, the same measurement included.
CI_ONLY = SHORT


# WHOLE-BLOCK MODEL WITH THE COMPENSATOR
class CdcRecon(recon.Recon):
    """The reconstruction chain followed by the compensator, which takes the
    front port (NCO or decimator) and the register model's coefficient
    writes and pending CDC_CTRL.BANK_SEL."""

    def __init__(self, lanes, low_cspr, regs):
        super().__init__(lanes, low_cspr=bool(low_cspr))
        self.front_name = "decim" if low_cspr else "nco"
        self.cdc = cdc_model.Cdc(lanes, CDC_LATENCY)
        self.regs = regs
        self.outputs["cdc"] = recon.Port()

    @property
    def latencies(self):
        latency = dict(super().latencies)
        latency["cdc"] = self.cdc.latency
        return latency

    def step(self, cycle):
        front = self.outputs[self.front_name]
        write = None
        if self.regs.cdc_wr is not None:
            bank, index, word = self.regs.cdc_wr
            write = (bank, index, *cdc_model.word_coefficient(word))
        bank_sel = self.regs.pending.get(rm.CDC_CTRL, 0) & 1
        port = self.cdc.step(front, cycle.rst_n, cycle.soft_rst, bank_sel, write)
        new = super().step(cycle)
        new["cdc"] = port
        return new


class CdcTopModel(top.TopModel):
    def __init__(self, lanes, low_cspr):
        super().__init__(lanes, low_cspr)
        self.regs = rm.RegsModel(lanes, low_cspr, eq.D_LMS, cdc=1, cdc_n=CDC_N)
        self.recon = CdcRecon(lanes, low_cspr, self.regs)
        self.front = "cdc"
        self.front_latency = sum(self.recon.latencies.values())

    def regs_inputs(self, port):
        inputs = super().regs_inputs(port)
        unit = self.recon.cdc
        out = self.recon.outputs["cdc"]
        inputs.cdc_bank = unit.active
        inputs.cdc_sat = out.extra.get("sat", 0) if out.valid else 0
        index = self.regs.plain[rm.CDC_INDEX]
        inputs.cdc_rdata = cdc_model.coefficient_word(
            *unit.coefficient(index >> 8 & 1, index & (CDC_N - 1)))
        return inputs


# TESTBENCH
class CdcEnv(top.TopEnv):
    """Top-level bench of a CDC build. Besides the checks of the shared
    bench it compares the compensator's output ports inside the top with the
    model in every cycle, and records the model's compensator input and
    output with the resets and the tags, so that the model can be checked
    against float overlap-save of its own input stream."""

    def __init__(self, dut, name, tready=1.0):
        assert CDC == 1, f"the compensator tests need a CDC = 1 build, the suite passes CDC = {CDC}"
        super().__init__(dut, name, tready=tready)
        self.model = CdcTopModel(LANES, LOW_CSPR)
        self.record = {}  # cycle -> (rst_n, soft, front port, cdc port, pending BANK_SEL)
        self.loads = []  # (cycle, bank, coefficients)
        self.unit = dut
        for name in UNIT_PATH:
            self.unit = getattr(self.unit, name)
        self.unit_blocks = 0
        self.watchers.append(self.watch)

    def watch(self, cycle, entry):
        model = self.model
        outputs = model.recon.outputs
        self.record[cycle] = (entry.get("rst_n", 1), model.regs.soft_rst,
                              outputs[model.recon.front_name], outputs["cdc"],
                              model.regs.pending.get(rm.CDC_CTRL, 0) & 1,
                              model.recon.cdc.active)

    def compare(self, c, regs_out, stream):
        super().compare(c, regs_out, stream)
        record = self.record.get(c)
        if record is None:
            return
        want = record[3]
        unit = self.unit
        seen = {name: self.sample(getattr(unit, name))
                for name in ("o_valid", "o_apply", "o_active_bank")}
        expected = {"o_valid": want.valid, "o_apply": want.apply, "o_active_bank": record[5]}
        wrong = [f"{name} {seen[name]} expected {expected[name]}" for name in seen
                 if seen[name] != expected[name]]
        if want.valid and not wrong:
            self.unit_blocks += 1
            out_i = self.sample(unit.o_i)
            out_q = self.sample(unit.o_q)
            sat = self.sample(unit.o_sat)
            if out_i is None or out_q is None:
                wrong.append("o_i or o_q has unknown bits")
            else:
                out_i = unpack_lanes(out_i, LANES, cdc_model.FIELD_W, signed=True)
                out_q = unpack_lanes(out_q, LANES, cdc_model.FIELD_W, signed=True)
                lanes = np.flatnonzero((out_i != want.data[0]) | (out_q != want.data[1]))
                if lanes.size:
                    lane = int(lanes[0])
                    wrong.append(f"{lanes.size} lanes differ, lane {lane} seen "
                                 f"{out_i[lane]}{out_q[lane]:+d}j expected "
                                 f"{want.data[0][lane]}{want.data[1][lane]:+d}j")
            if sat != want.extra.get("sat", 0):
                wrong.append(f"o_sat {sat} expected {want.extra.get('sat', 0)}")
        if wrong:
            self.mismatch(c, "compensator output: " + ", ".join(wrong))

    # COEFFICIENT ACCESS
    async def load_cdc_bank(self, bank, coef_i, coef_q):
        await self.wait_not_busy()
        await self.write(rm.CDC_INDEX, bank << 8)
        for word in cdc_response.words(coef_i, coef_q):
            result = await self.apb.transfer(True, rm.CDC_DATA, word)
            assert not result.error, f"CDC_DATA write to bank {bank} refused"
        self.loads.append((self.cycle, bank, (np.array(coef_i), np.array(coef_q))))

    async def transfer(self, write, address, data=0, strobe=0xF):
        """One APB transfer; a read's data is compared with the model."""
        result = await self.apb.transfer(write, address, data, strobe)
        access = self.access_at(self.edge_cycle_now())
        if access is None:
            self.mismatch(self.cycle, f"access to 0x{address:03x} not seen by the model")
        elif not write and result.data != access[2]:
            self.mismatch(self.cycle, f"read of 0x{address:03x}: 0x{result.data:08x}, "
                                      f"model 0x{access[2]:08x}")
        return result

    async def read_cdc_bank(self, bank):
        await self.write(rm.CDC_INDEX, bank << 8)
        words = [await self.read(rm.CDC_DATA) for _ in range(CDC_N)]
        return words

    # COMPENSATOR AGAINST FLOAT OVERLAP-SAVE
    def check_compensator(self, first=None, compare_loaded=True):
        """Every cycle recorded from ``first`` on: the valid rule, the bank of
        every block from the tags, and the output against float overlap-save
        of the recorded input stream with that bank (exact for a unit bank).
        Returns counts by bank contents."""
        cycles = sorted(self.record)
        first = cycles[0] if first is None else first
        banks = {0: None, 1: None}  # None is the reset bank
        in_use = 0
        bank_at = {}
        loads = sorted(self.loads, key=lambda load: load[0])
        for cycle in cycles:
            rst_n, _, front, _, pending, _ = self.record[cycle]
            while loads and loads[0][0] < cycle:
                _, bank, coefficients = loads.pop(0)
                banks[bank] = coefficients
            if not rst_n:
                banks = {0: None, 1: None}
                in_use = 0
            elif front.apply:
                in_use = pending
            bank_at[cycle] = (in_use, banks[in_use])

        counts = {"unit": 0, "loaded": 0, "invalid": 0}
        wrong = []
        for cycle in cycles:
            if cycle < first + HISTORY or cycle - CDC_LATENCY - HISTORY not in self.record:
                continue
            start = cycle - CDC_LATENCY
            span = range(start - HISTORY, start + 1)
            inside = range(start - HISTORY, cycle)
            good = all(self.record[c][0] and not self.record[c][1] for c in inside) and \
                all(self.record[c][2].valid for c in span)
            out = self.record[cycle][3]
            if bool(out.valid) != good:
                wrong.append((cycle, f"o_valid {out.valid}, window rule {int(good)}"))
                continue
            if not good:
                counts["invalid"] += 1
                continue
            parts_i = np.concatenate([np.asarray(self.record[c][2].data[0]) for c in span])
            parts_q = np.concatenate([np.asarray(self.record[c][2].data[1]) for c in span])
            window = (parts_i + 1j * parts_q)[-CDC_N:]
            seen = np.asarray(out.data[0]) + 1j * np.asarray(out.data[1])
            _, coefficients = bank_at[start]
            keep = slice(CDC_N - LANES - CDC_DELAY, CDC_N - CDC_DELAY)
            if coefficients is None:
                counts["unit"] += 1
                if not np.array_equal(seen, window[keep]):
                    wrong.append((cycle, "unit bank output is not the input delayed by CDC_DELAY"))
                continue
            counts["loaded"] += 1
            if not compare_loaded:
                continue
            bins = (coefficients[0] + 1j * coefficients[1]) / cdc_model.COEF_ONE
            ideal = np.fft.ifft(np.fft.fft(window) * bins)[keep]
            error = max(float(np.max(np.abs((seen - ideal).real))),
                        float(np.max(np.abs((seen - ideal).imag))))
            if error >= FLOAT_TOLERANCE:
                wrong.append((cycle, f"output {error:.2f} LSB from float overlap-save"))
        self.dut._log.info(f"{self.name}: compensator blocks {counts}, {len(wrong)} wrong"
                           + (f", first {wrong[:3]}" if wrong else ""))
        assert not wrong, f"compensator model: {len(wrong)} blocks wrong, first {wrong[:3]}"
        return counts

    def latency_check(self):
        seen = sorted(set(self.latencies))
        expected = out_model.top_latency(LANES, LOW_CSPR) + CDC_LATENCY
        self.dut._log.info(f"{self.name}: ADC-to-o_tdata latencies {seen}, specified {expected}")
        assert seen == [expected], f"ADC-to-o_tdata latency {seen}, specified {expected}"


def link_codes(rng, symbols, **options):
    options.setdefault("length_km", REACH_KM)
    return top.link_codes(rng, symbols, **options)


async def cdc_env(dut, name, symbols, tready=1.0, settings=None, valid_probability=1.0,
                  **options):
    env = CdcEnv(dut, name, tready=tready)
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
    env.background = env.stream_source(env.link.codes, valid_probability)
    return env


def reach_bank(gain=1.0, length_km=REACH_KM):
    return cdc_response.bank(LANES, length_km, gain=gain)


def spike_taps(position=eq.CENTRE, value=10.0):
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[position] = value
    return taps


async def finish(env, minimum=50, **check):
    """Drain, then the compensator's output against the model, the model
    against float overlap-save, the counters and every beat."""
    env.background = env.idle_source()
    await env.drain()
    wrong = [(cycle, text) for cycle, text in env.mismatches if text.startswith("compensator")]
    env.dut._log.info(f"{env.name}: {env.unit_blocks} compensator output blocks compared, "
                      f"{len(wrong)} cycles differ" + (f", first {wrong[:2]}" if wrong else ""))
    compensator = env.check_compensator(**check)
    counts = await env.check_counters()
    env.finish(minimum=minimum)
    return counts, compensator


# UNIT BANK AND THE 80 KM LINK
@cocotb.test(skip=CI_ONLY)
async def test_unit_bank_and_link(dut):
    """The reset bank passes the field delayed by exactly CDC_DELAY; then the
    bank for 80 km is loaded, read back and swapped in on the 80 km link. The
    ADC-to-o_tdata latency is the same on both banks."""
    env = await cdc_env(dut, "unit bank and 80 km link", 900 * LANES // 2)
    status = await env.read(rm.STATUS)
    build = await env.read(rm.BUILD)
    assert build & rm.BUILD_CDC, f"BUILD.CDC not set: 0x{build:08x}"
    assert not status & rm.STATUS_CDC_BANK, "STATUS.CDC_BANK set after reset"
    await env.cycles(150)
    units = len(env.latencies)

    coef_i, coef_q = reach_bank()
    await env.load_cdc_bank(1, coef_i, coef_q)
    words = await env.read_cdc_bank(1)
    assert words == cdc_response.words(coef_i, coef_q), "bank 1 read back differs from the load"
    words = await env.read_cdc_bank(0)
    assert words == [UNIT_WORD] * CDC_N, "bank 0 is not the reset bank"
    await env.apply({rm.CDC_CTRL: 1})
    await env.wait_not_busy()
    status = await env.read(rm.STATUS)
    assert status & rm.STATUS_CDC_BANK, "STATUS.CDC_BANK did not follow CDC_CTRL.BANK_SEL"
    await env.cycles(200)
    env.dut._log.info(f"beats on the reset bank {units}, on the 80 km bank "
                      f"{len(env.latencies) - units}, bank mean |H|^2 "
                      f"{cdc_response.mean_power(coef_i, coef_q):.4f}")
    _, compensator = await finish(env)
    assert compensator["unit"] > 100 and compensator["loaded"] > 100, compensator
    env.latency_check()


# BANK SWAPS
@cocotb.test(skip=CI_ONLY)
async def test_bank_swap(dut):
    """Reset bank to the 80 km bank and back in mid-stream with TREADY
    random, then both swaps again in the same APPLY as an FFE bank swap.
    Every block against the bank it entered with, no sample repeated or
    skipped (unit bank blocks exactly CDC_DELAY late on either side)."""
    env = await cdc_env(dut, "bank swap", 1200 * LANES // 2, tready=0.8)
    await env.cycles(60)
    coef_i, coef_q = reach_bank()
    await env.load_cdc_bank(1, coef_i, coef_q)

    # swaps alone
    for bank in (1, 0):
        await env.apply({rm.CDC_CTRL: bank})
        await env.cycles(int(env.rng.integers(60, 90)))

    # swaps with the FFE bank in the same apply
    disc = env.tuser["disc"]
    await env.load_bank(1, spike_taps(value=10.0), p=1)
    await env.apply({rm.CDC_CTRL: 1, rm.FFE_CTRL: 1})
    await env.cycles(80)
    status = await env.read(rm.STATUS)
    assert status & rm.STATUS_CDC_BANK and status & rm.STATUS_ACTIVE_BANK, \
        f"STATUS 0x{status:02x} after a swap of both banks"
    await env.load_bank(0, spike_taps(value=10.0), p=0)
    await env.apply({rm.CDC_CTRL: 0, rm.FFE_CTRL: 0})
    await env.cycles(80)
    assert env.tuser["disc"] >= disc + 2, "no discontinuity bit after the FFE swaps"

    # both banks hold on the same block: the FFE swap and the CDC bank
    # change enter the FFE with the same tagged block
    tags = [c for c, record in sorted(env.record.items()) if record[3].apply]
    swaps = env.model.equalizer.statistics["swaps"]
    env.dut._log.info(f"tags at the FFE input in cycles {tags}, FFE swaps {swaps}")
    assert swaps == 2, f"{swaps} FFE swaps in the model"
    _, compensator = await finish(env)
    assert compensator["unit"] > 50 and compensator["loaded"] > 50, compensator


@cocotb.test(skip=CI_ONLY)
async def test_swap_next_to_slip(dut):
    """A CDC bank swap whose tagged block reaches the FFE one cycle before,
    in the same cycle as and one cycle after a guard shift that slips."""
    env = await cdc_env(dut, "swap next to a slip", 1800 * LANES // 2)
    await release.settle(env)
    await env.apply({rm.GUARD_CTRL: LONG_HOLDOFF << 16 | release.GUARD_THRESH_MIN,
                     rm.LMS_CTRL: top.lms_ctrl(freeze=1, force=eq.FORCE_RD, guard=1)})
    equalizer = env.model.equalizer
    reached = []
    bank = 0
    for offset in (-1, 0, 1):
        bank ^= 1
        await env.load_cdc_bank(bank, *reach_bank(length_km=REACH_KM if bank else 60.0))

        # A bank whose spike is one tap late with p = 0 makes the guard shift
        # once after the hold-off, and that shift slips. The shift lands
        # two cycles after the hold-off runs out.
        ffe_bank = 1 - equalizer.active_bank()
        await env.load_bank(ffe_bank, spike_taps(eq.CENTRE + 1, 10.5), p=0)
        await env.apply({rm.FFE_CTRL: ffe_bank})
        start = env.cycle
        while not (equalizer.active_bank() == ffe_bank and equalizer.hold > 0):
            await env.cycles(1)
            assert env.cycle - start < 200, "the FFE swap loaded no hold-off"
        shift = env.edge_cycle_now() + equalizer.hold + 2
        await env.write(rm.CDC_CTRL, bank)
        await env.wait_not_busy()

        # The CDC_CTRL apply is aimed so that its tag reaches the FFE input
        # ``offset`` cycles before the shift: the tag joins the ADC slot of
        # the cycle after the APPLY access.
        access = shift - offset - env.model.front_latency - 1
        await release.write_at(env, access, rm.CMD, rm.CMD_APPLY)
        await env.cycles(shift - env.cycle + 10)
        tagged = [c for c in range(shift - 8, shift + 8)
                  if c in env.record and env.record[c][3].apply]
        slipped = equalizer.bank_events.get(shift, {}).get("slip", 0)
        reached.append((offset, tagged, shift, slipped))
        env.dut._log.info(f"offset {offset}: shift in cycle {shift}, slip {slipped}, CDC tag at "
                          f"the FFE input in cycles {tagged}")
        await env.cycles(40)
    counts, _ = await finish(env)
    missed = [case for case in reached if case[1] != [case[2] - case[0]] or not case[3]]
    assert not missed, f"cases not reached (offset, tag cycles, shift, slip): {missed}"
    assert counts["slip"] == len(reached), f"SLIP_COUNT {counts['slip']}"


# LMS LOOP GAIN AFTER THE COMPENSATOR
@cocotb.test(skip=CI_ONLY)
async def test_lms_gain_normalized(dut):
    """LMS at k = 6 from a reset FFE bank, once behind the 80 km bank and
    once behind the same bank scaled by 1.6 (mean |H|^2 about 2.56). The
    LMS normalizes by the power of its own input blocks, after the
    compensator, so both runs settle alike and no tap saturates."""
    env = await cdc_env(dut, "LMS gain after the compensator", 2400 * LANES // 2)
    cycles = 1200
    phases = []
    estimate = []  # the LMS's running power of its input blocks, per cycle
    env.watchers.append(lambda cycle, entry: estimate.append((cycle, env.model.equalizer.power)))
    for bank, gain in ((1, 1.0), (0, 1.6)):
        coef_i, coef_q = reach_bank(gain)
        await env.load_cdc_bank(bank, coef_i, coef_q)
        await env.load_bank(bank, spike_taps(value=10.0), p=0)
        start = env.cycle
        await env.apply({rm.CDC_CTRL: bank, rm.FFE_CTRL: bank,
                         rm.LMS_CTRL: top.lms_ctrl(step_k=6)})
        await env.cycles(cycles)
        mse = await env.read(rm.MSE, strict=False)
        irq = await env.read(rm.IRQ_STATUS)
        await env.write(rm.IRQ_STATUS, 0xFF)

        # power at the compensator's input and output over the second half
        late = [env.record[c] for c in range(start + cycles // 2, env.cycle) if c in env.record]
        before = np.mean([np.mean(np.asarray(r[2].data[0]) ** 2 + np.asarray(r[2].data[1]) ** 2)
                          for r in late if r[2].valid])
        after = np.mean([np.mean(np.asarray(r[3].data[0]) ** 2 + np.asarray(r[3].data[1]) ** 2)
                         for r in late if r[3].valid])
        normalization = np.mean([value for cycle, value in estimate
                                 if cycle >= start + cycles // 2])
        phases.append({"gain": gain, "mean_h2": cdc_response.mean_power(coef_i, coef_q),
                       "mse_db": targets.db(max(mse, 1) / 65536), "input": before,
                       "output": after, "lms_power": normalization,
                       "tap_sat": irq >> rm.IRQ_TAP_SAT & 1})
        env.dut._log.info(f"bank gain {gain}: {phases[-1]}")
    statistics = dict(env.model.equalizer.statistics)
    await finish(env)
    first, second = phases
    ratio_in = second["input"] / first["input"]
    ratio_out = second["output"] / first["output"]
    ratio_lms = second["lms_power"] / first["lms_power"]
    dut._log.info(f"power ratio at the compensator input {ratio_in:.3f}, at its output "
                  f"{ratio_out:.3f}, in the LMS normalization {ratio_lms:.3f}, MSE {first['mse_db']:.2f} and {second['mse_db']:.2f} dB, "
                  f"model {statistics}")
    assert abs(ratio_in - 1.0) < 0.1, f"input power ratio {ratio_in:.3f}"
    assert abs(ratio_out / second["mean_h2"] - 1.0) < 0.15, \
        f"output power ratio {ratio_out:.3f} against mean |H|^2 {second['mean_h2']:.3f}"
    assert abs(ratio_lms / ratio_out - 1.0) < 0.15, \
        f"LMS normalization power ratio {ratio_lms:.3f}, compensator output {ratio_out:.3f}"
    assert not first["tap_sat"] and not second["tap_sat"], "a tap saturated"
    assert abs(second["mse_db"] - first["mse_db"]) < 1.0, \
        f"MSE {second['mse_db']:.2f} dB behind the scaled bank, {first['mse_db']:.2f} dB behind " \
        f"the unit-power bank"


# GAPS AND RESETS
@cocotb.test(skip=CI_ONLY)
async def test_gaps(dut):
    """Gaps in i_adc_valid around the compensator's history of HISTORY blocks,
    with the 80 km bank in use; each gap counts once."""
    env = await cdc_env(dut, "gaps", 1000 * LANES // 2, tready=0.95)
    await env.load_cdc_bank(1, *reach_bank())
    await env.apply({rm.CDC_CTRL: 1})
    await env.cycles(60)
    blocks = stimulus.blocks(env.link.codes, LANES)
    gaps = (1, HISTORY - 1, HISTORY, HISTORY + 1, 2, 9, 1)
    for gap in gaps:
        env.queue.extend([{"valid": 0, "data": blocks[5]}] * gap)
        await env.cycles(gap + int(env.rng.integers(2, 3 * HISTORY + 30)))
    await env.cycles(40)
    counts, compensator = await finish(env)
    assert counts["lost"] == len(gaps) + 1, f"LOST_VALID_COUNT {counts['lost']}"
    assert compensator["invalid"] > 0 and compensator["loaded"] > 100, compensator


@cocotb.test(skip=CI_ONLY)
async def test_reset_under_traffic(dut):
    """i_rst_n in mid-traffic with the 80 km bank in use and stale history in
    the window: both banks return to 1 + 0j and bank 0, and a write in the
    first cycle after the pulse completes."""
    env = await cdc_env(dut, "i_rst_n under traffic", 1200 * LANES // 2, tready=0.9)
    for length, setup_in_reset in ((1, False), (3, True), (2, False)):
        await env.load_cdc_bank(1, *reach_bank())
        await env.apply({rm.CDC_CTRL: 1})
        await env.cycles(int(env.rng.integers(50, 90)))
        result, waits = await top.pulse_rst_n(env, length, setup_in_reset)
        assert not result.error and result.wait_states == waits, \
            f"write after i_rst_n: error {result.error}, {result.wait_states} wait states"
        status = await env.read(rm.STATUS)
        assert not status & rm.STATUS_CDC_BANK, "STATUS.CDC_BANK set after i_rst_n"
        await env.write(rm.CDC_INDEX, 1 << 8 | 5)
        word = await env.read(rm.CDC_DATA)
        assert word == UNIT_WORD, f"bank 1 bin 5 reads 0x{word:08x} after i_rst_n"
        await env.apply(top.base_settings(env.word))
        await env.cycles(40)
    await env.cycles(60)
    _, compensator = await finish(env)
    assert compensator["unit"] > 50 and compensator["loaded"] > 20, compensator


@cocotb.test(skip=CI_ONLY)
async def test_soft_reset_under_traffic(dut):
    """CTRL.SOFT_RST in mid-traffic with the 80 km bank in use, an APPLY
    that swaps the compensator bank during one soft reset, and a CDC_DATA
    access set up in the first cycle after each soft reset ends. Banks,
    CDC_CTRL, CDC_INDEX and the bank in use are kept."""
    env = await cdc_env(dut, "soft reset under traffic", 1200 * LANES // 2, tready=0.7)
    loaded = {1: reach_bank(), 0: reach_bank(length_km=60.0)}
    await env.load_cdc_bank(1, *loaded[1])
    await env.apply({rm.CDC_CTRL: 1})
    await env.load_cdc_bank(0, *loaded[0])
    await env.cycles(80)
    bank = 1
    for hold in (0, 5, 40):
        await env.write(rm.CDC_INDEX, (1 - bank) << 8 | 7)
        await env.write(rm.CTRL, 1)
        if hold == 40:
            bank ^= 1
            await env.apply({rm.CDC_CTRL: bank})
        await env.cycles(hold)
        await env.write(rm.CTRL, 0)
        ended = env.edge_cycle_now()
        read = await env.transfer(False, rm.CDC_DATA)
        read_cycle = env.edge_cycle_now()
        # the write puts back the value loaded, so the banks stay as loaded
        same = cdc_response.words(*loaded[1 - bank if hold != 40 else bank])[8]
        written = await env.transfer(True, rm.CDC_DATA, same)
        index = await env.read(rm.CDC_INDEX)
        status = await env.read(rm.STATUS)
        env.dut._log.info(f"hold {hold}: soft reset ends after cycle {ended}, CDC_DATA read in "
                          f"cycle {read_cycle} 0x{read.data:08x}, write error {written.error}, "
                          f"CDC_INDEX 0x{index:03x}, STATUS 0x{status:02x}")
        assert read_cycle == ended + 2, "the read was not set up in the first cycle after"
        assert read.wait_states == 0 and written.wait_states == 0, "an access waited"
        assert not read.error, "CDC_DATA read after the soft reset failed"
        assert bool(status & rm.STATUS_CDC_BANK) == bool(bank), \
            f"STATUS.CDC_BANK {int(bool(status & rm.STATUS_CDC_BANK))}, bank {bank} expected"
        await env.cycles(int(env.rng.integers(60, 100)))
    _, compensator = await finish(env)
    assert compensator["loaded"] > 100 and compensator["invalid"] > 0, compensator


# SATURATION
@cocotb.test(skip=CI_ONLY)
async def test_saturation(dut):
    """A constant field at the rail rotated by an NCO tone on a bin, against
    coefficients near 2 - 2j: H products saturate, IRQ_STATUS.CDC_SAT is
    sticky, o_irq follows IRQ_ENABLE bit 7, and a unit bank never sets it."""
    env = CdcEnv(dut, "coefficient saturation", tready=0.9)
    await env.start()
    await env.reset()
    tone = (4 << 32) // CDC_N  # bin 4, a turn every CDC_N / 4 samples
    await env.apply({rm.AGC_CTRL: 0x92, rm.AGC_GAIN_SET: 0x200, rm.DARK_LEVEL: 0,
                     rm.CARRIER_CTRL: 0x72, rm.CARRIER_SET: 0x200, rm.NCO_FREQ: tone,
                     rm.LMS_CTRL: QUIET_LMS})
    await env.wait_not_busy()
    env.background = env.stream_source(np.full(LANES, 128))
    await env.write(rm.IRQ_ENABLE, IRQ_CDC)
    await env.cycles(80)
    irq = await env.read(rm.IRQ_STATUS)
    assert not irq & IRQ_CDC, "CDC_SAT set with the reset bank"

    large_i = np.full(CDC_N, 2047)
    large_q = np.full(CDC_N, -2048)
    await env.load_cdc_bank(1, large_i, large_q)
    await env.apply({rm.CDC_CTRL: 1})
    await env.wait_not_busy()
    await env.cycles(30)
    irq = await env.read(rm.IRQ_STATUS)
    level = env.sample(dut.o_irq)
    assert irq & IRQ_CDC and level == 1, f"IRQ_STATUS 0x{irq:02x}, o_irq {level}"

    # sticky while saturating, then cleared and set again
    await env.write(rm.IRQ_STATUS, IRQ_CDC)
    await env.cycles(10)
    irq = await env.read(rm.IRQ_STATUS)
    assert irq & IRQ_CDC, "CDC_SAT not set again while products saturate"

    # back to the reset bank: clear stays clear
    await env.apply({rm.CDC_CTRL: 0})
    await env.wait_not_busy()
    await env.cycles(30)
    await env.write(rm.IRQ_STATUS, IRQ_CDC)
    await env.cycles(40)
    irq = await env.read(rm.IRQ_STATUS)
    level = env.sample(dut.o_irq)
    assert not irq & IRQ_CDC and level == 0, f"IRQ_STATUS 0x{irq:02x}, o_irq {level}"
    unit = env.model.recon.cdc
    dut._log.info(f"H products saturated {unit.product_saturated}, output samples clamped "
                  f"{unit.output_saturated}")
    assert unit.product_saturated > 0, "the model saw no saturated product"
    _, compensator = await finish(env, minimum=20, compare_loaded=False)
    assert compensator["unit"] > 20 and compensator["loaded"] > 20, compensator


# REGISTER ACCESS
@cocotb.test(skip=CI_ONLY)
async def test_register_access(dut):
    """CDC_INDEX increments and wraps on reads and writes, bits above the
    index width store 0, both banks read back, strobed bytes merge, and
    writes to the bank in use or during APPLY_BUSY are refused without an
    index step. Every read against the register model."""
    env = await cdc_env(dut, "register access", 800 * LANES // 2, tready=0.9)
    await env.wait_not_busy()
    reads = {address: await env.read(address) for address in
             (rm.CDC_CTRL, rm.CDC_INDEX, rm.CDC_DATA, rm.BUILD, rm.STATUS)}
    assert reads[rm.CDC_DATA] == UNIT_WORD and reads[rm.CDC_INDEX] == 0, reads

    # index width and wrap
    await env.write(rm.CDC_INDEX, 0xFF)
    index = await env.read(rm.CDC_INDEX)
    assert index == CDC_N - 1, f"CDC_INDEX 0x{index:03x} after writing 0xFF"
    await env.write(rm.CDC_INDEX, 1 << 8 | (CDC_N - 3))
    values = env.rng.integers(-2048, 2048, (2, 5))
    for value_i, value_q in values.T:
        await env.write(rm.CDC_DATA, cdc_model.coefficient_word(value_i, value_q))
    index = await env.read(rm.CDC_INDEX)
    assert index == 1 << 8 | 2, f"CDC_INDEX 0x{index:03x} after five writes from CDC_N - 3"

    # strobed bytes merge into the coefficient
    await env.write(rm.CDC_INDEX, 1 << 8 | 10)
    await env.write(rm.CDC_DATA, 0x0ABC_0123, strobe=0b0101)
    await env.write(rm.CDC_INDEX, 1 << 8 | 10)
    merged = await env.read(rm.CDC_DATA)
    assert merged == 0x00BC_0423, f"merged coefficient 0x{merged:08x}"

    # refused writes: the bank in use, and any bank while APPLY_BUSY is set
    await env.write(rm.CDC_INDEX, 0 << 8 | 20)
    result = await env.transfer(True, rm.CDC_DATA, 0x0100_0100)
    index = await env.read(rm.CDC_INDEX)
    assert result.error and index == 20, f"write to the bank in use: {result}, index {index}"
    await env.write(rm.CDC_INDEX, 1 << 8 | 30)
    await env.write(rm.CMD, rm.CMD_APPLY)
    busy = await env.transfer(True, rm.CDC_DATA, 0x0100_0100)
    status = await env.read(rm.STATUS)
    index = await env.read(rm.CDC_INDEX)
    assert busy.error and status & rm.STATUS_APPLY_BUSY and index == 1 << 8 | 30, \
        f"write while APPLY_BUSY: {busy}, STATUS 0x{status:02x}, CDC_INDEX 0x{index:03x}"
    read = await env.transfer(False, rm.CDC_DATA)
    assert not read.error, "read while APPLY_BUSY refused"
    await env.wait_not_busy()

    # whole banks, then the bank in use read after a swap
    coef_i, coef_q = reach_bank()
    await env.load_cdc_bank(1, coef_i, coef_q)
    bank_one = await env.read_cdc_bank(1)
    bank_zero = await env.read_cdc_bank(0)
    assert bank_one == cdc_response.words(coef_i, coef_q) and bank_zero == [UNIT_WORD] * CDC_N
    await env.apply({rm.CDC_CTRL: 1})
    await env.wait_not_busy()
    assert await env.read_cdc_bank(1) == bank_one, "bank in use reads differently"
    index = await env.read(rm.CDC_INDEX)
    assert index == 1 << 8, f"CDC_INDEX 0x{index:03x} after CDC_N reads"
    result = await env.transfer(True, rm.CDC_DATA, UNIT_WORD)
    assert result.error, "write to bank 1 in use accepted"
    await env.cycles(60)
    await finish(env)


# THROUGHPUT AND LATENCY
@cocotb.test()
async def test_throughput_latency(dut):
    """10,000 cycles with valid and TREADY high through compensator bank
    swaps alone and with FFE swaps, LMS mode switches, freeze and guard
    slips: one beat every cycle after the fill and one fixed latency, on the
    reset bank and on the 80 km bank. Ports only, no model."""
    assert CDC == 1, f"the compensator tests need a CDC = 1 build, the suite passes CDC = {CDC}"
    rng = np.random.default_rng(SEED)
    env = port_bench.TopEnv(dut, "CDC throughput and latency")
    link, codes = port_bench.make_codes(rng, 140_000, length_km=REACH_KM)
    word = stimulus.offset_word(link.offset_hz)
    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply(port_bench.base_settings(word, codes))
    await env.cycles(120)
    far = reach_bank()
    near = reach_bank(length_km=60.0)
    events = []
    swaps = []
    state = {"ffe": 0, "cdc": 0}

    async def load_cdc(bank, coefficients):
        await env.write(rm.CDC_INDEX, bank << 8)
        for value in cdc_response.words(*coefficients):
            await env.write(rm.CDC_DATA, value)

    async def swap(ffe, cdc_bank, settings, label, taps=None):
        settings = dict(settings)
        if ffe:
            state["ffe"] ^= 1
            await env.load_bank(state["ffe"], taps if taps is not None else spike_taps(), 0)
            settings[rm.FFE_CTRL] = state["ffe"]
        if cdc_bank:
            state["cdc"] ^= 1
            await load_cdc(state["cdc"], far if state["cdc"] else near)
            settings[rm.CDC_CTRL] = state["cdc"]
        tag = await env.apply(settings)
        events.append((tag, label))
        if ffe:
            swaps.append((tag, label, state["cdc"]))

    await swap(True, False, {rm.LMS_MSE_ENTER: 0x2000, rm.LMS_MSE_EXIT: 0x3000},
               "FFE swap on the reset CDC bank")
    await env.cycles(300)
    await swap(False, True, {}, "CDC swap alone")
    await env.cycles(300)
    await swap(True, False, {}, "FFE swap on the 80 km bank")
    await env.cycles(300)
    events.append((await env.apply({rm.LMS_CTRL: port_bench.lms_ctrl(force_mode=1)}), "force RD"))
    await env.cycles(200)
    await swap(True, True, {rm.LMS_CTRL: port_bench.lms_ctrl()}, "FFE and CDC swap")
    await env.cycles(300)
    events.append((await env.apply({rm.LMS_CTRL: port_bench.lms_ctrl(freeze=1)}), "freeze"))
    await env.cycles(200)
    await swap(True, False, {rm.LMS_CTRL: port_bench.lms_ctrl(guard_en=1)},
               "FFE swap to a late spike, guard on", taps=spike_taps(eq.CENTRE + 3))
    await env.cycles(400)
    cycles = port_bench.THROUGHPUT_CYCLES
    while env.cycle < env.first_adc_cycle + cycles - 500:
        await env.cycles(200)
        await swap(bool(rng.integers(0, 2)), True,
                   {rm.LMS_CTRL: port_bench.lms_ctrl(force_mode=int(rng.integers(0, 3)),
                                                     guard_en=1)},
                   "CDC swap in the mix")
        await env.cycles(200)
        await swap(True, bool(rng.integers(0, 2)), {}, "FFE swap in the mix",
                   taps=spike_taps(eq.CENTRE + int(rng.integers(-2, 3))))
    last_adc = env.first_adc_cycle + cycles
    while env.cycle < last_adc + 80:
        await env.cycles(10)
    env.valid = 0
    await env.cycles(4)
    counters = {name: await env.read(address) for name, address in
                (("LOST_VALID_COUNT", rm.LOST_VALID_COUNT), ("DROP_COUNT", rm.DROP_COUNT),
                 ("SLIP_COUNT", rm.SLIP_COUNT))}
    seconds = env.finish()

    window = [(cycle, beat) for cycle, beat in env.tvalid if env.first_adc_cycle <= cycle < last_adc]
    first_beat = next(cycle for cycle, beat in window if beat)
    bubbles = [cycle for cycle, beat in window if cycle > first_beat and not beat]
    beats = sum(beat for _, beat in window)
    disc_beats = sorted(cycle for cycle, user in env.tuser.items() if user & port_bench.TUSER_DISC)
    latencies = {}
    late = [(tag, label) for tag, label, _ in swaps if tag >= last_adc]
    for tag, label, bank in swaps:
        if tag >= last_adc:
            continue
        after = [cycle for cycle in disc_beats if cycle >= tag]
        latencies.setdefault(bank, []).append(after[0] - tag if after else None)
    specified = out_model.top_latency(LANES, LOW_CSPR) + CDC_LATENCY
    measured = sorted({value for values in latencies.values() for value in values
                       if value is not None})
    extra = [cycle for cycle in disc_beats if cycle != first_beat
             and not any(cycle - tag == specified for tag, _, _ in swaps)]
    dut._log.info(f"{beats} beats in {cycles} cycles, first beat {first_beat - env.first_adc_cycle} "
                  f"cycles after the first ADC block, {len(bubbles)} bubbles; latency by CDC "
                  f"bank {latencies}, specified {specified}, swaps after the window {late}; "
                  f"counters {counters}; "
                  f"{len(events)} applies; {seconds:.1f} s wall")
    dut._log.info("events: " + "; ".join(f"{tag} {label}" for tag, label in sorted(events)))
    throughput_ok = not bubbles and beats == last_adc - first_beat
    latency_ok = measured == [specified] and all(None not in values for values in latencies.values()) \
        and set(latencies) == {0, 1}
    port_bench.record_result("cdc_throughput_latency", "bubbles after fill", len(bubbles), 0,
                             "cycles", throughput_ok)
    port_bench.record_result("cdc_throughput_latency", "ADC-to-LLR latency on both CDC banks",
                             ",".join(map(str, measured)) or "none", f"fixed, {specified}",
                             "cycles", latency_ok)
    port_bench.record_result("cdc_throughput_latency", "wall time", f"{seconds:.1f}", "-", "s", True)
    assert throughput_ok, f"{len(bubbles)} bubbles, {beats} beats"
    assert latency_ok, f"latencies by CDC bank {latencies}, specified {specified}"
    assert not extra, f"discontinuity beats without an FFE swap at {extra[:8]}"
    assert counters["LOST_VALID_COUNT"] == 1 and counters["DROP_COUNT"] == 0, counters
    assert counters["SLIP_COUNT"] > 0, "the guard made no slip"
