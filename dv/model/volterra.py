from dataclasses import dataclass

import numpy as np

from model.fixed import saturate
from model.recon import sincos
from model.regs import KERNEL_CTRL

# TERMS
LAGS = 5
TERMS = tuple((a, a + d) for d in range(LAGS) for a in range(-2, 3 - d))
TERM_COUNT = len(TERMS)
LAG_BASE = (0, 5, 9, 12, 14)
TERM_LAG = np.array([b - a for a, b in TERMS], dtype=np.int64)
TERM_LATER = np.array([b for _, b in TERMS], dtype=np.int64)
HISTORY = 24  # samples before the block in the FFE window

# ARITHMETIC
MEAN_LANES = (4, 7, 10, 13)
MEAN_SHIFT = 6
MEAN_LAG = 3  # block u uses the means after the counted blocks up to u - 3
COUNT_DELAY = 4  # block u counts at the edge that ends cycle u + 4
TERM_W = 12
COEF_W = 12
COEF_ACC_W = 28
SUM_W = 10
SUM_SHIFT = 10
TRIG_W = 10  # C and S, 1.0 is 256
ROTATION_SHIFT = 8
PHASE_BITS = 32
PHASE_MASK = (1 << PHASE_BITS) - 1

# BUILD CONSTANTS
D_LMS = 20
FFE_LATENCY = 10
STEP_MIN = 6
STEP_MAX = 16
BV_HALVES = 1  # Bv = 1/2


@dataclass
class KernelConfig:
    enable: int = 1
    freeze: int = 0
    step: int = 8


# TERM FUNCTIONS
def lag_products(ext_i, ext_q):
    """q_d[n] = x[n-d]·conj(x[n]) for every sample of the window, indexed
    as the window (zero where n - d falls before it)."""
    a = np.asarray(ext_i, dtype=np.int64)
    b = np.asarray(ext_q, dtype=np.int64)
    size = a.size
    q_re = np.zeros((LAGS, size), dtype=np.int64)
    q_im = np.zeros((LAGS, size), dtype=np.int64)
    for d in range(LAGS):
        q_re[d, d:] = a[:size - d] * a[d:] + b[:size - d] * b[d:]
        if d:
            q_im[d, d:] = b[:size - d] * a[d:] - a[:size - d] * b[d:]
    return q_re, q_im


def mean_sums(q_re, q_im):
    """S_d over the mean lanes of the block, indexed as the window."""
    lanes = [HISTORY + n for n in MEAN_LANES]
    return q_re[:, lanes].sum(axis=1), q_im[:, lanes].sum(axis=1)


def mean_value(acc):
    return (np.asarray(acc, dtype=np.int64) + (1 << 7)) >> 8


def centre_samples(symbols, p):
    """c_j of every symbol of the block."""
    return 2 * np.arange(symbols, dtype=np.int64) + p - 12


def centred_terms(q_re, q_im, mu_re, mu_im, centres):
    """w of every term (rows) and symbol (columns)."""
    index = centres[None, :] + TERM_LATER[:, None] + HISTORY
    lag = np.broadcast_to(TERM_LAG[:, None], index.shape)
    w_re = saturate((q_re[lag, index] - mu_re[TERM_LAG][:, None] + 16) >> 5, TERM_W)
    w_im = saturate((q_im[lag, index] - mu_im[TERM_LAG][:, None] + 16) >> 5, TERM_W)
    return w_re, w_im


def coefficient_words(acc):
    return np.asarray(acc, dtype=np.int64) >> (COEF_ACC_W - COEF_W)


def kernel_sum(w_re, w_im, g, k):
    """V per symbol from the centred terms and the 12-bit coefficients."""
    g = g[:, None]
    k = k[:, None]
    total_re = np.sum(g * w_re - k * w_im, axis=0)
    total_im = np.sum(g * w_im + k * w_re, axis=0)
    half = 1 << (SUM_SHIFT - 1)
    return (saturate((total_re + half) >> SUM_SHIFT, SUM_W),
            saturate((total_im + half) >> SUM_SHIFT, SUM_W))


def sample_phases(centres, lanes, nco, nco_before):
    """Φ of each centre sample, 2^-32 turn: the block's own phase and word,
    or the previous block's for a centre in the previous block."""
    theta, freq = nco
    theta_before, freq_before = nco_before
    own = (theta + centres * freq) & PHASE_MASK
    earlier = (theta_before + (centres + lanes) * freq_before) & PHASE_MASK
    return np.where(centres >= 0, own, earlier)


def rotation(phases, psi):
    """C and S of k_c."""
    k = ((np.asarray(phases, dtype=np.int64) + psi + (1 << 19)) >> 20) & 0xFFF
    sine, cosine = sincos(k, 12, TRIG_W)
    return cosine, sine


def rotate(v_re, v_im, cosine, sine):
    """K = V·(C - jS), exact, LSB 2^-13."""
    return v_re * cosine + v_im * sine, v_im * cosine - v_re * sine


def rotated_terms(w_re, w_im, cosine, sine):
    """r = R_c·w rounded once, LSB 2^-9; terms in rows, symbols in columns."""
    half = 1 << (ROTATION_SHIFT - 1)
    return ((w_re * cosine + w_im * sine + half) >> ROTATION_SHIFT,
            (w_im * cosine - w_re * sine + half) >> ROTATION_SHIFT)


def kernel_gradient(e_re, e_im, r_re, r_im):
    """G_n = Σ_i e_i·conj(r_n,i), exact, LSB 2^-16."""
    return (np.sum(e_re[None, :] * r_re + e_im[None, :] * r_im, axis=1),
            np.sum(e_im[None, :] * r_re - e_re[None, :] * r_im, axis=1))


def shift_terms(values, shift):
    """Coefficients after a guard shift of s = shift: h'_ab = h_{a-s,b-s},
    zero where that term leaves the kernel's span."""
    moved = np.zeros_like(values)
    for index, (a, b) in enumerate(TERMS):
        source = (a - shift, b - shift)
        if source in TERMS:
            moved[index] = values[TERMS.index(source)]
    return moved


def normalization(recip, err_symbols):
    """Fv from T_r of the linear update."""
    mv = (1024 * err_symbols) >> BV_HALVES
    return (recip * recip * mv + (1 << 15)) >> 16


def clamp_step(step):
    return min(max(step, STEP_MIN), STEP_MAX)


# BANK
def coefficient_word(acc_i, acc_q):
    """KERNEL_DATA and SNAP_DATA word of one coefficient (signed 6.10)."""
    shift = COEF_ACC_W - 16
    return (int(acc_q) >> shift & 0xFFFF) << 16 | (int(acc_i) >> shift & 0xFFFF)


def word_accumulators(word):
    low = word & 0xFFFF
    high = word >> 16 & 0xFFFF
    shift = COEF_ACC_W - 16
    return (low - ((low & 0x8000) << 1)) << shift, (high - ((high & 0x8000) << 1)) << shift


class KernelBank:
    """Coefficients and ψ of both banks; the tap bank's select is the
    active bank."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.acc_i = np.zeros((2, TERM_COUNT), dtype=np.int64)
        self.acc_q = np.zeros((2, TERM_COUNT), dtype=np.int64)
        self.psi = [0, 0]
        self.snapshot = [0] * (TERM_COUNT + 1)

    def words(self, bank):
        return [coefficient_word(i, q) for i, q in zip(self.acc_i[bank], self.acc_q[bank])] + \
            [self.psi[bank]]

    def word(self, bank, index):
        return self.words(bank)[index] if index <= TERM_COUNT else 0

    def shift(self, bank, shift, freq):
        self.acc_i[bank] = shift_terms(self.acc_i[bank], shift)
        self.acc_q[bank] = shift_terms(self.acc_q[bank], shift)
        self.psi[bank] = (self.psi[bank] + shift * freq) & PHASE_MASK

    def update(self, bank, delta_i, delta_q):
        """sat28(acc + delta); True when any exact sum left the range."""
        limit = 1 << (COEF_ACC_W - 1)
        sums_i = self.acc_i[bank] + delta_i
        sums_q = self.acc_q[bank] + delta_q
        over = bool(np.any((sums_i < -limit) | (sums_i >= limit) |
                           (sums_q < -limit) | (sums_q >= limit)))
        self.acc_i[bank] = np.clip(sums_i, -limit, limit - 1)
        self.acc_q[bank] = np.clip(sums_q, -limit, limit - 1)
        return over

    def write(self, bank, index, word):
        if index == TERM_COUNT:
            self.psi[bank] = word & PHASE_MASK
        elif index < TERM_COUNT:
            self.acc_i[bank, index], self.acc_q[bank, index] = word_accumulators(word)


# REGISTERS
INDEX_BANK_BIT = 8
INDEX_MASK = 0xF
WORDS = TERM_COUNT + 1  # coefficients and ψ
SNAP_FIRST = 32
SNAP_WORDS = SNAP_FIRST + WORDS
APB_SCALE = 1024  # signed 6.10


def control_word(step=8, freeze=0, enable=1):
    return (step & 0x1F) | (freeze & 1) << 8 | (enable & 1) << 16


def settings(shadows):
    """Kernel settings of a pending set."""
    value = shadows.get(KERNEL_CTRL, control_word())
    return KernelConfig(enable=value >> 16 & 1, freeze=value >> 8 & 1, step=value & 0x1F)


def value_word(value):
    """KERNEL_DATA word of a coefficient in real units (signed 6.10)."""
    real = int(np.clip(np.round(value.real * APB_SCALE), -32768, 32767))
    imag = int(np.clip(np.round(value.imag * APB_SCALE), -32768, 32767))
    return (imag & 0xFFFF) << 16 | (real & 0xFFFF)


def psi_word(turns):
    return int(np.round(turns * 2 ** PHASE_BITS)) & PHASE_MASK


def bank_words(coefficients, psi=0.0):
    """The 16 KERNEL_DATA words of a kernel in real units and ψ in turns."""
    return [value_word(complex(value)) for value in coefficients] + [psi_word(psi)]


# MODEL
class Kernel:
    """The kernel of a VOLTERRA build, driven by the equalizer model at its
    bank events, its FFE input, its gradients and its update port. The NCO
    phase and word of the block at the FFE input, the pending kernel settings
    and the bank writes of a cycle are given before the equalizer steps."""

    KEEP = 64

    def __init__(self, lanes, low_cspr=False):
        self.lanes = lanes
        self.symbols = lanes // 2
        self.err_symbols = lanes // 14
        self.low_cspr = bool(low_cspr)
        self.d_lms = D_LMS
        self.ffe_latency = FFE_LATENCY
        self.bank = KernelBank()
        self.next = {"nco": (0, 0), "pending": KernelConfig(), "write": None}
        self.pending = KernelConfig()
        self.nco_log = {}  # cycle: (Θ, F) of the block at the FFE input
        self.blocks = {}  # block: means and ψ it used
        self.views = {}  # cycle: active coefficients and ψ after the events
        self.counted = {}  # block: (valid, S_re, S_im)
        self.port = {}  # cycle: kernel update on the port
        self.sat_out = 0
        self.statistics = {"updates": 0, "frozen": 0, "disabled": 0, "rd_held": 0,
                           "shifts": 0, "swaps": 0, "saturations": 0, "writes": 0,
                           "blocks_on": 0, "blocks_off": 0, "mean_loads": 0, "symbols_moved": 0}
        self.rails = []  # (cycle, term, I, Q) after every saturating update
        self._reset(hard=True)

    def _reset(self, hard):
        self.mean_re = np.zeros(LAGS, dtype=np.int64)
        self.mean_im = np.zeros(LAGS, dtype=np.int64)
        self.mean_loaded = False
        if hard:
            self.ffe_enable = KernelConfig().enable
            self.lms_active = KernelConfig()

    # INPUTS OF A CYCLE
    def side_inputs(self, nco=(0, 0), pending=None, write=None):
        theta, freq = nco
        if self.low_cspr:
            theta >>= 1
        self.next = {"nco": (int(theta) & PHASE_MASK, int(freq) & PHASE_MASK),
                     "pending": pending if pending is not None else KernelConfig(),
                     "write": write}

    # TAP BANK EVENTS
    def bank_step(self, c, rst_n, events, start, active):
        inputs = self.next
        self.nco_log[c] = inputs["nco"]
        self.pending = inputs["pending"]
        update = self.port.pop(c, None)
        self.sat_out = 0
        if not rst_n:
            self.bank.reset()
            self.port.clear()
        else:
            if events["swap"]:
                self.statistics["swaps"] += 1
            elif events["shift"]:
                self.bank.shift(active, events["shift"], inputs["nco"][1])
                self.statistics["shifts"] += 1
            elif events["update"] and update is not None:
                bank, delta_i, delta_q = update
                if bank == active:
                    self.sat_out = int(self.bank.update(active, delta_i, delta_q))
                    self.statistics["updates"] += 1
                    self.statistics["saturations"] += self.sat_out
                    if self.sat_out:
                        limit = 1 << (COEF_ACC_W - 1)
                        for term in range(TERM_COUNT):
                            values = (int(self.bank.acc_i[active, term]),
                                      int(self.bank.acc_q[active, term]))
                            if any(value in (limit - 1, -limit) for value in values):
                                self.rails.append((c, term) + values)
            write = inputs["write"]
            if write is not None and write[0] != start:
                self.bank.write(*write)
                self.statistics["writes"] += 1
            if events["snap"]:
                self.bank.snapshot = self.bank.words(active)
        self.views[c] = (self.bank.acc_i[active].copy(), self.bank.acc_q[active].copy(),
                         self.bank.psi[active])
        self._trim(c)

    # MEANS
    def _counts(self, equalizer, block, last):
        entry = self.counted.get(block)
        return (entry is not None and entry[0]
                and equalizer.quiet(block, min(last, block + COUNT_DELAY)))

    def _add(self, state, block):
        mean_re, mean_im, loaded = state
        _, sum_re, sum_im = self.counted[block]
        if not loaded:
            return sum_re << MEAN_SHIFT, sum_im << MEAN_SHIFT, True
        half = 1 << (MEAN_SHIFT - 1)
        return (mean_re - ((mean_re + half) >> MEAN_SHIFT) + sum_re,
                mean_im - ((mean_im + half) >> MEAN_SHIFT) + sum_im, True)

    # FFE INPUT
    def ffe_block(self, equalizer, c, view, candidate, apply, any_reset, hard):
        """Means of the cycle's edge, and K of the block at the FFE input when
        it is a candidate (None otherwise)."""
        ext_i, ext_q = equalizer.extended(c)
        q_re, q_im = lag_products(ext_i, ext_q)
        sum_re, sum_im = mean_sums(q_re, q_im)
        self.counted[c] = (bool(equalizer.x_log[c][0]), sum_re, sum_im)

        # The state held in cycle c + 2 adds block c - 3 at the edge of
        # cycle c + 1, which is quiet whenever block c is emitted.
        state = (self.mean_re, self.mean_im, self.mean_loaded)
        if any_reset:
            state = (np.zeros(LAGS, dtype=np.int64), np.zeros(LAGS, dtype=np.int64), False)
        elif self._counts(equalizer, c - COUNT_DELAY, c):
            state = self._add(state, c - COUNT_DELAY)
            self.statistics["mean_loads"] += 1
        held = state
        if not any_reset and self._counts(equalizer, c - MEAN_LAG, c):
            held = self._add(held, c - MEAN_LAG)
        self.mean_re, self.mean_im, self.mean_loaded = state
        mu_re, mu_im = mean_value(held[0]), mean_value(held[1])

        if apply:
            self.ffe_enable = self.pending.enable
        enable = self.ffe_enable
        if hard:
            self.ffe_enable = KernelConfig().enable
        acc_i, acc_q, psi = self.views[c]
        self.blocks[c] = {"mu": (mu_re, mu_im), "psi": psi, "p": view.p, "enable": enable}
        if not candidate:
            return None
        zeros = np.zeros(self.symbols, dtype=np.int64)
        if not enable:
            self.statistics["blocks_off"] += 1
            return zeros, zeros
        self.statistics["blocks_on"] += 1
        centres = centre_samples(self.symbols, view.p)
        w_re, w_im = centred_terms(q_re, q_im, mu_re, mu_im, centres)
        v_re, v_im = kernel_sum(w_re, w_im, coefficient_words(acc_i), coefficient_words(acc_q))
        phases = sample_phases(centres, self.lanes, self.nco_log[c],
                               self.nco_log.get(c - 1, (0, 0)))
        cosine, sine = rotation(phases, psi)
        k_re, k_im = rotate(v_re, v_im, cosine, sine)
        self.statistics["symbols_moved"] += int(np.sum((np.abs(k_re) >= 64) | (np.abs(k_im) >= 64)))
        return k_re, k_im

    def reset_edge(self, any_reset, hard):
        if any_reset:
            self._reset(hard)

    # LMS
    def take_settings(self):
        self.lms_active = KernelConfig(**vars(self.pending))

    def gradient(self, equalizer, u, j, e_re, e_im, mode, recip, lead):
        block = self.blocks.get(u)
        if block is None:
            return None
        settings = self.lms_active
        ext_i, ext_q = equalizer.extended(u)
        q_re, q_im = lag_products(ext_i, ext_q)
        centres = 2 * np.asarray(j, dtype=np.int64) + block["p"] - 12
        w_re, w_im = centred_terms(q_re, q_im, *block["mu"], centres)
        phases = sample_phases(centres, self.lanes, self.nco_log[u],
                               self.nco_log.get(u - 1, (0, 0)))
        cosine, sine = rotation(phases, block["psi"])
        r_re, r_im = rotated_terms(w_re, w_im, cosine[None, :], sine[None, :])
        g_re, g_im = kernel_gradient(np.asarray(e_re, dtype=np.int64),
                                     np.asarray(e_im, dtype=np.int64), r_re, r_im)
        factor = normalization(recip, self.err_symbols)
        shift = 2 * lead + clamp_step(settings.step) - 30
        half = 1 << (shift - 1)
        return {"g_i": (g_re * factor + half) >> shift, "g_q": (g_im * factor + half) >> shift,
                "enable": settings.enable, "freeze": settings.freeze, "dd": int(bool(mode)),
                "G": (g_re, g_im), "factor": factor, "shift": shift}

    def port_update(self, nxt, c, gradient, bank):
        """Kernel update beside a linear update on the port in cycle nxt."""
        kernel = gradient.get("kernel")
        if kernel is None:
            return
        if not kernel["enable"]:
            self.statistics["disabled"] += 1
            return
        if kernel["freeze"]:
            self.statistics["frozen"] += 1
            return
        if not kernel["dd"]:
            self.statistics["rd_held"] += 1
            return
        delta_i, delta_q = kernel["g_i"], kernel["g_q"]
        if gradient["leak"]:
            acc_i, acc_q, _ = self.views.get(c - 1, self.views[c])
            shift = gradient["leak"]
            delta_i = delta_i - ((acc_i + (1 << (shift - 1))) >> shift)
            delta_q = delta_q - ((acc_q + (1 << (shift - 1))) >> shift)
        self.port[nxt] = (bank, saturate(delta_i, COEF_ACC_W), saturate(delta_q, COEF_ACC_W))

    # FIRMWARE VIEW
    def snapshot_word(self, index):
        return self.bank.snapshot[index] if 0 <= index <= TERM_COUNT else 0

    def _trim(self, c):
        old = c - self.KEEP
        for log in (self.nco_log, self.blocks, self.views, self.counted):
            for key in [key for key in log if key < old]:
                del log[key]


# SELF-CHECK
def run_blocks(lanes, x, nco_word, coefficients, psi, enable, tap_centre=10.5, p=0):
    """Soft symbols of the equalizer model with the kernel on a stream of FFE
    input blocks, LMS frozen; returns {block: (y_i, y_q)}."""
    from model import equalizer as eq

    kernel = Kernel(lanes)
    model = eq.Equalizer(lanes, kernel=kernel)
    config = eq.EqConfig()
    config.lms.freeze = 1
    config.lms.force_mode = eq.FORCE_RD
    pending = KernelConfig(enable=int(enable))
    words = bank_words(coefficients, psi)
    taps = np.zeros(eq.TAPS, dtype=complex)
    taps[eq.CENTRE] = tap_centre
    writes = [eq.TapWrite(1, index, value_word(value)) for index, value in enumerate(taps)]
    writes.append(eq.TapWrite(1, eq.TAP_INDEX_P, p))
    blocks = x.size // lanes
    outputs = {}
    theta = 0
    for cycle in range(blocks + 40):
        write = None
        tap_write = writes[cycle - 4] if 4 <= cycle < len(writes) + 4 else None
        if 4 <= cycle < len(words) + 4:
            write = (1, cycle - 4, words[cycle - 4])
        apply = int(cycle == 30)
        if apply:
            config.ffe.bank_sel = 1
        number = cycle - 40
        valid = 0 <= number < blocks
        x_i = x_q = None
        if valid:
            part = x[number * lanes:(number + 1) * lanes]
            x_i, x_q = part.real.astype(np.int64), part.imag.astype(np.int64)
        kernel.side_inputs(nco=(theta, nco_word), pending=pending, write=write)
        out = model.step(eq.EqCycle(rst_n=int(cycle > 2), x_valid=int(valid), x_apply=apply,
                                    x_i=x_i, x_q=x_q, pending=config, tap_write=tap_write))
        if valid:
            theta = (theta + lanes * nco_word) & PHASE_MASK
        if out.ffe.valid:
            outputs[out.ffe.block - 40] = (out.ffe.y_i, out.ffe.y_q)
    return outputs


def self_check(seed=5, lanes=14, blocks=400):
    """The bit-exact kernel against the floating-point kernel of the float
    receiver on a random field, with a random kernel and ψ."""
    from model import float_rx

    rng = np.random.default_rng(seed)
    failures = []

    def expect(condition, text):
        print(("ok    " if condition else "FAIL  ") + text)
        if not condition:
            failures.append(text)

    # term order and shift mapping
    expect([LAG_BASE[b - a] + a + 2 for a, b in TERMS] == list(range(TERM_COUNT)),
           "term number n = B(d) + a + 2")
    expect(list(TERMS) == [tuple(pair) for pair in float_rx.kernel_pairs()],
           "term order equals the float kernel's")
    values = np.arange(1, TERM_COUNT + 1)
    for shift in (1, -1):
        moved = shift_terms(values, shift)
        vacated = [index for index, (a, b) in enumerate(TERMS)
                   if (a == -2 if shift > 0 else b == 2)]
        expect(all(moved[index] == 0 for index in vacated)
               and all(moved[TERMS.index((a + shift, b + shift))] == values[index]
                       for index, (a, b) in enumerate(TERMS) if (a + shift, b + shift) in TERMS),
               f"shift s = {shift:+d} keeps every term on its samples and zeroes {len(vacated)}")

    # kernel output against the float kernel
    count = blocks * lanes
    field = rng.normal(0, 0.3, count) + 1j * rng.normal(0, 0.3, count)
    x = (np.clip(np.round(field.real * 128), -512, 511)
         + 1j * np.clip(np.round(field.imag * 128), -512, 511))
    coefficients = rng.uniform(-1.5, 1.5, TERM_COUNT) + 1j * rng.uniform(-1.5, 1.5, TERM_COUNT)
    coefficients = np.round(coefficients * 64) / 64
    words = (0, int(0.23 * 2 ** 32), int(-0.31 * 2 ** 32) & PHASE_MASK)
    for word, psi in zip(words, (0.0, 0.0, 0.37)):
        on = run_blocks(lanes, x, word, coefficients, psi, 1)
        off = run_blocks(lanes, x, word, coefficients, psi, 0)
        kernel = float_rx.FloatKernel(word=(-word) % (1 << 32), psi=-2 * np.pi * psi,
                                      lanes=lanes)
        seen, want = [], []
        first = 80
        for block in range(first, blocks):
            if block not in on:
                continue
            y_on = on[block][0] + 1j * on[block][1]
            y_off = off[block][0] + 1j * off[block][1]
            seen.append((y_on - y_off) / 128)
            symbols = lanes // 2
            want.append(kernel.terms(x / 128, block * symbols, symbols, 0) @ coefficients)
        seen = np.concatenate(seen)
        want = np.concatenate(want)
        error = np.sqrt(np.mean(np.abs(seen - want) ** 2) / 2) * 128
        size = np.sqrt(np.mean(np.abs(want) ** 2) / 2) * 128
        expect(error < 2.0 and size > 20,
               f"word {word / 2 ** 32:+.3f}, psi {psi:.2f}: kernel output {size:.1f} LSB rms, "
               f"{error:.2f} LSB rms from the float kernel")
    return failures


if __name__ == "__main__":
    import sys

    sys.exit(1 if self_check() else 0)
