from collections import deque
from dataclasses import dataclass, field, replace
import math

import numpy as np

from model.fixed import floor_shift, is_saturated, leading_one, saturate, to_signed

INT_W = 12
IREF = 256
PHASE_W = 12
FIELD_W = 10
NCO_W = 32
NCO_MASK = (1 << NCO_W) - 1


# SETTINGS
@dataclass
class AgcConfig:
    dark_level: int = 0
    gain_set: int = 0x100
    loop_shift: int = 9
    override: int = 0
    freeze: int = 0


@dataclass
class LogConfig:
    floor_level: int = 1


@dataclass
class CarrierConfig:
    level_set: int = 0
    loop_shift: int = 7
    override: int = 0
    freeze: int = 0


@dataclass
class NcoConfig:
    freq: int = 0


@dataclass
class ReconConfig:
    agc: AgcConfig = field(default_factory=AgcConfig)
    log: LogConfig = field(default_factory=LogConfig)
    carrier: CarrierConfig = field(default_factory=CarrierConfig)
    nco: NcoConfig = field(default_factory=NcoConfig)

    def copy(self):
        return ReconConfig(replace(self.agc), replace(self.log),
                           replace(self.carrier), replace(self.nco))


@dataclass
class Cycle:
    """Inputs of the units in one cycle."""
    rst_n: int = 1
    soft_rst: int = 0
    adc_valid: int = 0
    adc_data: np.ndarray = None
    apply: int = 0
    pending: ReconConfig = None


@dataclass
class Port:
    """What a unit drives in one cycle."""
    valid: int = 0
    apply: int = 0
    data: object = None
    extra: dict = field(default_factory=dict)


def hilbert_latency(lanes):
    return -(-31 // lanes) + 4


# TABLES
def log_tables():
    mantissa = [round(4096 * math.log(1 + i / 32)) for i in range(33)]
    slope = [mantissa[i + 1] - mantissa[i] for i in range(32)]
    return np.array(mantissa[:32], dtype=np.int64), np.array(slope, dtype=np.int64)


LOG_A, LOG_D = log_tables()
LOG_K = round(2 ** 18 * math.log(2))


def exp_tables():
    values = [min(round(2048 * math.exp((i - 64) / 16)), 16383) for i in range(129)]
    slope = [values[i + 1] - values[i] for i in range(128)]
    return np.array(values[:128], dtype=np.int64), np.array(slope, dtype=np.int64)


EXP_X, EXP_Y = exp_tables()


def sine_tables():
    values = [round(65536 * math.sin(math.pi * k / 128)) for k in range(65)]
    slope = [values[k + 1] - values[k] for k in range(64)] + [0]
    return np.array(values, dtype=np.int64), np.array(slope, dtype=np.int64)


SIN_T, SIN_Z = sine_tables()

HILBERT_OFFSETS = tuple(range(1, 32, 2))
HILBERT_CONSTANTS = (415, 138, 83, 59, 46, 37, 32, 27, 24, 21, 19, 17, 16, 15, 14, 13)
INTERP_CONSTANTS = (601, -101, 12)  # C_0..C_2 on the pair sums x[n-m] + x[n+1+m]
DECIM_CENTRE = 512
DECIM_CONSTANTS = (304, -48)  # G_0, G_1 on the pair sums z[2n-(2k+1)] + z[2n+(2k+1)]


# ARITHMETIC
def ingress_samples(codes, dark_level, gain):
    """Dark subtract, gain multiply, round and saturate; returns (int, clip)."""
    codes = np.asarray(codes, dtype=np.int64)
    difference = codes - dark_level
    rail = (codes == 0) | (codes == 255)
    product = difference * gain + 128
    value = floor_shift(product, 8)
    intensity = saturate(value, INT_W)
    clip = rail | (value != intensity)
    return intensity, clip


def log_samples(intensity, floor_level):
    """0.5 ln(I/IREF) in signed 3.9; returns (log, clamp)."""
    intensity = np.asarray(intensity, dtype=np.int64)
    floor_value = max(int(floor_level), 1)
    clamp = intensity <= floor_value
    x = np.where(clamp, floor_value, intensity)
    exponent = leading_one(x)
    mantissa = x << (11 - exponent)
    fraction = mantissa - 2048
    index = fraction >> 6
    rest = fraction & 63
    partial = 64 * LOG_A[index] + LOG_D[index] * rest
    total = partial + (exponent - 8) * LOG_K + 512
    return floor_shift(total, 10), clamp


def hilbert_sum(samples, centre_start, lanes):
    """Accumulator A[n] for the lanes of one block; ``samples`` is the window
    as one array and ``centre_start`` the index of lane 0 of the centre block."""
    total = np.zeros(lanes, dtype=np.int64)
    lane = np.arange(lanes) + centre_start
    for offset, constant in zip(HILBERT_OFFSETS, HILBERT_CONSTANTS):
        total += constant * (samples[lane - offset] - samples[lane + offset])
    return total


def hilbert_output(total):
    return floor_shift(total + (1 << 8), 9) & ((1 << PHASE_W) - 1)


def interp_odd(samples, centre_start, lanes):
    """Odd phase of the 2x interpolator for the block whose lane 0 is
    ``samples[centre_start]``, rounded but not yet saturated."""
    n = np.arange(lanes) + centre_start
    total = np.zeros(lanes, dtype=np.int64)
    for m, constant in enumerate(INTERP_CONSTANTS):
        total += constant * (samples[n - m] + samples[n + 1 + m])
    return floor_shift(total + (1 << 9), 10)


def interp_block(samples, centre_start, lanes):
    """Even output lanes are the input, odd lanes the half-band phase."""
    result = np.empty(2 * lanes, dtype=np.int64)
    result[0::2] = samples[np.arange(lanes) + centre_start]
    result[1::2] = saturate(interp_odd(samples, centre_start, lanes), INT_W)
    return result


def decim_rounded(samples, centre_start, lanes):
    """2x decimation of one component, rounded but not yet saturated; output
    lane l is centred on input lane 2l of the block whose lane 0 is
    ``samples[centre_start]``."""
    k = 2 * np.arange(lanes) + centre_start
    total = DECIM_CENTRE * samples[k]
    for index, constant in enumerate(DECIM_CONSTANTS):
        offset = 2 * index + 1
        total = total + constant * (samples[k - offset] + samples[k + offset])
    return floor_shift(total + (1 << 9), 10)


def exp_samples(log_amp):
    log_amp = np.asarray(log_amp, dtype=np.int64)
    index = floor_shift(log_amp, 5) + 64
    rest = log_amp & 31
    return floor_shift(32 * EXP_X[index] + EXP_Y[index] * rest + 16, 5)


def sincos(phase, phase_w, out_w):
    """Sine and cosine by quadrant folding and a quarter-wave table."""
    phase = np.asarray(phase, dtype=np.int64)
    fine = phase_w - 8
    quarter = 1 << (phase_w - 2)
    shift = 18 + fine - out_w
    quadrant = phase // quarter
    u = phase % quarter
    argument_s = u
    argument_c = quarter - u

    def magnitude(v):
        k = v >> fine
        r = v & ((1 << fine) - 1)
        return SIN_T[k] * (1 << fine) + SIN_Z[k] * r

    def rounded(value):
        return floor_shift(value + (1 << (shift - 1)), shift)

    mag_s = magnitude(argument_s)
    mag_c = magnitude(argument_c)
    sine_value = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                           [mag_s, mag_c, -mag_s, -mag_c])
    cosine_value = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                             [mag_c, -mag_s, -mag_c, mag_s])
    return rounded(sine_value), rounded(cosine_value)


def field_samples(log_amp, phase):
    amplitude = exp_samples(log_amp)
    sine_value, cosine_value = sincos(phase, PHASE_W, 14)
    in_phase = saturate(floor_shift(amplitude * cosine_value + (1 << 15), 16), FIELD_W)
    quadrature = saturate(floor_shift(amplitude * sine_value + (1 << 15), 16), FIELD_W)
    return in_phase, quadrature


def nco_phases(theta, freq, lanes, extra_bits=0):
    """Rounded 14-bit phases of the lanes; ``theta`` and ``freq`` are in units
    of 2^-(32 + extra_bits) turn."""
    width = NCO_W + extra_bits
    lane = np.arange(lanes, dtype=np.int64)
    phase = (theta + lane * freq) & ((1 << width) - 1)
    return floor_shift(phase + (1 << (width - 15)), width - 14) & ((1 << 14) - 1)


def rotate(in_phase, quadrature, phase):
    sine_value, cosine_value = sincos(phase, 14, 14)
    a = np.asarray(in_phase, dtype=np.int64)
    b = np.asarray(quadrature, dtype=np.int64)
    k1 = cosine_value * (a + b)
    k2 = a * (-sine_value - cosine_value)
    k3 = b * (cosine_value - sine_value)
    out_i = saturate(floor_shift(k1 - k3 + (1 << 11), 12), FIELD_W)
    out_q = saturate(floor_shift(k1 + k2 + (1 << 11), 12), FIELD_W)
    return out_i, out_q


def loop_step(error, shift):
    if shift == 0:
        return error
    return (error + (1 << (shift - 1))) >> shift


def mean_reciprocal(lanes):
    """Constant R and shift Z that turn a block sum over ``lanes`` samples
    into a mean in units of 2^-16."""
    order = (lanes - 1).bit_length()
    factor = (2 ** (16 + order) + lanes) // (2 * lanes)
    return factor, order - 1


def mean_error(error, lanes):
    factor, shift = mean_reciprocal(lanes)
    return (error * factor + (1 << (shift - 1))) >> shift


# PIPELINE HELPERS
class Delay:
    """Registers of a fixed-latency unit. Valid bits are cleared at every edge
    of a reset of either kind, tags only by ``i_rst_n``."""

    def __init__(self, latency):
        self.latency = latency
        self.stages = deque([Port() for _ in range(latency)], maxlen=latency)

    def step(self, port, rst_n, soft_rst):
        good = rst_n and not soft_rst
        for stage in self.stages:
            if not good:
                stage.valid = 0
            if not rst_n:
                stage.apply = 0
        entry = Port(valid=int(bool(port.valid) and good),
                     apply=int(bool(port.apply) and bool(rst_n)),
                     data=port.data, extra=dict(port.extra))
        self.stages.appendleft(entry)
        return self.stages[-1]


def _gate_counts(port, keys):
    if not port.valid:
        for key in keys:
            port.extra[key] = 0
    return port


# UNITS
class Ingress:
    LATENCY = 4
    ACC_RESET = 1 << 24
    ACC_MAX = (1 << 28) - 1

    def __init__(self, lanes):
        self.lanes = lanes
        self.active = AgcConfig()
        self.acc = self.ACC_RESET
        self.s1 = Port()
        self.s2 = Port()
        self.s3 = Port(extra={"gain": 0})
        self.s4 = Port(extra={"clip_count": 0, "gain": 0})
        self.loop = [Port(), Port(), Port(), Port()]  # block sum, error, mean, step
        self.s1_flags = (0, 0, 0)  # raw valid, soft reset and i_rst_n of the slot in S1
        self.prev_accepted = 0
        self.lost = 0

    def gain(self):
        return self.acc >> 16

    def step(self, cycle):
        lanes = self.lanes
        rst_n, soft = cycle.rst_n, cycle.soft_rst
        good = rst_n and not soft
        if not rst_n:
            self.active = AgcConfig()

        # gain accumulator, from the slot in the step stage; a soft reset
        # holds it, and the tag loads the settings in any case
        step_port = self.loop[3]
        if rst_n and step_port.apply:
            pending = cycle.pending.agc
            self.active.freeze = pending.freeze
            self.active.override = pending.override
            self.active.gain_set = pending.gain_set
        if not rst_n:
            acc_next = self.ACC_RESET
        elif soft:
            acc_next = self.acc
        else:
            if self.active.override:
                acc_next = self.active.gain_set << 16
            elif self.active.freeze or not step_port.valid:
                acc_next = self.acc
            else:
                acc_next = min(max(self.acc + step_port.data, 0), self.ACC_MAX)

        # step, mean, error and block sum stages
        mean_port = self.loop[2]
        if mean_port.apply and rst_n:
            self.active.loop_shift = cycle.pending.agc.loop_shift
        step_next = Port(mean_port.valid, mean_port.apply,
                         loop_step(mean_port.data or 0, self.active.loop_shift))
        error_port = self.loop[1]
        mean_next = Port(error_port.valid, error_port.apply,
                         mean_error(error_port.data or 0, lanes))
        sum_port = self.loop[0]
        error_next = Port(sum_port.valid, sum_port.apply, IREF * lanes - (sum_port.data or 0))
        block_sum = int(np.sum(self.s4.data)) if self.s4.data is not None else 0
        sum_next = Port(self.s4.valid, self.s4.apply, block_sum)

        # S4: round and saturate
        if self.s3.data is not None:
            intensity, clip = self.s3.data
            clip_count = int(np.sum(clip))
        else:
            intensity, clip_count = None, 0
        s4_next = Port(self.s3.valid, self.s3.apply, intensity,
                       {"clip_count": clip_count, "gain": self.s3.extra["gain"]})

        # S3: gain multiply with the gain of this cycle
        gain = self.gain()
        data = None
        if self.s2.data is not None:
            data = ingress_samples(self.s2.data, self.s2.extra["dark"], gain)
        s3_next = Port(self.s2.valid, self.s2.apply, data, {"gain": gain})

        # S2: the tagged slot is the first with the new dark level
        if self.s1.apply and rst_n:
            self.active.dark_level = cycle.pending.agc.dark_level
        s2_next = Port(self.s1.valid, self.s1.apply, self.s1.data,
                       {"dark": self.active.dark_level})

        # S1: port register
        codes = cycle.adc_data
        if codes is None:
            codes = np.zeros(lanes, dtype=np.int64)
        s1_next = Port(int(bool(cycle.adc_valid) and good), cycle.apply,
                       np.asarray(codes, dtype=np.int64))

        # lost valid pulse, two cycles after the first slot of a gap
        raw_valid, slot_soft, slot_rst = self.s1_flags
        lost_next = int(bool(rst_n) and bool(slot_rst) and not raw_valid and not slot_soft
                        and bool(self.prev_accepted))
        prev_next = int(bool(self.s1.valid) and bool(rst_n))

        for stage in (s1_next, s2_next, s3_next, s4_next, sum_next, error_next, mean_next,
                      step_next):
            if not good:
                stage.valid = 0
            if not rst_n:
                stage.apply = 0
        if not s4_next.valid:
            s4_next.extra["clip_count"] = 0
        self.s1, self.s2, self.s3, self.s4 = s1_next, s2_next, s3_next, s4_next
        self.loop = [sum_next, error_next, mean_next, step_next]
        self.acc = acc_next
        self.s1_flags = (cycle.adc_valid, soft, rst_n)
        self.prev_accepted = prev_next
        self.lost = lost_next
        return self.output()

    def output(self):
        return Port(self.s4.valid, self.s4.apply, self.s4.data,
                    {"clip_count": self.s4.extra["clip_count"],
                     "gain": self.s4.extra["gain"], "lost_valid": self.lost})


class Log:
    LATENCY = 5

    def __init__(self, lanes):
        self.lanes = lanes
        self.floor = 1
        self.delay = Delay(self.LATENCY)

    def step(self, port, cycle):
        if not cycle.rst_n:
            self.floor = 1
        elif port.apply:
            self.floor = cycle.pending.log.floor_level
        if port.data is not None:
            value, clamp = log_samples(port.data, self.floor)
            entry = Port(valid=port.valid, apply=port.apply, data=value,
                         extra={"floor_count": int(np.sum(clamp))})
        else:
            entry = Port(valid=port.valid, apply=port.apply, extra={"floor_count": 0})
        out = self.delay.step(entry, cycle.rst_n, cycle.soft_rst)
        return _gate_counts(Port(out.valid, out.apply, out.data, dict(out.extra)),
                            ["floor_count"])


class TagDelay:
    def __init__(self, latency):
        self.tags = deque([0] * latency, maxlen=latency)

    def step(self, tag, rst_n):
        if not rst_n:
            for index in range(len(self.tags)):
                self.tags[index] = 0
        self.tags.appendleft(int(bool(tag) and bool(rst_n)))
        return self.tags[-1]


class Hilbert:
    def __init__(self, lanes):
        self.lanes = lanes
        self.span = -(-31 // lanes)
        self.latency = self.span + 4
        width = 2 * self.span + 1
        self.window = deque([(np.zeros(lanes, dtype=np.int64), 0)] * width, maxlen=width)
        self.delay = Delay(4)
        self.tags = TagDelay(self.latency)

    def step(self, port, cycle):
        rst_n, soft = cycle.rst_n, cycle.soft_rst
        good = rst_n and not soft
        if not good:
            self.window = deque([(samples, 0) for samples, _ in self.window],
                                maxlen=self.window.maxlen)
        data = port.data if port.data is not None else np.zeros(self.lanes, dtype=np.int64)
        self.window.append((np.asarray(data, dtype=np.int64), int(bool(port.valid) and good)))

        # centre block is the middle of the window
        samples = np.concatenate([block for block, _ in self.window])
        centre = self.span * self.lanes
        total = hilbert_sum(samples, centre, self.lanes)
        valid = all(flag for _, flag in self.window)
        out = self.delay.step(Port(valid=valid, data=hilbert_output(total)), rst_n, soft)

        apply = self.tags.step(port.apply, rst_n)
        return Port(valid=out.valid, apply=apply, data=out.data)


class HalfBand:
    """Window of ``back`` blocks before and ``ahead`` blocks after the centre
    block and four register stages, with the valid rule and tag delay of the
    Hilbert FIR."""

    def __init__(self, in_lanes, back, ahead):
        self.in_lanes = in_lanes
        self.back = back
        self.ahead = ahead
        self.latency = ahead + 4
        width = back + ahead + 1
        self.window = deque([(None, 0)] * width, maxlen=width)
        self.delay = Delay(4)
        self.tags = TagDelay(self.latency)
        self.extras = deque([{}] * self.latency, maxlen=self.latency)  # NCO phase and word
        self.saturated = 0  # samples clipped by the output saturation

    def compute(self, blocks, centre_start):
        raise NotImplementedError

    def step(self, port, cycle):
        rst_n, soft = cycle.rst_n, cycle.soft_rst
        good = rst_n and not soft
        if not good:
            self.window = deque([(block, 0) for block, _ in self.window],
                                maxlen=self.window.maxlen)
        self.window.append((port.data, int(bool(port.valid) and good)))
        valid = all(flag for _, flag in self.window)
        data = None
        if valid:
            data = self.compute([block for block, _ in self.window],
                                self.back * self.in_lanes)
        out = self.delay.step(Port(valid=valid, data=data), rst_n, soft)
        apply = self.tags.step(port.apply, rst_n)
        self.extras.appendleft(dict(port.extra))
        return Port(valid=out.valid, apply=apply, data=out.data, extra=dict(self.extras[-1]))


class Interp(HalfBand):
    def __init__(self, lanes):
        super().__init__(lanes, -(-2 // lanes), -(-3 // lanes))

    def compute(self, blocks, centre_start):
        samples = np.concatenate([np.asarray(block, dtype=np.int64) for block in blocks])
        odd = interp_odd(samples, centre_start, self.in_lanes)
        self.saturated += int(np.sum(is_saturated(odd, INT_W)))
        return interp_block(samples, centre_start, self.in_lanes)


class Decim(HalfBand):
    def __init__(self, lanes):
        reach = -(-3 // (2 * lanes))
        super().__init__(2 * lanes, reach, reach)
        self.lanes = lanes

    def compute(self, blocks, centre_start):
        parts = []
        for component in (0, 1):
            samples = np.concatenate([np.asarray(block[component], dtype=np.int64)
                                      for block in blocks])
            rounded = decim_rounded(samples, centre_start, self.lanes)
            self.saturated += int(np.sum(is_saturated(rounded, FIELD_W)))
            parts.append(saturate(rounded, FIELD_W))
        return tuple(parts)


class Field:
    LATENCY = 5

    def __init__(self, lanes):
        self.lanes = lanes
        self.log_delay = deque([np.zeros(lanes, dtype=np.int64)] * hilbert_latency(lanes),
                               maxlen=hilbert_latency(lanes))
        self.delay = Delay(self.LATENCY)

    def step(self, phase_port, log_data, cycle):
        # the log sample of this phase entered hilbert_latency cycles ago
        delayed = self.log_delay[0]
        self.log_delay.append(np.asarray(log_data, dtype=np.int64)
                              if log_data is not None else np.zeros(self.lanes, dtype=np.int64))
        if phase_port.data is not None:
            data = field_samples(delayed, phase_port.data)
        else:
            data = None
        out = self.delay.step(Port(valid=phase_port.valid, apply=phase_port.apply, data=data),
                              cycle.rst_n, cycle.soft_rst)
        return out


class Carrier:
    LATENCY = 1

    def __init__(self, lanes):
        self.lanes = lanes
        self.active = CarrierConfig()
        self.acc = 0
        self.out = Port(extra={"level": 0})
        self.loop = [Port(), Port(), Port(), Port()]  # sum with level, error, mean, step

    def level(self):
        return self.acc >> 16

    def step(self, port, cycle):
        rst_n, soft = cycle.rst_n, cycle.soft_rst
        good = rst_n and not soft
        if not rst_n:
            self.active = CarrierConfig()

        # level loop; the tag loads the settings during a soft reset too
        step_port = self.loop[3]
        if rst_n and step_port.apply:
            pending = cycle.pending.carrier
            self.active.freeze = pending.freeze
            self.active.override = pending.override
            self.active.level_set = pending.level_set
        if not rst_n or soft:
            acc_next = 0
        else:
            if self.active.override:
                acc_next = self.active.level_set << 16
            elif self.active.freeze or not step_port.valid:
                acc_next = self.acc
            else:
                acc_next = min(max(self.acc + step_port.data, -(1 << 25)), (1 << 25) - 1)

        mean_port = self.loop[2]
        if mean_port.apply and rst_n:
            self.active.loop_shift = cycle.pending.carrier.loop_shift
        step_next = Port(valid=mean_port.valid, apply=mean_port.apply,
                         data=loop_step(mean_port.data or 0, self.active.loop_shift))
        error_port = self.loop[1]
        mean_next = Port(valid=error_port.valid, apply=error_port.apply,
                         data=mean_error(error_port.data or 0, self.lanes))
        sum_port = self.loop[0]
        if sum_port.data is not None:
            block_sum, used = sum_port.data
            error_value = block_sum - self.lanes * used
        else:
            error_value = 0
        error_next = Port(valid=sum_port.valid, apply=sum_port.apply, data=error_value)

        # subtraction with the level in use
        used = self.level()
        if port.data is not None:
            in_phase, quadrature = port.data
            out_data = (saturate(np.asarray(in_phase) - used, FIELD_W), np.asarray(quadrature))
            sum_data = (int(np.sum(in_phase)), used)
        else:
            out_data, sum_data = None, None
        out_next = Port(valid=port.valid, apply=port.apply, data=out_data,
                        extra={"level": used})
        sum_next = Port(valid=port.valid, apply=port.apply, data=sum_data)

        for stage in (out_next, sum_next, error_next, mean_next, step_next):
            if not good:
                stage.valid = 0
            if not rst_n:
                stage.apply = 0
        self.out = out_next
        self.loop = [sum_next, error_next, mean_next, step_next]
        self.acc = acc_next
        return self.out


class Nco:
    LATENCY = 8

    def __init__(self, lanes, extra_bits=0):
        self.lanes = lanes
        self.extra_bits = extra_bits
        self.mask = (1 << (NCO_W + extra_bits)) - 1
        self.freq = 0
        self.theta = 0
        self.delay = Delay(self.LATENCY)

    def step(self, port, cycle):
        rst_n, soft = cycle.rst_n, cycle.soft_rst
        previous_freq = self.freq
        if not rst_n:
            freq = 0
        elif port.apply:
            # F is signed, so a negative offset keeps its sign at the extra bit
            freq = to_signed(cycle.pending.nco.freq & NCO_MASK, NCO_W) & self.mask
        else:
            freq = previous_freq
        if not rst_n or soft:
            theta = 0
        else:
            theta = (self.theta + self.lanes * previous_freq) & self.mask
        self.freq, self.theta = freq, theta

        if port.data is not None:
            phase = nco_phases(theta, freq, self.lanes, self.extra_bits)
            data = rotate(port.data[0], port.data[1], phase)
        else:
            data = None
        return self.delay.step(Port(valid=port.valid, apply=port.apply, data=data,
                                    extra={"theta": theta, "freq": freq}),
                               rst_n, soft)


class Recon:
    """Units 1 to 6 chained as in the top: the 2-sps build, or with
    ``low_cspr`` the interpolator ahead of the log, units 2 to 5 at ``RLANES``
    and the decimator after the NCO.

    ``step`` takes the inputs of one cycle, which the edge ending that cycle
    samples, and returns what every unit drives in the next cycle. Datapath
    results are computed when a block enters a unit and then delayed, because
    only the valid bits, tags and trackers change while a block is in flight.
    """

    UNITS = ("ingress", "log", "hilbert", "field", "carrier", "nco")
    LOW_CSPR_UNITS = ("ingress", "interp", "log", "hilbert", "field", "carrier", "nco", "decim")

    def __init__(self, lanes, low_cspr=False):
        self.lanes = lanes
        self.low_cspr = bool(low_cspr)
        self.rlanes = 2 * lanes if self.low_cspr else lanes
        rlanes = self.rlanes
        self.units = self.LOW_CSPR_UNITS if self.low_cspr else self.UNITS
        self.ingress = Ingress(lanes)
        self.interp = Interp(lanes) if self.low_cspr else None
        self.log = Log(rlanes)
        self.hilbert = Hilbert(rlanes)
        self.field = Field(rlanes)
        self.carrier = Carrier(rlanes)
        self.nco = Nco(rlanes, extra_bits=1 if self.low_cspr else 0)
        self.decim = Decim(lanes) if self.low_cspr else None
        self.outputs = {name: Port() for name in self.units}
        self.pending = ReconConfig()

    @property
    def latencies(self):
        latency = {"ingress": Ingress.LATENCY}
        if self.low_cspr:
            latency["interp"] = self.interp.latency
        latency.update({
            "log": Log.LATENCY,
            "hilbert": self.hilbert.latency,
            "field": Field.LATENCY,
            "carrier": Carrier.LATENCY,
            "nco": Nco.LATENCY,
        })
        if self.low_cspr:
            latency["decim"] = self.decim.latency
        return latency

    def step(self, cycle):
        """Clock one edge with the inputs of ``cycle``; return the unit
        outputs of the next cycle."""
        if cycle.pending is None:
            cycle = replace(cycle, pending=self.pending)
        current = self.outputs
        new = {}
        new["ingress"] = self.ingress.step(cycle)
        if self.low_cspr:
            new["interp"] = self.interp.step(current["ingress"], cycle)
            new["log"] = self.log.step(current["interp"], cycle)
        else:
            new["log"] = self.log.step(current["ingress"], cycle)
        new["hilbert"] = self.hilbert.step(current["log"], cycle)
        new["field"] = self.field.step(current["hilbert"], current["log"].data, cycle)
        new["carrier"] = self.carrier.step(current["field"], cycle)
        new["nco"] = self.nco.step(current["carrier"], cycle)
        if self.low_cspr:
            new["decim"] = self.decim.step(current["nco"], cycle)
        self.outputs = new
        return new
