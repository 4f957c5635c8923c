from dataclasses import dataclass, field, replace
import math

import numpy as np

from model.fixed import saturate

FIELD_W = 10
SOFT_W = 12
TAP_W = 12
TAP_ACC_W = 28
TAP_REG_W = 16
PHASE_W = 12
MSE_W = 16
LLR_W = 5
LLR_PER_SYMBOL = 6

TAPS = 25
CENTRE = 12
SPIKE = 0x2A00000  # 10.5 in signed 6.22
TAP_INDEX_P = 25

D_LMS = 17
FFE_LATENCY = 7
CPR_LATENCY = 4
CPR_LOOP_DELAY = 12
CPR_INTEGRATOR_W = 21  # at most one phase LSB a block
DEMAP_LATENCY = 4
MSE_LATENCY = 9
MSE_OUT_DELAY = 3
GUARD_LATENCY = 8  # decision on the port from the taps of T(c - 8)
RESET_HOLD = 512  # valid blocks without a tap change after a soft reset
POWER_LANES = (0, 3, 7, 10)
MF_MAX = 65535 << 16

FORCE_RD = 1
FORCE_DD = 2
MODE_REASONS = ("mse", "k", "power", "forced")


# SETTINGS
@dataclass
class FfeConfig:
    bank_sel: int = 0


@dataclass
class LmsConfig:
    step_k: int = 10
    freeze: int = 0
    force_mode: int = 0
    guard_en: int = 0
    leak_shift: int = 0
    mse_enter: int = 0x1456
    mse_exit: int = 0x2000
    power_low: int = 0x28
    power_high: int = 0x80
    guard_thresh: int = 64
    guard_holdoff: int = 32
    k16_enter: int = 0x188  # thresholds of K, unsigned 2.8
    k16_exit: int = 0x192
    k64_enter: int = 0x16B
    k64_exit: int = 0x17A
    cm64_stage: int = 0x16C  # K of the 64-QAM stage change, unsigned 2.8
    mse64_enter: int = 0x1456  # MSE thresholds of 64-QAM blocks
    mse64_exit: int = 0x2000


@dataclass
class CprConfig:
    kp_shift: int = 4
    ki_shift: int = 10


@dataclass
class DemapConfig:
    qam64: int = 0
    rotation: int = 0


@dataclass
class MseConfig:
    avg_shift: int = 6


@dataclass
class EqConfig:
    ffe: FfeConfig = field(default_factory=FfeConfig)
    lms: LmsConfig = field(default_factory=LmsConfig)
    cpr: CprConfig = field(default_factory=CprConfig)
    demap: DemapConfig = field(default_factory=DemapConfig)
    mse: MseConfig = field(default_factory=MseConfig)

    def copy(self):
        return EqConfig(replace(self.ffe), replace(self.lms), replace(self.cpr),
                        replace(self.demap), replace(self.mse))


@dataclass
class TapWrite:
    bank: int
    index: int
    wdata: int


@dataclass
class EqCycle:
    """Inputs of units 7 to 9 in one cycle."""
    rst_n: int = 1
    soft_rst: int = 0
    x_valid: int = 0
    x_apply: int = 0
    x_i: np.ndarray = None
    x_q: np.ndarray = None
    pending: EqConfig = None
    tap_write: TapWrite = None
    snap_req: int = 0


# TABLES
def cpr_sine_table():
    return np.array([math.floor(4096 * math.sin(2 * math.pi * k / 4096) + 0.5)
                     for k in range(1025)], dtype=np.int64)


CPR_SIN = cpr_sine_table()


def cos_sin(theta):
    """Signed cosine and sine of 2 pi theta / 4096 from the quarter table."""
    quadrant = (theta >> 10) & 3
    r = theta & 1023
    low, high = int(CPR_SIN[r]), int(CPR_SIN[1024 - r])
    return {0: (high, low), 1: (-low, high), 2: (-high, -low), 3: (low, -high)}[quadrant]


def lms_recip_table():
    return [(2 ** 20 + (129 + 2 * i)) // (2 * (129 + 2 * i)) for i in range(64)]


LMS_RECIP = lms_recip_table()
LMS_GAIN_DD = 2048
LMS_GAIN_RD = ((1638, 2867), (1560, 2731))  # order, K bin
LMS_GAIN_CM = (780, 1560)  # 64-QAM constant-modulus stage by K bin, alpha 1 and 2
LMS_CM_RING = 5656  # E|s|^4/Es of 64-QAM (58) over Es, times 4096
LMS_CM_SHIFT = 6  # Q of the constant-modulus stage, whose ring errors are larger
LMS_CM_COMMON_SHIFT = 9  # weight 1/4 of the common-scale term
LMS_CM_STEP = 2  # the constant-modulus step is 4 times the RD step
LMS_RD_SHIFT = (2, 4)
LMS_COMMON_SHIFT = 10  # weight 1/8 of the common-scale term, LSB 2^-7
LMS_RD_STEP_MIN = 9  # largest RD step 2^-9
RING_POWER_SPAN = 70  # symbols of the power that scales the rings
OFFSET_SPAN = 10  # error symbols of the ring offset average
LMS_ES = (10, 42)
LMS_K_BIN = (396, 410)  # K of 1.547 and 1.602, unsigned 2.8
LMS_K_CLIP = (240, 1008)  # |z|^2 of 3 Es, LSB 2^-3
LMS_RING_FLOOR = 3277  # ring errors clipped at 0.8 of the block power
RUNNING_SHIFT = 4  # running output power over 16 blocks
# Entry level of the running power, LOW times ENTRY_SCALE/2^ENTRY_SHIFT
ENTRY_SCALE = 5
ENTRY_SHIFT = 2
LONG_SPAN = 4000  # symbols of the running means in 16-QAM
SHORT_SPAN = 1000
E64 = 1  # added to both span shifts in 64-QAM
MEANS_DELAY = 2  # cycles from the running means to the comparisons
RING_OFFSET_DELAY = 3  # cycles from a block on i_zc to its ring offset load
RING_OFFSET_DELAY_AVERAGED = 5  # the same where the sums are averaged (NF > 0)


def span_shift(span, symbols):
    return int(round(math.log2(span / symbols)))


def snr_table():
    return [math.floor(2 ** 16 * 10 * math.log10(1 + (f + 1) / 256) + 0.5) for f in range(256)]


SNR_LT = snr_table()
SNR_LOG2 = math.floor(2 ** 16 * 10 * math.log10(2) + 0.5)


def noise_table():
    table = []
    for es in (10, 42):
        table.append([math.floor(2 ** 20 / (es * (1 + (f + 0.5) / 256)) + 0.5)
                      for f in range(256)])
    return table


NOISE_RQ = noise_table()

GRAY = {
    16: {-3: "00", -1: "01", 1: "11", 3: "10"},
    64: {-7: "000", -5: "001", -3: "011", -1: "010",
         1: "110", 3: "111", 5: "101", 7: "100"},
}

# (h, k) per region and bit, as printed in the demapper notes
DEMAP_PRINTED = {
    16: {-2: [(-2, 1), (-1, 1)], -1: [(-1, 0), (-1, 1)],
         0: [(-1, 0), (1, 1)], 1: [(-2, -1), (1, 1)]},
    64: {-4: [(-4, 6), (-2, 5), (-1, 3)], -3: [(-3, 3), (-1, 2), (-1, 3)],
         -2: [(-2, 1), (-1, 2), (1, -1)], -1: [(-1, 0), (-2, 3), (1, -1)],
         0: [(-1, 0), (2, 3), (-1, -1)], 1: [(-2, -1), (1, 2), (-1, -1)],
         2: [(-3, -3), (1, 2), (1, 3)], 3: [(-4, -6), (2, 5), (1, 3)]},
}


def demap_table(order):
    """(h, k) per region and bit from the Gray mapping: a and b are the levels
    with the bit set and clear that are nearest to the region centre."""
    mapping = GRAY[order]
    bits = len(next(iter(mapping.values())))
    side = 2 if order == 16 else 4
    table = {}
    for q in range(-side, side):
        centre = 2 * q + 1
        row = []
        for bit in range(bits):
            ones = [level for level, label in mapping.items() if label[bit] == "1"]
            zeros = [level for level, label in mapping.items() if label[bit] == "0"]
            a = min(ones, key=lambda level: (abs(level - centre), level))
            b = min(zeros, key=lambda level: (abs(level - centre), level))
            for group, pick in ((ones, a), (zeros, b)):
                ties = [level for level in group if abs(level - centre) == abs(pick - centre)]
                if len(ties) > 1:
                    raise ValueError(f"tie in the demapper table at q={q}, bit {bit}")
            row.append(((b - a) // 2, (b * b - a * a) // 8))
        table[q] = row
    return table


DEMAP_TABLE = {order: demap_table(order) for order in (16, 64)}
if DEMAP_TABLE != DEMAP_PRINTED:
    raise AssertionError("the demapper table differs from the Gray mapping")


# ARITHMETIC
def decide(value, limit):
    """Per-dimension decision in odd integer units, boundaries go up."""
    return np.clip(2 * (np.asarray(value, dtype=np.int64) >> 8) + 1, -limit, limit)


def tap_words(acc):
    """12-bit FFE taps from 28-bit accumulators (arithmetic shift, no rounding)."""
    return np.asarray(acc, dtype=np.int64) >> (TAP_ACC_W - TAP_W)


def ffe_block(ext_i, ext_q, tap_c, tap_d, p, symbols, kernel=None):
    """Soft symbols of one block; ext holds the 24 samples before the block
    followed by the block. ``kernel`` is the rotated kernel output K of a
    VOLTERRA build, added ahead of the rounding."""
    j = np.arange(symbols)[:, None]
    t = np.arange(TAPS)[None, :]
    index = 2 * j + p - t + 24
    a, b = ext_i[index], ext_q[index]
    re = np.sum(tap_c[None, :] * a - tap_d[None, :] * b, axis=1)
    im = np.sum(tap_c[None, :] * b + tap_d[None, :] * a, axis=1)
    if kernel is not None:
        re = re + kernel[0]
        im = im + kernel[1]
    return saturate((re + 32) >> 6, SOFT_W), saturate((im + 32) >> 6, SOFT_W)


def cpr_rotate(y_i, y_q, theta):
    cosine, sine = cos_sin(theta)
    a = np.asarray(y_i, dtype=np.int64)
    b = np.asarray(y_q, dtype=np.int64)
    z_i = saturate((a * cosine + b * sine + (1 << 11)) >> 12, SOFT_W)
    z_q = saturate((b * cosine - a * sine + (1 << 11)) >> 12, SOFT_W)
    return z_i, z_q


def cpr_detector(z_i, z_q, dd_mode, qam64):
    limit = 7 if qam64 else 3
    if dd_mode:
        d_i, d_q = decide(z_i, limit), decide(z_q, limit)
        count = np.ones(z_i.shape, dtype=bool)
    else:
        ring = 5504 if qam64 else 896
        u_i, u_q = z_i >> 4, z_q >> 4
        count = u_i * u_i + u_q * u_q >= ring
        d_i = np.where(z_i >= 0, limit, -limit)
        d_q = np.where(z_q >= 0, limit, -limit)
    terms = z_q * d_i - z_i * d_q
    return int(np.sum(np.where(count, terms, 0)))


def rsh(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def mse_block(z_i, z_q, qam64, symbols):
    limit = 7 if qam64 else 3
    es = 42 if qam64 else 10
    e_i = z_i - 128 * decide(z_i, limit)
    e_q = z_q - 128 * decide(z_q, limit)
    total = int(np.sum(e_i * e_i + e_q * e_q))
    k = (2 ** 27 + symbols * es) // (2 * symbols * es)
    return min(65535, (total * k + (1 << 23)) >> 24)


def mse_outputs(mf, order):
    """SNR estimate (16-bit two's complement) and noise scale of a running MSE."""
    m = (mf + (1 << 15)) >> 16
    m1 = max(m, 1)
    p = m1.bit_length() - 1
    f = ((m1 << (15 - p)) >> 7) - 256
    snr = ((16 - p) * SNR_LOG2 - SNR_LT[f] + 128) >> 8
    rq = NOISE_RQ[order][f]
    if p <= 9:
        ns = min((1 << 20) - 1, rq << (9 - p))
    else:
        ns = rsh(rq, p - 9)
    return snr & 0xFFFF, ns


def demap_block(z_i, z_q, qam64, rotation, noise_scale):
    """LLRs of one block as an int packed as on the stream."""
    a = np.asarray(z_i, dtype=np.int64)
    b = np.asarray(z_q, dtype=np.int64)
    x_i, x_q = {0: (a, b), 1: (-b, a), 2: (-a, -b), 3: (b, -a)}[rotation]
    order = 64 if qam64 else 16
    table = DEMAP_TABLE[order]
    bits = 3 if qam64 else 2
    low, high = (-4, 3) if qam64 else (-2, 1)
    llrs = []
    for x in (x_i, x_q):
        q = np.clip(x >> 8, low, high)
        for bit in range(bits):
            h = np.array([table[int(region)][bit][0] for region in q], dtype=np.int64)
            k = np.array([table[int(region)][bit][1] for region in q], dtype=np.int64)
            metric = 4 * h * x - 1024 * k
            llrs.append(saturate((metric * noise_scale + (1 << 18)) >> 19, LLR_W))
    per_symbol = np.stack(llrs, axis=1)  # symbol, label bit
    width = LLR_W * per_symbol.shape[1]
    word = 0
    for symbol, values in enumerate(per_symbol.tolist()):
        for bit, value in enumerate(values):
            word |= (value & 0x1F) << (width * symbol + LLR_W * bit)
    return word, per_symbol


def block_power(y_i, y_q, symbols):
    """Mean |z|^2 of one FFE output block, LSB 2^-14."""
    total = int(np.sum(y_i * y_i + y_q * y_q))
    scale = (2 ** 17 + symbols) // (2 * symbols)
    return (total * scale + (1 << 15)) >> 16


def square_word(s):
    """|z|^2 rounded to 12 bits, LSB 2^-3."""
    return np.minimum((np.asarray(s, dtype=np.int64) + (1 << 10)) >> 11, 4095)


def block_fourth(y_i, y_q, symbols, qam64):
    """Mean of min(|z|^2, 3 Es)^2 of one FFE output block, LSB 2^-6."""
    clipped = np.minimum(square_word(y_i * y_i + y_q * y_q), LMS_K_CLIP[qam64])
    total = int(np.sum(clipped ** 2))
    scale = (2 ** 17 + symbols) // (2 * symbols)
    return (total * scale + (1 << 15)) >> 16


LMS_RINGS = ((2, 10, 18), (2, 10, 18, 26, 34, 50, 58, 74, 98))
LMS_MIDS = ((6, 14), (6, 14, 22, 30, 42, 54, 66, 86))


def ring_constants(values, es):
    return tuple(int(math.floor(4096 * value / es + 0.5)) for value in values)


LMS_RING_C = tuple(ring_constants(LMS_RINGS[order], LMS_ES[order]) for order in (0, 1))
LMS_MID_C = tuple(ring_constants(LMS_MIDS[order], LMS_ES[order]) for order in (0, 1))


def nearest_ring(s, qam64, power_n, cm=0):
    """Nearest ring of every symbol, LSB 2^-14; the rings scale with the block power.
    The constant-modulus stage of 64-QAM has the one ring E|s|^4/Es."""
    if cm and qam64:
        return np.full(np.shape(s), (power_n * LMS_CM_RING + 2048) >> 12, dtype=np.int64)
    rings = [(power_n * c + 2048) >> 12 for c in LMS_RING_C[qam64]]
    mids = [(power_n * c + 2048) >> 12 for c in LMS_MID_C[qam64]]
    ring = np.full(s.shape, rings[0], dtype=np.int64)
    for mid, above in zip(mids, rings[1:]):
        ring = np.where(s >= mid, above, ring)
    return ring


def ring_error(s, qam64, power_n, cm=0):
    """Nearest-ring error, LSB 2^-7, clipped below at a fraction of the block power."""
    rho = (nearest_ring(s, qam64, power_n, cm) - s + 64) >> 7
    rho = np.maximum(rho, -((power_n * LMS_RING_FLOOR + (1 << 18)) >> 19))
    return np.minimum(rho, (1 << 17) - 1)


def ring_sums(a, b, qam64, power_n, cm=0):
    """Sums of the ring errors weighted by |z|^2 and of the weights."""
    s = a * a + b * b
    t = square_word(s)
    return int(np.sum(ring_error(s, qam64, power_n, cm) * t)), int(np.sum(t))


def ring_offset(n, d):
    """Weighted mean ring error n/d, LSB 2^-7."""
    if d == 0:
        return 0
    lead = d.bit_length() - 1
    index = ((d << 6) >> lead) - 64
    return int(saturate((n * LMS_RECIP[index] + (1 << (11 + lead))) >> (12 + lead), 18))


def lms_rd_error(a, b, qam64, power_n, offset=0, cm=0):
    s = a * a + b * b
    common_shift = LMS_CM_COMMON_SHIFT if cm and qam64 else LMS_COMMON_SHIFT
    common = ((LMS_ES[qam64] << 14) - power_n) >> common_shift
    r = saturate(ring_error(s, qam64, power_n, cm) + common - offset, 14)
    shift = 7 + (LMS_CM_SHIFT if cm and qam64 else LMS_RD_SHIFT[qam64])
    e_i = saturate((a * r + (1 << (shift - 1))) >> shift, SOFT_W)
    e_q = saturate((b * r + (1 << (shift - 1))) >> shift, SOFT_W)
    return e_i, e_q


@dataclass
class KStats:
    """Running means of one span reduced for the comparisons with K. Only a
    filled span is below or above a threshold, and the bin flags need the
    loaded bit alone."""
    x4: int = 0
    y: int = 0
    loaded: bool = False
    filled: bool = False

    def below(self, kappa):
        return self.filled and (self.x4 << 16) < kappa * self.y

    def above(self, kappa):
        return self.filled and (self.x4 << 16) > kappa * self.y

    def at_least(self, kappa):
        return self.loaded and (self.x4 << 16) >= kappa * self.y


def k_stats(a2, a4, shift, loaded, filled):
    x2 = min(a2 >> (shift + 7), 65535)
    return KStats(a4 >> shift, x2 * x2, loaded, loaded and filled)


def running_mean(acc, value, shift, loaded):
    if not loaded or shift == 0:
        return value << shift
    return acc - ((acc + (1 << (shift - 1))) >> shift) + value


def lms_dd_error(a, b, za, zb, theta, qam64):
    limit = 7 if qam64 else 3
    d_i, d_q = decide(za, limit), decide(zb, limit)
    cosine, sine = cos_sin(theta)
    re = d_i * cosine - d_q * sine
    im = d_i * sine + d_q * cosine
    e_i = saturate((re + 16 - 32 * a) >> 5, SOFT_W)
    e_q = saturate((im + 16 - 32 * b) >> 5, SOFT_W)
    return e_i, e_q


def guard_direction(tap_c, tap_d, thresh):
    energy = tap_c * tap_c + tap_d * tap_d
    offset = np.arange(TAPS, dtype=np.int64) - CENTRE
    n = int(np.sum(offset * energy))
    w = int(np.sum(energy))
    if 64 * n > thresh * w:
        return 1
    if 64 * n < -thresh * w:
        return -1
    return 0


def clamp_lms(config, d_lms=D_LMS):
    config = replace(config)
    config.step_k = min(max(config.step_k, 6), 16)
    config.guard_holdoff = max(config.guard_holdoff, d_lms)
    return config


# TAP BANK
@dataclass
class BankView:
    """Active bank after the events of one cycle."""
    active: int
    acc_i: np.ndarray
    acc_q: np.ndarray
    p: int


class TapBank:
    def __init__(self):
        self.reset()

    def reset(self):
        self.acc_i = np.zeros((2, TAPS), dtype=np.int64)
        self.acc_q = np.zeros((2, TAPS), dtype=np.int64)
        self.acc_i[:, CENTRE] = SPIKE
        self.p = [0, 0]
        self.active = 0
        self.snapshot = [0] * 32
        self.armed = True

    def view(self):
        bank = self.active
        return BankView(bank, self.acc_i[bank].copy(), self.acc_q[bank].copy(), self.p[bank])

    def bank_words(self, bank):
        words = []
        for tap in range(TAPS):
            low = int(self.acc_i[bank, tap] >> 12) & 0xFFFF
            high = int(self.acc_q[bank, tap] >> 12) & 0xFFFF
            words.append(high << 16 | low)
        words.append(self.p[bank])
        return words + [0] * 6

    def step(self, rst_n, apply, bank_sel, shift, update, write, snap_req, soft_rst=0):
        """Events of one cycle in the order of the notes; returns the flags."""
        events = {"swap": 0, "shift": 0, "slip": 0, "sat": 0, "update": 0, "snap": 0}
        if not rst_n:
            self.reset()
            return events
        if soft_rst:
            shift, update = 0, None
        start = self.active
        if apply and bank_sel != self.active:
            self.active ^= 1
            events["swap"] = 1
        elif shift:
            bank = self.active
            for acc in (self.acc_i, self.acc_q):
                row = acc[bank].copy()
                if shift > 0:
                    acc[bank, :-1] = row[1:]
                    acc[bank, -1] = 0
                else:
                    acc[bank, 1:] = row[:-1]
                    acc[bank, 0] = 0
            new_p = self.p[bank] - shift
            events["shift"] = shift
            events["slip"] = int(new_p in (-1, 2))
            self.p[bank] = new_p % 2
        elif update is not None and update["bank"] == self.active:
            bank = self.active
            limit = 1 << (TAP_ACC_W - 1)
            sums_i = self.acc_i[bank] + update["delta_i"]
            sums_q = self.acc_q[bank] + update["delta_q"]
            over = np.any((sums_i < -limit) | (sums_i >= limit) |
                          (sums_q < -limit) | (sums_q >= limit))
            events["sat"] = int(over)
            events["update"] = 1
            self.acc_i[bank] = np.clip(sums_i, -limit, limit - 1)
            self.acc_q[bank] = np.clip(sums_q, -limit, limit - 1)
        if write is not None and write.bank != start and write.index <= TAP_INDEX_P:
            value_i = write.wdata & 0xFFFF
            value_q = write.wdata >> 16 & 0xFFFF
            if write.index == TAP_INDEX_P:
                self.p[write.bank] = write.wdata & 1
            else:
                self.acc_i[write.bank, write.index] = (value_i - ((value_i & 0x8000) << 1)) << 12
                self.acc_q[write.bank, write.index] = (value_q - ((value_q & 0x8000) << 1)) << 12
        if snap_req and self.armed:
            self.snapshot = self.bank_words(self.active)
            self.armed = False
            events["snap"] = 1
        if not snap_req:
            self.armed = True
        return events


# OUTPUTS
@dataclass
class FfeOut:
    valid: int = 0
    apply: int = 0
    y_i: np.ndarray = None
    y_q: np.ndarray = None
    swap: int = 0
    slip: int = 0
    p: int = 0
    block: int = None


@dataclass
class CprOut:
    valid: int = 0
    apply: int = 0
    z_i: np.ndarray = None
    z_q: np.ndarray = None
    y_i: np.ndarray = None
    y_q: np.ndarray = None
    theta: int = 0
    swap: int = 0
    slip: int = 0
    qam64: int = 0
    block: int = None


@dataclass
class MseOut:
    valid: int = 0
    apply: int = 0
    mse: int = 0xFFFF
    snr_db: int = 0
    noise_scale: int = 820


@dataclass
class DemapOut:
    valid: int = 0
    apply: int = 0
    llr: int = 0
    qam64: int = 0
    swap: int = 0
    slip: int = 0
    block: int = None
    values: np.ndarray = None


@dataclass
class LmsOut:
    dd_mode: int = 0
    mode_change: int = 0
    slip: int = 0
    shift_valid: int = 0
    shift_dir: int = 0
    upd_valid: int = 0
    apply: int = 0
    upd_bank: int = 0
    upd_delta_i: np.ndarray = None
    upd_delta_q: np.ndarray = None
    z2_mean: int = 0
    z4_mean: int = 0
    mode_hold: int = 0
    cm_stage: int = 0


@dataclass
class BankOut:
    active_bank: int = 0
    acc_i: np.ndarray = None
    acc_q: np.ndarray = None
    tap_sat: int = 0
    snap_done: int = 0


@dataclass
class EqOut:
    ffe: FfeOut = field(default_factory=FfeOut)
    cpr: CprOut = field(default_factory=CprOut)
    mse: MseOut = field(default_factory=MseOut)
    demap: DemapOut = field(default_factory=DemapOut)
    lms: LmsOut = field(default_factory=LmsOut)
    bank: BankOut = field(default_factory=BankOut)


# MODEL
class Equalizer:
    """Units 7 to 9 of the 2-sps top. Each step takes the inputs of one cycle
    and returns what the units drive in the next. A block is named by the
    cycle in which it is at the FFE input."""

    KEEP = 64  # cycles of history kept

    def __init__(self, lanes, kernel=None):
        self.lanes = lanes
        self.symbols = lanes // 2
        self.err_symbols = lanes // 14
        self.kernel = kernel  # Volterra kernel of a VOLTERRA build
        self.ffe_latency = kernel.ffe_latency if kernel else FFE_LATENCY
        self.d_lms = kernel.d_lms if kernel else D_LMS
        self.hist = -(-24 // lanes)
        self.recip = (2 ** 17 + self.symbols) // (2 * self.symbols)
        self.spans = {order: (span_shift(LONG_SPAN, self.symbols) + order * E64,
                              span_shift(SHORT_SPAN, self.symbols) + order * E64)
                      for order in (0, 1)}  # NL, NS by QAM64
        self.rd_extra = max(span_shift(70, lanes), 0)  # RD step slowed by 4 at 14 lanes, 0 at 140
        self.ring_shift = span_shift(RING_POWER_SPAN, self.symbols)
        self.offset_shift = span_shift(OFFSET_SPAN, self.err_symbols)
        self.offset_delay = RING_OFFSET_DELAY_AVERAGED if self.offset_shift else RING_OFFSET_DELAY
        self.cycle = 0
        self.bank = TapBank()
        self.resets = {}  # cycle: (hard, any)
        self.x_log = {}
        self.views = {}
        self.bank_events = {}
        self.ffe_blocks = {}
        self.cpr_blocks = {}
        self.demap_blocks = {}
        self.cpr_updates = {}
        self.mse_updates = {}
        self.mf_log = {}
        self.gradients = {}
        self.power_log = {}
        self.shift_log = {}
        self.ms = {}
        self.mode_log = {}
        self.hold_log = {}  # cycle: H as held
        self.stage_log = {}  # cycle: constant-modulus stage flag as held
        self.stage_changes = []  # (cycle, new flag) of every stage change by K
        self.means_log = {}  # cycle: (A2L, A4L, A2S, A4S), loaded, order, fill count as held
        self.offset_loads = {}
        self.statistics = {"updates": 0, "shifts": 0, "slips": 0, "mode_changes": 0,
                           "saturations": 0, "swaps": 0, "dd_blocks": 0, "rd_blocks": 0,
                           "frozen": 0, "suppressed": 0, "held": 0, "cancelled": 0, "upper_rail": 0,
                           "lower_rail": 0, "mse_k_changes": 0, "mode_held_blocks": 0,
                           "stage_changes": 0, "cm_blocks": 0}
        self.statistics.update({f"{reason}_changes": 0 for reason in MODE_REASONS})
        self.events = []  # (cycle, text) of notable events
        self.mode_reasons = []  # (cycle, reason) of every mode change
        self.zc_blocks = 0  # valid blocks on i_zc
        self.change_blocks = {}  # cycle of a mode change: its valid block number
        self.mode_change = 0
        self.decision = 0
        self._reset_state(hard=True)
        self.current = self._initial_outputs()

    def _reset_state(self, hard):
        self.cpr_acc = 0
        self.cpr_int = 0
        self.mf = MF_MAX
        self.mse_order = 0
        self.mode = 0
        self.m = 0
        self.power = 0
        self.power_loaded = False
        self.running = 0
        self.running_loaded = False
        self._clear_means()
        self.mode_hold = 0
        self.cm_stage = 1  # 64-QAM RD mode starts in the constant-modulus stage
        self.ring_offset = 0
        self.ring_sums = [0, 0]
        self.ring_power = 0
        self.ring_power_loaded = False
        self.hold = 0
        self.reset_hold = 0 if hard else RESET_HOLD
        if hard:
            self.cpr_active = CprConfig()
            self.cpr_qam64 = 0
            self.mse_active = MseConfig()
            self.mse_qam64 = 0
            self.demap_active = DemapConfig()
            self.lms_active = clamp_lms(LmsConfig(), self.d_lms)
            self.lms_qam64 = 0
            self.flag_swap = 0
            self.flag_slip = 0

    def _clear_means(self):
        self.means = [0, 0, 0, 0]  # A2L, A4L, A2S, A4S
        self.means_loaded = False
        self.means_order = 0  # QAM64 of the block that loaded them
        self.fill = 0

    @property
    def long_shift(self):
        """NL of the order of the running means."""
        return self.spans[self.means_order][0]

    @property
    def short_shift(self):
        return self.spans[self.means_order][1]

    def _initial_outputs(self):
        view = self.bank.view()
        out = EqOut()
        out.bank = BankOut(view.active, view.acc_i, view.acc_q, 0, 0)
        out.lms = LmsOut()
        snr, ns = mse_outputs(MF_MAX, 0)
        out.mse = MseOut(0, 0, 0xFFFF, snr, ns)
        return out

    # HISTORY
    def quiet(self, first, last, hard_only=False):
        """True when no reset (or no i_rst_n) was seen in cycles first..last."""
        for cycle in range(first, last + 1):
            hard, any_reset = self.resets.get(cycle, (True, True))
            if (hard if hard_only else any_reset):
                return False
        return True

    def x_valid_run(self, first, last):
        return all(self.x_log.get(cycle, (0,))[0] for cycle in range(first, last + 1))

    def extended(self, block):
        """The 24 samples before ``block`` followed by the block."""
        parts_i, parts_q = [], []
        for cycle in range(block - self.hist, block + 1):
            entry = self.x_log.get(cycle)
            if entry is None or entry[2] is None:
                zeros = np.zeros(self.lanes, dtype=np.int64)
                parts_i.append(zeros)
                parts_q.append(zeros)
            else:
                parts_i.append(entry[2])
                parts_q.append(entry[3])
        ext_i = np.concatenate(parts_i)[-(self.lanes + 24):]
        ext_q = np.concatenate(parts_q)[-(self.lanes + 24):]
        return ext_i, ext_q

    def swap_seen(self, cycle):
        """Change of o_active_bank seen by the LMS in ``cycle``."""
        now = self.views.get(cycle - 1)
        before = self.views.get(cycle - 2)
        if now is None or before is None:
            return False
        return now.active != before.active

    # STEP
    def present(self, soft_rst):
        """Outputs of the current cycle once its i_soft_rst is known: the
        LMS engine gates o_shift_valid with it."""
        cur = self.current
        if soft_rst and cur.lms.shift_valid:
            cur.lms.shift_valid = 0
            self.shift_log[self.cycle] = 0
            self.statistics["cancelled"] += 1
            self.events.append((self.cycle, "guard shift cancelled by the soft reset"))
        return cur

    def step(self, cyc):
        c = self.cycle
        hard = not cyc.rst_n
        any_reset = hard or bool(cyc.soft_rst)
        self.resets[c] = (hard, any_reset)
        cur = self.present(cyc.soft_rst)
        pending = cyc.pending if cyc.pending is not None else EqConfig()
        hold_now = self.reset_hold

        # TAP BANK EVENTS
        shift = 0
        if cur.lms.shift_valid:
            shift = -1 if cur.lms.shift_dir else 1
        update = None
        if cur.lms.upd_valid:
            update = {"bank": cur.lms.upd_bank, "delta_i": cur.lms.upd_delta_i,
                      "delta_q": cur.lms.upd_delta_q}
        start = self.bank.active
        events = self.bank.step(cyc.rst_n, cyc.x_apply, pending.ffe.bank_sel, shift,
                                update, cyc.tap_write, cyc.snap_req, cyc.soft_rst)
        self.bank_events[c] = events
        view = self.bank.view()
        self.views[c] = view
        if self.kernel is not None:
            self.kernel.bank_step(c, cyc.rst_n, events, start, view.active)
        if events["swap"]:
            self.statistics["swaps"] += 1
            self.events.append((c, f"bank swap to {view.active}"))
        if events["shift"]:
            self.statistics["shifts"] += 1
            self.events.append((c, f"guard shift s={events['shift']:+d} p'={view.p}"
                                   f"{' slip' if events['slip'] else ''}"))
        if events["slip"]:
            self.statistics["slips"] += 1
        if events["sat"]:
            self.statistics["saturations"] += 1
            limit = 1 << (TAP_ACC_W - 1)
            for acc in (view.acc_i, view.acc_q):
                self.statistics["upper_rail"] += int(np.any(acc == limit - 1))
                self.statistics["lower_rail"] += int(np.any(acc == -limit))
        if events["update"]:
            self.statistics["updates"] += 1

        # FFE INPUT
        x_i = None if cyc.x_i is None else np.asarray(cyc.x_i, dtype=np.int64)
        x_q = None if cyc.x_q is None else np.asarray(cyc.x_q, dtype=np.int64)
        self.x_log[c] = (int(bool(cyc.x_valid) and not any_reset), int(bool(cyc.x_apply)), x_i, x_q)
        candidate = (self.x_log[c][0] and self.x_valid_run(c - self.hist, c)
                     and self.quiet(c - self.hist, c))
        block = {"candidate": candidate, "apply": int(bool(cyc.x_apply) and not hard),
                 "p": view.p, "bank": view.active, "swap": events["swap"],
                 "slip": events["slip"], "y_i": None, "y_q": None}
        kernel = None
        if self.kernel is not None:
            kernel = self.kernel.ffe_block(self, c, view, candidate, block["apply"], any_reset,
                                           hard)
        if candidate:
            ext_i, ext_q = self.extended(c)
            block["y_i"], block["y_q"] = ffe_block(ext_i, ext_q, tap_words(view.acc_i),
                                                   tap_words(view.acc_q), view.p, self.symbols,
                                                   kernel)
        self.ffe_blocks[c] = block

        # LMS ERROR COUNTER
        if cur.ffe.valid:
            self.ms[cur.ffe.block] = self.m
        if any_reset:
            self.m = 0
        elif cur.ffe.valid:
            self.m = (self.m + 1) % 7

        # PHASE TRACKER INPUT
        self._cpr_input(c, cur, pending, any_reset)

        # MSE AND DEMAPPER INPUT
        self._mse_demap_input(c, cur, pending)

        # LMS
        self._lms_block(c, cur, pending, any_reset)
        self._guard(c, cur, pending, any_reset, hold_now)

        # POWER ESTIMATE
        if any_reset:
            self.power_loaded = False
        elif cyc.x_valid and x_i is not None:
            lanes = list(POWER_LANES)
            w = int(np.sum(x_i[lanes] ** 2 + x_q[lanes] ** 2))
            if self.power_loaded:
                self.power = self.power - ((self.power + 16) >> 5) + w
            else:
                self.power = 32 * w
                self.power_loaded = True
        self.power_log[c] = (self.power, self.power_loaded)

        # LOOP STATE AT THE EDGE
        self.mf_log[c] = (self.mf, self.mse_order)
        loop = self.cpr_updates.pop(c, None)
        if loop is not None and loop["valid"] and self.quiet(loop["block"], c):
            self.cpr_acc = (self.cpr_acc + loop["p"] + self.cpr_int) & 0xFFFFFFFF
            self.cpr_int = saturate(self.cpr_int + loop["i"], CPR_INTEGRATOR_W)
        average = self.mse_updates.pop(c, None)
        mse_valid = 0
        if average is not None and average["valid"] and self.quiet(average["block"], c):
            delta = (average["m"] << 16) - self.mf
            self.mf = self.mf + rsh(delta, average["shift"])
            self.mse_order = average["order"]
            mse_valid = 1
        load = self.offset_loads.pop(c, None)
        if load is not None and self.quiet(load[0] + 1, c):
            shift = self.offset_shift
            self.ring_sums = [acc - ((acc + (1 << shift >> 1)) >> shift) + value if shift else value
                              for acc, value in zip(self.ring_sums, load[1])]
            self.ring_offset = ring_offset(*self.ring_sums)
        if any_reset:
            self._reset_state(hard)
            if self.kernel is not None:
                self.kernel.reset_edge(any_reset, hard)
        if hard:
            self.bank_events[c] = {"swap": 0, "shift": 0, "slip": 0, "sat": 0, "update": 0,
                                   "snap": 0}

        self.current = self._outputs(c, mse_valid, hard)
        self.cycle = c + 1
        self._trim(c)
        return self.current

    def _cpr_input(self, c, cur, pending, any_reset):
        ffe = cur.ffe
        if ffe.apply:
            self.cpr_active = replace(pending.cpr)
            self.cpr_qam64 = pending.demap.qam64
        theta = ((self.cpr_acc + (1 << 19)) >> 20) & 0xFFF
        dd_mode = cur.lms.dd_mode
        entry = {"valid": ffe.valid, "apply": ffe.apply, "theta": theta, "swap": ffe.swap,
                 "slip": ffe.slip, "qam64": self.cpr_qam64, "block": ffe.block,
                 "y_i": ffe.y_i, "y_q": ffe.y_q, "z_i": None, "z_q": None, "dd": dd_mode}
        if ffe.valid:
            z_i, z_q = cpr_rotate(ffe.y_i, ffe.y_q, theta)
            entry["z_i"], entry["z_q"] = z_i, z_q
            error = cpr_detector(z_i, z_q, dd_mode, self.cpr_qam64)
            if dd_mode:
                gain_shift = 0 if self.cpr_qam64 else 2
            else:
                gain_shift = 3
            v = (error << gain_shift) * self.recip
            self.cpr_updates[c + CPR_LOOP_DELAY - 1] = {
                "valid": 1, "block": c, "p": rsh(v, self.cpr_active.kp_shift),
                "i": rsh(v, self.cpr_active.ki_shift)}
        self.cpr_blocks[c] = entry

    def _mse_demap_input(self, c, cur, pending):
        cpr = cur.cpr
        if cpr.apply:
            self.mse_active = replace(pending.mse)
            self.mse_qam64 = pending.demap.qam64
            self.demap_active = replace(pending.demap)
        entry = {"valid": cpr.valid, "apply": cpr.apply, "swap": cpr.swap, "slip": cpr.slip,
                 "qam64": self.demap_active.qam64, "block": cpr.block, "llr": 0,
                 "values": None}
        if cpr.valid:
            m = mse_block(cpr.z_i, cpr.z_q, self.mse_qam64, self.symbols)
            self.mse_updates[c + MSE_LATENCY - 1] = {
                "valid": 1, "block": c, "m": m, "shift": self.mse_active.avg_shift,
                "order": self.mse_qam64}
            entry["llr"], entry["values"] = demap_block(
                cpr.z_i, cpr.z_q, self.demap_active.qam64, self.demap_active.rotation,
                cur.mse.noise_scale)
        self.demap_blocks[c] = entry

    def k_view(self, c):
        """Long and short K statistics from the running means held in cycle c."""
        entry = self.means_log.get(c)
        if entry is None:
            return KStats(), KStats()
        (a2l, a4l, a2s, a4s), loaded, order, fill = entry
        long_shift, short_shift = self.spans[order]
        return (k_stats(a2l, a4l, long_shift, loaded, fill >= 1 << long_shift),
                k_stats(a2s, a4s, short_shift, loaded, fill >= 1 << short_shift))

    def _lms_block(self, c, cur, pending, any_reset):
        zc = cur.cpr
        before = self.lms_active
        order_change = False
        if zc.apply:
            self.lms_active = clamp_lms(pending.lms, self.d_lms)
            if self.kernel is not None:
                self.kernel.take_settings()
            order_change = pending.demap.qam64 != self.lms_qam64
            self.lms_qam64 = pending.demap.qam64
        settings = self.lms_active
        automatic = settings.force_mode not in (FORCE_RD, FORCE_DD)
        returning = bool(zc.apply) and automatic and before.force_mode in (FORCE_RD, FORCE_DD)
        mode = self.mode
        cm = self.cm_stage
        self.mode_log[c] = mode
        self.hold_log[c] = self.mode_hold
        self.stage_log[c] = cm
        self.means_log[c] = (tuple(self.means), self.means_loaded, self.means_order, self.fill)
        self.mode_change = 0
        held = self.mode_hold != 0 or returning
        hold_load = 1 << self.spans[self.lms_qam64][1]

        # The order change clears the means in the tagged cycle, valid or not
        if order_change:
            self._clear_means()
        stage_restart = order_change or returning
        if zc.valid and not any_reset:
            u = zc.block
            self.zc_blocks += 1
            power_n = block_power(zc.y_i, zc.y_q, self.symbols)
            self.ring_power = running_mean(self.ring_power, power_n, self.ring_shift,
                                           self.ring_power_loaded)
            self.ring_power_loaded = True
            power_r = self.ring_power >> self.ring_shift
            long_k, short_k = self.k_view(c - MEANS_DELAY)
            k_bin = int(long_k.at_least(LMS_K_BIN[zc.qam64]))
            block_cm = int(cm and zc.qam64)
            self.statistics["dd_blocks" if mode else "rd_blocks"] += 1
            self.statistics["cm_blocks"] += int(block_cm and not mode)
            self.statistics["mode_held_blocks"] += int(held)
            self.gradients[u] = self._gradient(u, zc, mode, settings, c, power_r, k_bin, block_cm)
            self.gradients[u]["held"] = int(self.reset_hold != 0)
            if u in self.ms:
                j = 7 * np.arange(self.err_symbols) + self.ms[u]
                self.offset_loads[c + self.offset_delay] = (
                    c, ring_sums(zc.y_i[j], zc.y_q[j], zc.qam64, power_r, block_cm))

            # Window test on W before this block's own update
            es = LMS_ES[zc.qam64]
            below = self.running_loaded and self.running < (settings.power_low * es << 12)
            entry_level = ENTRY_SCALE * settings.power_low * es << 12
            entry = (self.running_loaded and (self.running << ENTRY_SHIFT) >= entry_level
                     and self.running <= (settings.power_high * es << 12))
            if zc.qam64:
                k_enter, k_exit = settings.k64_enter, settings.k64_exit
                mse_enter, mse_exit = settings.mse64_enter, settings.mse64_exit
            else:
                k_enter, k_exit = settings.k16_enter, settings.k16_exit
                mse_enter, mse_exit = settings.mse_enter, settings.mse_exit

            # SWITCH RULE
            reason = "forced"
            if settings.force_mode == FORCE_RD:
                new_mode = 0
            elif settings.force_mode == FORCE_DD:
                new_mode = 1
            elif mode == 0:
                # An entry passes all three tests and is logged under the MSE
                reason = "mse"
                new_mode = int(not held and not block_cm and cur.mse.mse < mse_enter
                               and short_k.below(k_enter) and entry)
            else:
                leave_mse = not held and cur.mse.mse > mse_exit
                leave_k = not held and long_k.above(k_exit) and short_k.above(k_enter)
                reason = "power" if below else "mse" if leave_mse else "k"
                new_mode = int(not (below or leave_mse or leave_k))

            # RUNNING POWER
            if self.running_loaded:
                self.running = self.running - ((self.running + (1 << (RUNNING_SHIFT - 1)))
                                               >> RUNNING_SHIFT) + power_n
            else:
                self.running = power_n << RUNNING_SHIFT
                self.running_loaded = True

            # RUNNING MEANS
            if not self.means_loaded:
                self.means_order = self.lms_qam64
            long_shift, short_shift = self.spans[self.means_order]
            fourth = block_fourth(zc.y_i, zc.y_q, self.symbols, zc.qam64)
            shifts = (long_shift, long_shift, short_shift, short_shift)
            values = (power_n, fourth, power_n, fourth)
            self.means = [running_mean(acc, value, shift, self.means_loaded)
                          for acc, value, shift in zip(self.means, values, shifts)]
            self.means_loaded = True
            self.fill = min(self.fill + 1, 1 << long_shift)

            if self.reset_hold:
                self.reset_hold -= 1

            # RADIUS-DIRECTED STAGE
            # A 64-QAM RD block that keeps its mode, forced or automatic,
            # changes the stage by the short-span K outside a hold. Means
            # still of 16-QAM after an order change take no decision.
            held_means = self.means_log.get(c - MEANS_DELAY)
            means_qam64 = held_means is not None and held_means[2] == 1
            new_cm = cm
            if new_mode == 0 and mode == 1 or stage_restart:
                new_cm = 1
            elif new_mode == 0 and mode == 0 and zc.qam64 and means_qam64 and not held:
                if cm and short_k.below(settings.cm64_stage):
                    new_cm = 0
                elif not cm and short_k.above(settings.cm64_stage):
                    new_cm = 1
            stage_change = new_mode == mode and not stage_restart and new_cm != cm

            # MODE HOLD
            if new_mode != mode and automatic:
                self.mode_hold = hold_load
            elif returning or stage_change:
                self.mode_hold = hold_load
            elif self.mode_hold:
                self.mode_hold -= 1

            self.cm_stage = new_cm
            if stage_change:
                self.statistics["stage_changes"] += 1
                self.stage_changes.append((c, new_cm))
                self.events.append((c, f"LMS stage {'CM' if new_cm else 'ring'} by K"))

            if new_mode != mode:
                self.mode = new_mode
                self.mode_change = 1
                self.statistics["mode_changes"] += 1
                self.statistics[f"{reason}_changes"] += 1
                self.statistics["mse_k_changes"] += int(reason in ("mse", "k"))
                self.mode_reasons.append((c, reason))
                self.change_blocks[c] = self.zc_blocks
                self.events.append((c, f"LMS mode {'DD' if new_mode else 'RD'} by {reason}"))
        else:
            if returning:
                self.mode_hold = hold_load
            if stage_restart:
                self.cm_stage = 1

    def mse_k_gaps(self):
        """Valid blocks from each automatic change to the next one by the
        MSE or K."""
        gaps = []
        last = None
        for cycle, reason in self.mode_reasons:
            block = self.change_blocks[cycle]
            if last is not None and reason in ("mse", "k"):
                gaps.append(block - last)
            if reason != "forced":
                last = block
        return gaps

    def _gradient(self, u, zc, mode, settings, c, power_n, k_bin, cm=0):
        ffe = self.ffe_blocks.get(u)
        result = {"valid": 0, "block": u}
        if ffe is None or not ffe["candidate"] or u not in self.ms:
            return result
        m = self.ms[u]
        j = 7 * np.arange(self.err_symbols) + m
        a, b = zc.y_i[j], zc.y_q[j]
        qam64 = zc.qam64
        if mode:
            e_i, e_q = lms_dd_error(a, b, zc.z_i[j], zc.z_q[j], zc.theta, qam64)
        else:
            e_i, e_q = lms_rd_error(a, b, qam64, power_n, self.ring_offset, cm)
        ext_i, ext_q = self.extended(u)
        index = 2 * j[:, None] + ffe["p"] - np.arange(TAPS)[None, :] + 24
        xi, xq = ext_i[index], ext_q[index]
        g_i = np.sum(e_i[:, None] * xi + e_q[:, None] * xq, axis=0)
        g_q = np.sum(e_q[:, None] * xi - e_i[:, None] * xq, axis=0)

        power, loaded = self.power_log.get(u + self.d_lms - 10, (0, False))
        power_n = self.err_symbols * max(power, 1 << 15)
        lead = power_n.bit_length() - 1
        index_r = (power_n >> (lead - 6)) - 64
        if mode:
            gain = LMS_GAIN_DD
        elif cm:
            gain = LMS_GAIN_CM[k_bin]
        else:
            gain = LMS_GAIN_RD[qam64][k_bin]
        factor = (LMS_RECIP[index_r] * gain + 512) >> 10
        step_k = settings.step_k if mode else max(settings.step_k, LMS_RD_STEP_MIN) + self.rd_extra
        if cm and not mode:
            step_k -= LMS_CM_STEP
        shift = lead + step_k - 17
        g_i = (g_i * factor + (1 << (shift - 1))) >> shift
        g_q = (g_q * factor + (1 << (shift - 1))) >> shift
        kernel = None
        if self.kernel is not None:
            kernel = self.kernel.gradient(self, u, j, e_i, e_q, mode, LMS_RECIP[index_r], lead)
        return {"valid": 1, "block": u, "kernel": kernel,
                "g_i": g_i, "g_q": g_q, "bank": ffe["bank"],
                "freeze": settings.freeze, "leak": settings.leak_shift, "mode": mode,
                "power": power, "loaded": loaded, "e_i": e_i, "e_q": e_q, "m": m,
                "power_n": power_n}

    def _guard(self, c, cur, pending, any_reset, hold_now):
        settings = self.lms_active
        seen = self.swap_seen(c)
        tap_view = self.views.get(c + 1 - GUARD_LATENCY)
        decided = 0
        if (settings.guard_en and self.hold == 0 and hold_now == 0 and not seen
                and not any_reset
                and tap_view is not None and self.quiet(c - 5, c - 1)):
            decided = guard_direction(tap_words(tap_view.acc_i), tap_words(tap_view.acc_q),
                                      settings.guard_thresh)
        if any_reset:
            self.hold = 0
        elif decided or seen:
            self.hold = settings.guard_holdoff
        else:
            self.hold = max(self.hold - 1, 0)
        self.decision = decided

    def _outputs(self, c, mse_valid, hard):
        nxt = c + 1
        out = EqOut()

        # TAP BANK
        view = self.views[c]
        events = self.bank_events[c]
        snap_done = self.bank_events.get(c - 1, {}).get("snap", 0) and self.quiet(c, c, True)
        out.bank = BankOut(view.active, view.acc_i, view.acc_q, events["sat"], int(snap_done))

        # FFE
        b = nxt - self.ffe_latency
        block = self.ffe_blocks.get(b)
        ffe = FfeOut(block=b)
        if block is not None:
            if self.quiet(b, c, True):
                self.flag_swap |= block["swap"]
                self.flag_slip |= block["slip"]
            valid = block["candidate"] and self.quiet(b - self.hist, c)
            ffe.apply = int(block["apply"] and self.quiet(b, c, True))
            ffe.p = block["p"]
            if valid:
                ffe.valid = 1
                ffe.y_i, ffe.y_q = block["y_i"], block["y_q"]
                ffe.swap, ffe.slip = self.flag_swap, self.flag_slip
                self.flag_swap = self.flag_slip = 0
        if hard:
            self.flag_swap = self.flag_slip = 0
        out.ffe = ffe

        # PHASE TRACKER
        n = nxt - CPR_LATENCY
        entry = self.cpr_blocks.get(n)
        cpr = CprOut(block=None)
        if entry is not None:
            cpr.valid = int(bool(entry["valid"]) and self.quiet(n, c))
            cpr.apply = int(bool(entry["apply"]) and self.quiet(n, c, True))
            cpr.theta = entry["theta"] if self.quiet(n, c, True) else 0
            cpr.z_i, cpr.z_q = entry["z_i"], entry["z_q"]
            cpr.y_i, cpr.y_q = entry["y_i"], entry["y_q"]
            cpr.swap, cpr.slip = entry["swap"], entry["slip"]
            cpr.qam64, cpr.block = entry["qam64"], entry["block"]
        out.cpr = cpr

        # MSE
        mse = MseOut()
        mse.valid = mse_valid
        source = self.demap_blocks.get(nxt - MSE_LATENCY)
        mse.apply = int(source is not None and bool(source["apply"])
                        and self.quiet(nxt - MSE_LATENCY, c, True))
        mse.mse = (self.mf + (1 << 15)) >> 16
        older = self.mf_log.get(nxt - MSE_OUT_DELAY)
        if older is None or not self.quiet(nxt - MSE_OUT_DELAY, c):
            mse.snr_db, mse.noise_scale = mse_outputs(MF_MAX, 0)
        else:
            mse.snr_db, mse.noise_scale = mse_outputs(*older)
        out.mse = mse

        # DEMAPPER
        n = nxt - DEMAP_LATENCY
        entry = self.demap_blocks.get(n)
        demap = DemapOut()
        if entry is not None:
            demap.valid = int(bool(entry["valid"]) and self.quiet(n, c))
            demap.apply = int(bool(entry["apply"]) and self.quiet(n, c, True))
            demap.llr, demap.values = entry["llr"], entry["values"]
            demap.qam64, demap.swap, demap.slip = entry["qam64"], entry["swap"], entry["slip"]
            demap.block = entry["block"]
        out.demap = demap

        # LMS
        lms = LmsOut(dd_mode=self.mode, mode_change=self.mode_change,
                     mode_hold=int(self.mode_hold != 0),
                     cm_stage=int(self.cm_stage and self.lms_qam64 and not self.mode))
        lms.z2_mean = self.means[0] >> self.long_shift
        lms.z4_mean = self.means[1] >> (self.long_shift - 6)
        lms.slip = self.bank_events.get(c - 1, {}).get("slip", 0) if self.quiet(c - 1, c, True) else 0
        if self.decision and not self.swap_seen(nxt):
            lms.shift_valid = 1
            lms.shift_dir = int(self.decision < 0)
        self.shift_log[nxt] = lms.shift_valid
        u = nxt - self.d_lms

        # The tag leaves with the update port, six cycles after the tracker
        tagged = self.cpr_blocks.get(nxt - self.d_lms + self.ffe_latency)
        lms.apply = int(tagged is not None and bool(tagged["apply"])
                        and self.quiet(nxt - self.d_lms + self.ffe_latency, c, True))
        gradient = self.gradients.get(u)
        if gradient is not None and gradient["valid"]:
            # A decision leaving in cycle u + D_LMS suppresses the write too,
            # also when a swap cancels it there
            shifted = (any(self.shift_log.get(t, 0) for t in range(u + 1, u + self.d_lms))
                       or bool(self.decision))
            if not self.quiet(u - self.hist, c):
                pass
            elif gradient["freeze"] or gradient["held"]:
                self.statistics["frozen" if gradient["freeze"] else "held"] += 1
            elif shifted:
                self.statistics["suppressed"] += 1
            else:
                leak_view = self.views[c - 1] if (c - 1) in self.views else view
                delta_i, delta_q = gradient["g_i"], gradient["g_q"]
                if gradient["leak"]:
                    delta_i = delta_i - rsh(leak_view.acc_i, gradient["leak"])
                    delta_q = delta_q - rsh(leak_view.acc_q, gradient["leak"])
                lms.upd_valid = 1
                lms.upd_bank = gradient["bank"]
                lms.upd_delta_i = saturate(delta_i, TAP_ACC_W)
                lms.upd_delta_q = saturate(delta_q, TAP_ACC_W)
                if self.kernel is not None:
                    self.kernel.port_update(nxt, c, gradient, gradient["bank"])
        out.lms = lms
        return out

    def _trim(self, c):
        old = c - self.KEEP
        for log in (self.resets, self.x_log, self.views, self.bank_events, self.ffe_blocks,
                    self.cpr_blocks, self.demap_blocks, self.mf_log, self.gradients,
                    self.power_log, self.shift_log, self.ms, self.mode_log, self.hold_log,
                    self.means_log, self.offset_loads):
            for key in [key for key in log if key < old]:
                del log[key]

    # FIRMWARE VIEW
    def snapshot_word(self, index):
        return self.bank.snapshot[index & 31]

    def active_bank(self):
        return self.bank.active

    def bank_word(self, bank, index):
        return self.bank.bank_words(bank)[index]
