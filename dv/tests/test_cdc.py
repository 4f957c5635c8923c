import os
import time

import cocotb
import numpy as np

# The 2-sps suite passes no LOW_CSPR, and the shared top-level bench takes
# an unset value as the low-CSPR build.
os.environ.setdefault("BQK_LOW_CSPR", "0")
import test_lowcspr as top  # noqa: E402
import test_release as release  # noqa: E402
import test_convergence as convergence  # noqa: E402
import test_targets as port_bench  # noqa: E402
from model import cdc as cdc_model  # noqa: E402
from model import cdc_response  # noqa: E402
from model import equalizer as eq  # noqa: E402
from model import out as out_model  # noqa: E402
from model import float_rx, recon, stimulus, targets  # noqa: E402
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
# ADC port to o_tdata with the compensator, from the design notes (section
# Latency), by lanes and build
NOTED_LATENCY = {(140, 0): 72, (140, 1): 82, (14, 0): 68, (14, 1): 77}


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
async def gain_runs(dut, scaled_preload):
    """LMS at k = 6 from a centre spike, once behind the 80 km bank and once
    behind the same bank scaled by 1.6 (mean |H|^2 about 2.56), with the
    checks of both gain tests. With ``scaled_preload`` the spike behind the
    scaled bank is divided by 1.6, so both runs start from the same output."""
    # Both tests use one env name, so they see the same stimulus
    env = await cdc_env(dut, "LMS gain after the compensator", 2400 * LANES // 2)
    cycles = 1200
    phases = []
    estimate = []  # the LMS's running power of its input blocks, per cycle
    env.watchers.append(lambda cycle, entry: estimate.append((cycle, env.model.equalizer.power)))
    for bank, gain in ((1, 1.0), (0, 1.6)):
        coef_i, coef_q = reach_bank(gain)
        await env.load_cdc_bank(bank, coef_i, coef_q)
        spike = 10.0 / gain if scaled_preload else 10.0
        await env.load_bank(bank, spike_taps(value=spike), p=0)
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
    first, second = phases
    ratio_in = second["input"] / first["input"]
    ratio_out = second["output"] / first["output"]
    ratio_lms = second["lms_power"] / first["lms_power"]
    dut._log.info(f"power ratio at the compensator input {ratio_in:.3f}, at its output "
                  f"{ratio_out:.3f}, in the LMS normalization {ratio_lms:.3f}, MSE {first['mse_db']:.2f} and {second['mse_db']:.2f} dB, "
                  f"model {statistics}")
    await finish(env)
    assert abs(ratio_in - 1.0) < 0.1, f"input power ratio {ratio_in:.3f}"
    assert abs(ratio_out / second["mean_h2"] - 1.0) < 0.15, \
        f"output power ratio {ratio_out:.3f} against mean |H|^2 {second['mean_h2']:.3f}"
    assert abs(ratio_lms / ratio_out - 1.0) < 0.15, \
        f"LMS normalization power ratio {ratio_lms:.3f}, compensator output {ratio_out:.3f}"
    assert not first["tap_sat"] and not second["tap_sat"], "a tap saturated"
    assert abs(second["mse_db"] - first["mse_db"]) < 1.0, \
        f"MSE {second['mse_db']:.2f} dB behind the scaled bank, {first['mse_db']:.2f} dB behind " \
        f"the unit-power bank"


@cocotb.test(skip=CI_ONLY)
async def test_lms_gain_normalized(dut):
    """The same centre spike behind both banks, so the run behind the scaled
    bank starts with 1.6 times the output gain. The LMS normalizes by the
    power of its own input blocks, after the compensator, so both runs
    settle alike and no tap saturates."""
    await gain_runs(dut, scaled_preload=False)


@cocotb.test(skip=CI_ONLY)
async def test_lms_gain_scaled_preload(dut):
    """The spike behind the scaled bank divided by 1.6, as firmware scales a
    preload with the bank, so both runs start from the same output and
    differ only in the power at the LMS input."""
    await gain_runs(dut, scaled_preload=True)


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
    env.flag("mode_change", dut.u_lms.o_mode_change)
    env.flag("lms_slip", dut.u_lms.o_slip)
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
    events.append((await env.apply({rm.LMS_CTRL: port_bench.lms_ctrl(force_mode=2)}), "force DD"))
    await env.cycles(200)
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
    noted = NOTED_LATENCY.get((LANES, LOW_CSPR))
    measured = sorted({value for values in latencies.values() for value in values
                       if value is not None})
    window_flags = {name: [cycle for cycle in env.flags[name][1]
                           if env.first_adc_cycle <= cycle < last_adc + specified]
                    for name in ("mode_change", "lms_slip")}
    extra = [cycle for cycle in disc_beats if cycle != first_beat
             and not any(cycle - tag == specified for tag, _, _ in swaps)]
    dut._log.info(f"{beats} beats in {cycles} cycles, first beat {first_beat - env.first_adc_cycle} "
                  f"cycles after the first ADC block, {len(bubbles)} bubbles; latency by CDC "
                  f"bank {latencies}, specified {specified} (design notes {noted}), swaps after "
                  f"the window {late}; LMS mode changes at {window_flags['mode_change']}, guard "
                  f"slips at {window_flags['lms_slip']}; counters {counters}; "
                  f"{len(events)} applies; {seconds:.1f} s wall")
    dut._log.info("events: " + "; ".join(f"{tag} {label}" for tag, label in sorted(events)))
    throughput_ok = not bubbles and beats == last_adc - first_beat
    latency_ok = measured == [specified] and all(None not in values for values in latencies.values()) \
        and set(latencies) == {0, 1} and noted in (None, specified)
    mix_ok = len(window_flags["mode_change"]) >= 2 and len(window_flags["lms_slip"]) >= 1
    port_bench.record_result("cdc_throughput_latency", "bubbles after fill", len(bubbles), 0,
                             "cycles", throughput_ok)
    port_bench.record_result("cdc_throughput_latency", "ADC-to-LLR latency on both CDC banks",
                             ",".join(map(str, measured)) or "none",
                             f"fixed, {noted if noted is not None else specified}", "cycles", latency_ok)
    port_bench.record_result("cdc_throughput_latency", "LMS mode changes, guard slips in the window",
                             f"{len(window_flags['mode_change'])} {len(window_flags['lms_slip'])}",
                             ">= 2, >= 1", "-", mix_ok)
    port_bench.record_result("cdc_throughput_latency", "wall time", f"{seconds:.1f}", "-", "s", True)
    assert throughput_ok, f"{len(bubbles)} bubbles, {beats} beats"
    assert latency_ok, f"latencies by CDC bank {latencies}, model {specified}, design notes {noted}"
    assert mix_ok, f"LMS mode changes {window_flags['mode_change']}, guard slips {window_flags['lms_slip']}"
    assert not extra, f"discontinuity beats without an FFE swap at {extra[:8]}"
    assert counters["LOST_VALID_COUNT"] == 1 and counters["DROP_COUNT"] == 0, counters
    assert counters["SLIP_COUNT"] > 0, "the guard made no slip"


# TARGETS AT 140 LANES
# The requirements' figures of the CDC builds, measured on the ports and
# probes of the top against the float receiver or the model of the build
# without the compensator. The bench of the other tests is too slow at 140
# lanes, and the 14-lane suites are too short for these figures.
TARGETS_ONLY = not SHORT
CSPR_DB = port_bench.ACCURACY_CSPR_DB
LOG_FLOOR = targets.LOG_FLOOR_RESET if LOW_CSPR else 1e-6
# The 80 km link reaches ADC code 0 about once in 12,000 samples even at
# 10 dB CSPR, where a float log floor of 1e-6 costs up to 0.5 dB on a span.
# The accuracy reference therefore takes the better of both floors.
FLOORS = {"floor 1e-6": 1e-6, "floor at LOG_FLOOR reset": targets.LOG_FLOOR_RESET}
HILBERT_63 = ("least-squares 63", "truncated ideal 63")
COST_BOUND_DB = 0.05
COST_LENGTH_KM = 40.0
ACCURACY_BLOCKS = 4000  # whole blocks of the link, more than a run takes
COST_BLOCKS = 3400
CONVERGENCE_BLOCKS = 3800
RESET_RUN_BLOCKS = 1000
OPTIMUM_RUN_BLOCKS = 1500
STEADY_BLOCKS = 1000
LAG_BLOCKS = 300  # the last blocks of a run, where the symbol lag is found
MSE_WINDOW = 10
# The signal band sits half a baud off the carrier, so the fibre also delays
# it as a whole (about 9 samples at 80 km), which no bank centred on zero
# removes. The float FFE therefore searches decision delays past those of the
# release targets.
FLOAT_DELAYS = range(8, 34)


def cdc_unit(dut):
    unit = dut
    for name in UNIT_PATH:
        unit = getattr(unit, name)
    return unit


def float_baseband(codes, word, fir, bins=None, floor=LOG_FLOOR):
    """Float receiver of the build on ADC codes, with the ideal overlap-save
    compensator of CDC_N bins when ``bins`` is given."""
    compensator = None if bins is None else cdc_float_compensator(bins)
    intensity = targets.float_intensity(codes)
    if not LOW_CSPR:
        received = float_rx.receive(intensity, word, floor=floor, fir=fir, compensator=compensator)
    else:
        interpolator, decimator = targets.upsampler_filters()
        received = float_rx.receive_upsampled(intensity, word, interpolator, decimator, floor=floor,
                                              fir=fir, compensator=compensator)
    # The compensated sequence is moved back by CDC_DELAY, so that the float
    # FFE finds its symbols at the decision delays of the release targets.
    # The sequence is periodic, so nothing is lost.
    if bins is None:
        return received["baseband"]
    return np.roll(received["baseband"], -CDC_DELAY)


def cdc_float_compensator(bins):
    return float_rx.Compensator(bins, LANES, CDC_DELAY)


def bank_values(coef_i, coef_q):
    return (np.asarray(coef_i) + 1j * np.asarray(coef_q)) / cdc_model.COEF_ONE


def sampled_link(rng, symbols, **options):
    """A link at a random sampling phase of up to two samples, as the
    convergence target takes it."""
    sampling_phase = float(rng.uniform(0.0, 2.0))
    config = stimulus.LinkConfig(**options)
    link = stimulus.make_link(rng, symbols, config)
    delayed = targets.fractional_delay(link.intensity, sampling_phase)
    codes = stimulus.quantize(delayed, config.adc_scale, config.dark_level)
    return link, codes, sampling_phase


async def port_load_cdc(env, bank, coef_i, coef_q):
    """A whole compensator bank through CDC_INDEX and CDC_DATA."""
    await env.wait_not_busy()
    await env.write(rm.CDC_INDEX, bank << 8)
    for word in cdc_response.words(coef_i, coef_q):
        await env.write(rm.CDC_DATA, word)


def probed_blocks(records_i, records_q):
    """Probe records of a field port as {cycle: complex samples in LSB}."""
    samples_i = targets.unpack_words([word for _, word in records_i], LANES, cdc_model.FIELD_W)
    samples_q = targets.unpack_words([word for _, word in records_q], LANES, cdc_model.FIELD_W)
    return {cycle: block for (cycle, _), block in zip(records_i, samples_i + 1j * samples_q)}


async def compensator_alignment(env, baseband, blocks=24, delay_check=False):
    """Offset, gain and error in dB of the compensator output (the FFE input)
    against a float baseband, as measure_alignment of the release targets.
    With ``delay_check`` the output must also be the input delayed by exactly
    CDC_DELAY samples at the unit's latency, as the reset bank gives."""
    unit = cdc_unit(env.dut)
    if delay_check:
        env.probe("cdc_in_i", unit.i_i, unit.i_valid)
        env.probe("cdc_in_q", unit.i_q, unit.i_valid)
        await env.cycles(CDC_LATENCY + 1)
    env.probe("cdc_i", unit.o_i, unit.o_valid)
    env.probe("cdc_q", unit.o_q, unit.o_valid)
    await env.cycles(blocks + 2)
    output = probed_blocks(env.stop_probe("cdc_i"), env.stop_probe("cdc_q"))
    cycles = sorted(output)
    assert cycles and cycles[-1] - cycles[0] == len(cycles) - 1, "compensator blocks not consecutive"
    if delay_check:
        given = probed_blocks(env.stop_probe("cdc_in_i"), env.stop_probe("cdc_in_q"))
        compared = [cycle for cycle in cycles if {cycle - CDC_LATENCY - 1, cycle - CDC_LATENCY} <= set(given)]
        wrong = [cycle for cycle in compared if not np.array_equal(
            output[cycle], np.concatenate([given[cycle - CDC_LATENCY - 1], given[cycle - CDC_LATENCY]])
            [LANES - CDC_DELAY:2 * LANES - CDC_DELAY])]
        env.log(f"reset bank: {len(compared)} output blocks against the input {CDC_DELAY} samples "
                f"earlier, {len(wrong)} differ")
        assert len(compared) >= blocks - 2 and not wrong, \
            f"reset bank output is not the input delayed by CDC_DELAY: {len(compared)} blocks, " \
            f"wrong {wrong[:4]}"
    samples = np.concatenate([output[cycle] for cycle in cycles]) / targets.FIELD_SCALE
    offset, gain = targets.find_lag(samples, baseband)
    error = float_rx.error_db(samples, gain * baseband[offset:offset + samples.size])
    env.log(f"compensator output offset {offset}, gain {abs(gain):.3f} at "
            f"{np.degrees(np.angle(gain)):.1f} deg, error against float {error:.1f} dB")
    return offset, gain, error


def soft_snr(soft, symbols, basebands, trained):
    """Output SNR of soft symbols and of each float receiver on the same
    symbols, after the best complex gain."""
    lag, _ = targets.find_lag(soft[:4000], symbols)
    reference = symbols[lag:lag + soft.size]
    floats = {}
    for name, baseband in basebands.items():
        _, delay, taps = trained[name]
        floats[name] = targets.gain_snr_db(
            targets.window_matrix(baseband, lag, soft.size, delay) @ taps, reference)
    return targets.gain_snr_db(soft, reference), floats


async def port_soft(env, cycles):
    """Phase tracker output over ``cycles`` cycles, flattened."""
    dut = env.dut
    env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
    env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
    await env.cycles(cycles)
    block_cycles, z = port_bench.cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
    assert block_cycles.size and np.all(np.diff(block_cycles) == 1), "phase tracker output not continuous"
    return z.ravel()


def common_snr(first, second, symbols):
    """Output SNR of two soft streams on the symbols that both hold."""
    first_lag, _ = targets.find_lag(first[:4000], symbols)
    second_lag, _ = targets.find_lag(second[:4000], symbols)
    start = max(first_lag, second_lag)
    stop = min(first_lag + first.size, second_lag + second.size)
    assert stop - start > first.size // 2, f"runs share only {stop - start} symbols"
    reference = symbols[start:stop]
    return (targets.gain_snr_db(first[start - first_lag:stop - first_lag], reference),
            targets.gain_snr_db(second[start - second_lag:stop - second_lag], reference), stop - start)


async def port_registers(env):
    return (await env.read(rm.MSE), await env.read(rm.SNR_DB), await env.read(rm.STATUS))


# ACCURACY ON THE 80 KM LINK
@cocotb.test(skip=TARGETS_ONLY)
async def test_accuracy_80km(dut):
    """16-QAM at 20 dB SNR on the 80 km link, CSPR 10 dB (6 dB in the
    low-CSPR build), the bank for 80 km in use: output SNR within 0.5 dB of
    the float receiver with the ideal overlap-save compensator of the same
    CDC_N and H, a 63-tap Hilbert FIR, the upsampler's tap counts and a
    25-tap T/2 FFE, measured as the release accuracy target."""
    assert CDC == 1, f"the compensator tests need a CDC = 1 build, the suite passes CDC = {CDC}"
    rng = np.random.default_rng(SEED + 11)
    env = port_bench.TopEnv(dut, "accuracy on the 80 km link")
    link, codes = port_bench.make_codes(rng, ACCURACY_BLOCKS * LANES // 2, cspr_db=CSPR_DB, snr_db=20.0,
                                        length_km=REACH_KM)
    word = stimulus.offset_word(link.offset_hz)
    coef_i, coef_q = reach_bank()
    bins = bank_values(coef_i, coef_q)
    firs = dict(targets.hilbert_firs())
    firs["scipy.signal.hilbert"] = None

    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply(port_bench.base_settings(word, codes))
    await port_load_cdc(env, 1, coef_i, coef_q)
    await env.apply({rm.CDC_CTRL: 1})
    await env.wait_not_busy()
    assert await env.read(rm.STATUS) & rm.STATUS_CDC_BANK, "STATUS.CDC_BANK did not follow CDC_CTRL"
    await env.cycles(120)

    # float receivers on the same codes, the reference ones with the same H
    basebands = {}
    references = []
    for fir_name in HILBERT_63:
        for floor_name, floor in FLOORS.items():
            key = f"{fir_name}, H for {REACH_KM:.0f} km, {floor_name}"
            basebands[key] = float_baseband(codes, word, firs[fir_name], bins, floor)
            references.append(key)
    basebands[f"scipy.signal.hilbert, H for {REACH_KM:.0f} km"] = float_baseband(
        codes, word, firs["scipy.signal.hilbert"], bins)
    unquantized = cdc_response.bank_bins(LANES, REACH_KM)
    basebands["least-squares 63, H before quantization"] = float_baseband(
        codes, word, firs["least-squares 63"], unquantized)
    basebands["least-squares 63, no compensator"] = float_baseband(codes, word, firs["least-squares 63"])
    trained = {name: targets.best_float_ffe(baseband, link.symbols, 100, 60_000, delays=FLOAT_DELAYS)
               for name, baseband in basebands.items()}
    reference_name = max(references, key=lambda name: trained[name][0])
    offset, gain, field_error = await compensator_alignment(env, basebands[reference_name])
    _, delay, taps = trained[reference_name]
    dut_taps, p = port_bench.float_taps_for_dut(taps, delay, gain, offset)
    await env.load_bank(1, dut_taps, p)

    async def measure(cycles):
        soft = await port_soft(env, cycles)
        fixed, floats = soft_snr(soft, link.symbols, basebands, trained)
        return fixed, floats, soft.size, await port_registers(env)

    await env.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60, rm.LMS_CTRL: port_bench.lms_ctrl(freeze=1)})
    await env.cycles(500)
    frozen = await measure(600)
    await env.apply({rm.LMS_CTRL: port_bench.lms_ctrl()})
    await env.cycles(700)
    adapting = await measure(1000)
    seconds = env.finish()

    name = "cdc_accuracy_80km"
    build = "low-CSPR" if LOW_CSPR else "2-sps"
    port_bench.record_result(name, "link", f"{build} with CDC, 16-QAM {REACH_KM:.0f} km CSPR "
                             f"{CSPR_DB:.0f} dB SNR 20 dB roll-off 0.1, bank for {REACH_KM:.0f} km, "
                             f"mean |H|^2 {cdc_response.mean_power(coef_i, coef_q):.4f}", "-", "-", True)
    passed = False
    for label, (fixed, floats, count, registers) in (("LMS frozen at float taps", frozen),
                                                     ("LMS adapting", adapting)):
        mse_register, snr_register, status = registers
        reference = max(floats[key] for key in references)
        difference = reference - fixed
        env.log(f"{label}: fixed-point SNR {fixed:.2f} dB over {count} symbols; float "
                + ", ".join(f"{key} {value:.2f} dB" for key, value in floats.items())
                + f"; MSE register 0x{mse_register:04x}, SNR_DB {snr_register / 256:.2f} dB, "
                f"DD mode {bool(status & rm.STATUS_DD_MODE)}")
        port_bench.record_result(name, f"fixed-point output SNR, {label}", f"{fixed:.2f}", "-", "dB", True)
        for key, value in floats.items():
            port_bench.record_result(name, f"float SNR, {key}, {label}", f"{value:.2f}", "-", "dB", True)
        ok = difference <= port_bench.ACCURACY_BOUND_DB
        port_bench.record_result(name, f"best float (63 taps, same H, either floor) minus fixed, {label}",
                                 f"{difference:.2f}", f"<= {port_bench.ACCURACY_BOUND_DB}", "dB", ok)
        if label == "LMS adapting":
            passed = ok
    port_bench.record_result(name, "FFE taps and alignment from", reference_name, "-", "-", True)
    port_bench.record_result(name, "compensator output error against float, same H",
                             f"{field_error:.1f}", "-", "dB", True)
    port_bench.record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    env.log(f"{seconds:.1f} s wall")
    assert passed, f"fixed point {adapting[0]:.2f} dB against float {adapting[1]}"


# COST OF THE COMPENSATOR STAGE
def model_soft(bench, cycles):
    """Phase tracker output of the model over ``cycles`` cycles, flattened."""
    bench.records = []
    bench.cycles(cycles)
    records, bench.records = bench.records, None
    block_cycles = np.array([record[0] for record in records])
    assert block_cycles.size and np.all(np.diff(block_cycles) == 1), \
        "model phase tracker output not continuous"
    return np.concatenate([record[2] for record in records])


def model_registers(bench):
    return tuple(bench.transfer(False, address) for address in (rm.MSE, rm.SNR_DB, rm.STATUS))


def release_model_run(codes, word, baseband, taps, p):
    """The register sequence of test_compensator_cost on the bit-exact model
    of the build without the compensator, with the same FFE taps and window
    phase; returns the soft symbols with the LMS frozen and adapting, the
    register reads after each, and the model's own alignment."""
    bench = convergence.ModelBench(LANES, LOW_CSPR, codes)
    for _ in range(5):
        bench.tick(rst_n=0)
    bench.valid = 1
    bench.apply(port_bench.base_settings(word, codes))
    bench.cycles(120 + CDC_LATENCY + 1)
    offset, gain = bench.alignment(baseband)
    bench.cycles(2)
    bench.load_bank(1, taps, p)
    bench.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60, rm.LMS_CTRL: port_bench.lms_ctrl(freeze=1)})
    bench.cycles(500)
    frozen = model_soft(bench, 600)
    frozen_registers = model_registers(bench)
    bench.apply({rm.LMS_CTRL: port_bench.lms_ctrl()})
    bench.cycles(700)
    adapting = model_soft(bench, 1000)
    return frozen, adapting, frozen_registers, model_registers(bench), offset, gain


@cocotb.test(skip=TARGETS_ONLY)
async def test_compensator_cost(dut):
    """40 km reference link of the build (16-QAM, CSPR 10 dB or 6 dB, 20 dB
    SNR, a random sampling phase) through the reset bank: the output SNR of
    the CDC build within 0.05 dB of the build without the compensator on the
    same codes and register sequence, with the LMS frozen at float taps and
    adapting. The CDC = 0 figures come from the bit-exact model of that
    build."""
    assert CDC == 1, f"the compensator tests need a CDC = 1 build, the suite passes CDC = {CDC}"
    rng = np.random.default_rng(SEED + 12)
    link, codes, sampling_phase = sampled_link(rng, COST_BLOCKS * LANES // 2, order=16, cspr_db=CSPR_DB,
                                               snr_db=20.0, rolloff=0.1, length_km=COST_LENGTH_KM)
    word = stimulus.offset_word(link.offset_hz)
    fir = targets.hilbert_firs()["least-squares 63"]
    basebands = {"least-squares 63": float_baseband(codes, word, fir)}
    trained = {name: targets.best_float_ffe(baseband, link.symbols, 100, 60_000, delays=FLOAT_DELAYS)
               for name, baseband in basebands.items()}
    _, delay, taps = trained["least-squares 63"]

    env = port_bench.TopEnv(dut, "cost of the compensator stage")
    await env.start(targets.pack_blocks(codes, LANES))
    await env.apply(port_bench.base_settings(word, codes))
    await env.cycles(120)
    offset, gain, field_error = await compensator_alignment(env, basebands["least-squares 63"],
                                                            delay_check=True)
    dut_taps, p = port_bench.float_taps_for_dut(taps, delay, gain, offset)
    await env.load_bank(1, dut_taps, p)
    await env.apply({rm.FFE_CTRL: 1, rm.CARRIER_CTRL: 0x60, rm.LMS_CTRL: port_bench.lms_ctrl(freeze=1)})
    await env.cycles(500)
    frozen = await port_soft(env, 600)
    frozen_registers = await port_registers(env)
    await env.apply({rm.LMS_CTRL: port_bench.lms_ctrl()})
    await env.cycles(700)
    adapting = await port_soft(env, 1000)
    adapting_registers = await port_registers(env)
    build_word = await env.read(rm.BUILD)
    seconds = env.finish()
    assert build_word & rm.BUILD_CDC and not frozen_registers[2] & rm.STATUS_CDC_BANK, \
        f"BUILD 0x{build_word:08x}, STATUS 0x{frozen_registers[2]:02x}: not a CDC build on its reset bank"

    started = time.monotonic()
    model = release_model_run(codes, word, basebands["least-squares 63"], dut_taps, p)
    model_seconds = time.monotonic() - started

    name = "cdc_cost"
    build = "low-CSPR" if LOW_CSPR else "2-sps"
    port_bench.record_result(name, "link", f"{build} with CDC, reset bank, 16-QAM {COST_LENGTH_KM:.0f} km "
                             f"CSPR {CSPR_DB:.0f} dB SNR 20 dB roll-off 0.1 sampling phase "
                             f"{sampling_phase:.3f}", "-", "-", True)
    port_bench.record_result(name, "CDC = 0 figures from", "bit-exact model of the CDC = 0 build, same "
                             "codes and register sequence", "-", "-", True)
    # The CDC build's stream is CDC_DELAY samples and the unit's latency
    # behind the model's, so the two runs are compared on the symbols that
    # both measured, where the noise is the same.
    passed = True
    for label, seen, expected, registers, model_registers_read in (
            ("LMS frozen at float taps", frozen, model[0], frozen_registers, model[2]),
            ("LMS adapting", adapting, model[1], adapting_registers, model[3])):
        fixed, floats = soft_snr(seen, link.symbols, basebands, trained)
        release_snr, release_floats = soft_snr(expected, link.symbols, basebands, trained)
        common_fixed, common_release, common = common_snr(seen, expected, link.symbols)
        cost = common_release - common_fixed
        ok = cost <= COST_BOUND_DB
        passed = passed and ok
        dd_modes = [bool(status & rm.STATUS_DD_MODE) for status in (registers[2], model_registers_read[2])]
        env.log(f"{label}: on the {common} symbols that both measured, output SNR {common_fixed:.3f} dB "
                f"with the compensator and {common_release:.3f} dB in the model of the CDC = 0 build; "
                f"on all {seen.size} symbols of each run {fixed:.3f} and {release_snr:.3f} dB, float "
                f"{floats['least-squares 63']:.3f} and {release_floats['least-squares 63']:.3f} dB; MSE "
                f"register 0x{registers[0]:04x} and 0x{model_registers_read[0]:04x}, DD mode {dd_modes}")
        port_bench.record_result(name, f"output SNR on common symbols, CDC = 1 and CDC = 0 model, {label}",
                                 f"{common_fixed:.3f} {common_release:.3f}", "-", "dB", True)
        port_bench.record_result(name, f"symbols in common, {label}", common, "-", "symbols", True)
        port_bench.record_result(name, f"output SNR on each run's own symbols, CDC = 1 and CDC = 0 model, "
                                 f"{label}", f"{fixed:.3f} {release_snr:.3f}", "-", "dB", True)
        port_bench.record_result(name, f"float SNR, least-squares 63, on the same symbols, {label}",
                                 f"{floats['least-squares 63']:.3f} {release_floats['least-squares 63']:.3f}",
                                 "-", "dB", True)
        port_bench.record_result(name, f"CDC = 0 minus CDC = 1 on common symbols, {label}", f"{cost:.3f}",
                                 f"<= {COST_BOUND_DB}", "dB", ok)
    np.savez("cdc_cost.npz", frozen=frozen, adapting=adapting, model_frozen=model[0],
             model_adapting=model[1])
    port_bench.record_result(name, "compensator output error against float", f"{field_error:.1f}", "-",
                             "dB", True)
    port_bench.record_result(name, "alignment offset and gain, CDC = 1 and CDC = 0 model",
                             f"{offset} {abs(gain):.3f}, {model[4]} {abs(model[5]):.3f}", "-", "samples, -",
                             True)
    port_bench.record_result(name, "FFE window phase p of both runs", p, "-", "-", True)
    port_bench.record_result(name, "wall time, simulator and model", f"{seconds:.1f} {model_seconds:.1f}",
                             "-", "s", True)
    env.log(f"{seconds:.1f} s wall, model {model_seconds:.1f} s")
    assert passed, "the compensator stage costs more than 0.05 dB of output SNR"


# CONVERGENCE BEHIND THE 80 KM BANK
def run_mse(z, symbols):
    """Output MSE per block, with the symbol lag and gain found on the last
    LAG_BLOCKS blocks of the run."""
    soft = z.ravel()
    tail = soft[-LAG_BLOCKS * z.shape[1]:]
    lag, fit = targets.find_lag(tail[:6000], symbols)
    lag -= soft.size - tail.size
    reference = np.sqrt(10.0) * symbols[lag:lag + soft.size].reshape(z.shape)
    return targets.data_mse(z, reference), lag, fit


def convergence_figures(z, optimum_z, symbols):
    """The convergence figures of the requirement, counted from the first
    block of the run, against the steady state of the run from the
    least-squares taps."""
    mse, _, fit = run_mse(z, symbols)
    optimum_mse, _, optimum_fit = run_mse(optimum_z, symbols)
    optimum = np.mean(optimum_mse[-STEADY_BLOCKS:])
    smooth = np.convolve(mse, np.ones(MSE_WINDOW) / MSE_WINDOW, mode="valid")  # entry i ends at i + 9
    limit = optimum * 10 ** (convergence.CONVERGENCE_BOUND_DB / 10)
    last_block = convergence.CONVERGENCE_SYMBOLS // z.shape[1] - 1  # last block that ends by then
    at_target = smooth[last_block - MSE_WINDOW + 1]
    reached = np.nonzero(smooth <= limit)[0]
    above = np.nonzero(smooth > limit)[0]
    return {
        "start_db": targets.db(np.mean(mse[:MSE_WINDOW])),
        "optimum_db": targets.db(optimum),
        "optimum_start_db": targets.db(np.mean(optimum_mse[:MSE_WINDOW])),
        "target_db": targets.db(at_target),
        "above_db": targets.db(at_target / optimum),
        "first_symbols": (int(reached[0]) + MSE_WINDOW) * z.shape[1] if reached.size else None,
        "settled_symbols": ((int(above[-1]) + 1 + MSE_WINDOW) * z.shape[1] if above.size
                            else MSE_WINDOW * z.shape[1]),
        "end_db": targets.db(np.mean(mse[-100:])),
        "trace_db": [targets.db(np.mean(mse[first:first + 100])) for first in range(0, mse.size, 100)],
        "gain": abs(fit) / np.sqrt(10.0),
        "optimum_gain": abs(optimum_fit) / np.sqrt(10.0),
        "passed": bool(at_target <= limit),
    }


@cocotb.test(skip=TARGETS_ONLY)
async def test_convergence_80km(dut):
    """80 km link of the build (16-QAM, CSPR 10 dB or 6 dB, 20 dB SNR, a
    random sampling phase) behind the bank for 80 km, the FFE at its reset
    taps and the LMS at 2^-10 from the tagged block on: the output MSE over
    the blocks just before symbol 30,000 within 1 dB of the steady state
    that the LMS holds from the least-squares float taps of the same link."""
    assert CDC == 1, f"the compensator tests need a CDC = 1 build, the suite passes CDC = {CDC}"
    rng = np.random.default_rng(SEED + 13)
    link, codes, sampling_phase = sampled_link(rng, CONVERGENCE_BLOCKS * LANES // 2, order=16,
                                               cspr_db=CSPR_DB, snr_db=20.0, rolloff=0.1,
                                               length_km=REACH_KM)
    word = stimulus.offset_word(link.offset_hz)
    coef_i, coef_q = reach_bank()
    env = port_bench.TopEnv(dut, "convergence on the 80 km link")
    await env.start(targets.pack_blocks(codes, LANES))
    env.flag("cpr_apply", dut.u_cpr.o_apply)
    env.flag("cpr_swap", dut.u_cpr.o_swap)
    env.flag("dd_mode", dut.u_lms.o_dd_mode)
    await port_load_cdc(env, 1, coef_i, coef_q)
    await env.apply({**convergence.start_settings(word, codes), rm.CDC_CTRL: 1})
    await env.cycles(convergence.SETTLE_CYCLES)

    async def run(settings, blocks, flag):
        """Blocks of the phase tracker from the first one flagged after the
        apply, and the block of the first DD mode from there."""
        env.probe("z_i", dut.u_cpr.o_z_i, dut.u_cpr.o_valid)
        env.probe("z_q", dut.u_cpr.o_z_q, dut.u_cpr.o_valid)
        start = await env.apply(settings)
        await env.cycles(blocks + 120)  # the tag takes up to 78 cycles to the phase tracker
        cycles, z = port_bench.cpr_symbols(env.stop_probe("z_i"), env.stop_probe("z_q"))
        flagged = [cycle for cycle in env.flags[flag][1] if cycle >= start]
        assert flagged, f"no phase tracker block flagged ({flag}) after the apply"
        keep = cycles >= flagged[0]
        cycles, z = cycles[keep][:blocks], z[keep][:blocks]
        assert cycles.size == blocks, f"only {cycles.size} blocks recorded"
        assert np.all(np.diff(cycles) == 1), "phase tracker output not continuous"
        entries = [cycle for cycle in env.flags["dd_mode"][1] if cycle > cycles[0]]
        return z, int(entries[0] - 1 - cycles[0]) if entries else None

    # from the reset taps, which the frozen LMS has kept
    reset_z, dd_block = await run(convergence.SWAP_SETTINGS, RESET_RUN_BLOCKS, "cpr_apply")
    status = await env.read(rm.STATUS)
    changes = await env.read(rm.MODE_CHANGE_COUNT)
    mse_register = await env.read(rm.MSE)

    # steady state from the least-squares float taps behind the same bank
    fir = targets.hilbert_firs()["least-squares 63"]
    baseband = float_baseband(codes, word, fir, bank_values(coef_i, coef_q))
    offset, gain, field_error = await compensator_alignment(env, baseband)
    _, delay, taps = targets.best_float_ffe(baseband, link.symbols, 100, 30_000, delays=FLOAT_DELAYS)
    taps, optimum_p = port_bench.float_taps_for_dut(taps, delay, gain, offset)
    bank = int(not await env.read(rm.STATUS) & rm.STATUS_ACTIVE_BANK)
    await env.load_bank(bank, taps, optimum_p)
    optimum_z, _ = await run({rm.FFE_CTRL: bank}, OPTIMUM_RUN_BLOCKS, "cpr_swap")
    seconds = env.finish()

    result = convergence_figures(reset_z, optimum_z, link.symbols)
    build = "low-CSPR" if LOW_CSPR else "2-sps"
    env.log(f"{build} with CDC, 80 km, CSPR {CSPR_DB:.0f} dB, sampling phase {sampling_phase:.3f}: output "
            f"MSE from the reset taps {result['start_db']:.2f} dB at the start, DD mode from block "
            f"{dd_block}, at {convergence.CONVERGENCE_SYMBOLS} symbols {result['target_db']:.2f} dB "
            f"({result['above_db']:+.2f} dB against the steady state {result['optimum_db']:.2f} dB from the "
            f"least-squares taps, which start at {result['optimum_start_db']:.2f} dB); within 1 dB after "
            f"{result['first_symbols']} symbols and from {result['settled_symbols']} on; per 100 blocks "
            + " ".join(f"{value:.2f}" for value in result["trace_db"])
            + f" dB; output gain {result['gain']:.3f} of the grid ({result['optimum_gain']:.3f} from the "
            f"least-squares taps); at the end of the run MSE register "
            f"{targets.db(max(mse_register, 1) / 65536):.2f} dB, DD mode {bool(status & rm.STATUS_DD_MODE)}, "
            f"MODE_CHANGE_COUNT {changes}; compensator output error against float {field_error:.1f} dB; "
            f"{seconds:.1f} s wall")

    name = "cdc_convergence_80km"
    symbols_limit = convergence.CONVERGENCE_SYMBOLS
    port_bench.record_result(name, "link", f"{build} with CDC, 16-QAM {REACH_KM:.0f} km CSPR {CSPR_DB:.0f} dB "
                             f"SNR 20 dB roll-off 0.1 sampling phase {sampling_phase:.3f}, bank for "
                             f"{REACH_KM:.0f} km, FFE at its reset taps, k = {convergence.STEP_K}", "-", "-",
                             True)
    port_bench.record_result(name, "output MSE at the start", f"{result['start_db']:.2f}", "-", "dB", True)
    port_bench.record_result(name, "block of the DD entry", dd_block, "-", "blocks", True)
    port_bench.record_result(name, "steady-state output MSE from the least-squares float taps",
                             f"{result['optimum_db']:.2f}", "-", "dB", True)
    port_bench.record_result(name, f"output MSE just before {symbols_limit} symbols",
                             f"{result['target_db']:.2f}", "-", "dB", True)
    port_bench.record_result(name, f"MSE against that steady state at {symbols_limit} symbols",
                             f"{result['above_db']:+.2f}", f"<= {convergence.CONVERGENCE_BOUND_DB}", "dB",
                             result["passed"])
    port_bench.record_result(name, "symbols to within 1 dB", result["first_symbols"], f"<= {symbols_limit}",
                             "symbols", result["passed"])
    port_bench.record_result(name, "symbols to stay within 1 dB", result["settled_symbols"], "-", "symbols",
                             True)
    port_bench.record_result(name, f"output MSE over the last 100 of {RESET_RUN_BLOCKS} blocks",
                             f"{result['end_db']:.2f}", "-", "dB", True)
    port_bench.record_result(name, "DD mode at the end of the run, mode changes",
                             f"{bool(status & rm.STATUS_DD_MODE)} {changes}", "-", "-", True)
    port_bench.record_result(name, "wall time", f"{seconds:.1f}", "-", "s", True)
    assert result["passed"], (f"MSE {result['above_db']:+.2f} dB against the steady state from the "
                              f"least-squares taps at {symbols_limit} symbols")
