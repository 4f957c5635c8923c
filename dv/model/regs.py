from dataclasses import dataclass, field

COUNT_MAX = (1 << 32) - 1
ID_VALUE = 0x42514B10
IRQ_BITS = 7

# ADDRESSES
ID = 0x000
BUILD = 0x004
CTRL = 0x008
CMD = 0x00C
STATUS = 0x010
IRQ_STATUS = 0x014
IRQ_ENABLE = 0x018
AGC_CTRL = 0x100
AGC_GAIN_SET = 0x104
DARK_LEVEL = 0x108
LOG_FLOOR = 0x10C
CARRIER_CTRL = 0x110
CARRIER_SET = 0x114
NCO_FREQ = 0x118
FFE_CTRL = 0x120
LMS_CTRL = 0x130
LMS_MSE_ENTER = 0x134
LMS_MSE_EXIT = 0x138
GUARD_CTRL = 0x13C
CPR_CTRL = 0x140
DEMAP_CTRL = 0x144
MSE_CTRL = 0x148
LMS_POWER_WINDOW = 0x14C
CDC_CTRL = 0x160
LMS_K16 = 0x150
LMS_K64 = 0x154
LMS_CM64 = 0x158
LMS_MSE64 = 0x15C
TAP_INDEX = 0x200
TAP_WDATA = 0x204
SNAP_INDEX = 0x210
SNAP_DATA = 0x214
CDC_INDEX = 0x230
CDC_DATA = 0x234
KERNEL_CTRL = 0x170
KERNEL_INDEX = 0x240
KERNEL_DATA = 0x244
CLIP_COUNT = 0x300
FLOOR_COUNT = 0x304
LOST_VALID_COUNT = 0x308
DROP_COUNT = 0x30C
SLIP_COUNT = 0x310
MODE_CHANGE_COUNT = 0x314
AGC_GAIN = 0x380
CARRIER_EST = 0x384
MSE = 0x388
SNR_DB = 0x38C
CPR_PHASE = 0x390
LMS_Z2 = 0x394
LMS_Z4 = 0x398

# FIELDS
CMD_APPLY = 1 << 0
CMD_SNAPSHOT = 1 << 1
CMD_CLEAR_COUNTERS = 1 << 2

STATUS_APPLY_BUSY = 1 << 0
STATUS_SNAP_BUSY = 1 << 1
STATUS_DD_MODE = 1 << 2
STATUS_SOFT_RST = 1 << 3
STATUS_ACTIVE_BANK = 1 << 4
STATUS_CDC_BANK = 1 << 5
STATUS_MODE_HOLD = 1 << 6
STATUS_CM_STAGE = 1 << 7
STATUS_KERNEL_SAT = 1 << 8
BUILD_CDC = 1 << 17
BUILD_VOLTERRA = 1 << 18

IRQ_LOST_VALID = 0
IRQ_DROP = 1
IRQ_SLIP = 2
IRQ_SNAP_DONE = 3
IRQ_TAP_SAT = 4
IRQ_MODE_CHANGE = 5
IRQ_APPLY_IGNORED = 6
IRQ_CDC_SAT = 7
IRQ_KERNEL_SAT = 8

AGC_LOOP_SHIFT_MIN = 3
CARRIER_LOOP_SHIFT_MIN = 2
CPR_KP_SHIFT_MIN = 3
CPR_KI_SHIFT_MIN = 8
CPR_KI_ABOVE_KP = 4
STEP_K_MIN = 6
STEP_K_MAX = 16
GUARD_THRESH_MIN = 48
LOG_FLOOR_MAX = 2047
TAP_INDEX_P = 25

# Shadowed registers: reset value and writable bits
SHADOWS = {
    AGC_CTRL: (0x90, 0xF3),
    AGC_GAIN_SET: (0x100, 0xFFF),
    DARK_LEVEL: (0, 0xFF),
    LOG_FLOOR: (1, 0xFFF),
    CARRIER_CTRL: (0x70, 0xF3),
    CARRIER_SET: (0, 0x3FF),
    NCO_FREQ: (0, 0xFFFFFFFF),
    FFE_CTRL: (0, 0x1),
    LMS_CTRL: (0x0A, 0x1F171F),
    LMS_MSE_ENTER: (0x1456, 0xFFFF),
    LMS_MSE_EXIT: (0x2000, 0xFFFF),
    GUARD_CTRL: (0x200040, 0xFF00FF),
    CPR_CTRL: (0x0A04, 0x1F0F),
    DEMAP_CTRL: (0, 0x301),
    MSE_CTRL: (6, 0xF),
    LMS_POWER_WINDOW: (0x8028, 0xFFFF),
    LMS_K16: (0x01920188, 0x03FF03FF),
    LMS_K64: (0x017A016B, 0x03FF03FF),
    LMS_CM64: (0x16C, 0x3FF),
    LMS_MSE64: (0x20001456, 0xFFFFFFFF),
}

# Read-write registers that take effect at once: reset value and writable bits
PLAIN = {
    CTRL: (0, 0x1),
    IRQ_ENABLE: (0, 0x7F),
    TAP_INDEX: (0, 0x11F),
    SNAP_INDEX: (0, 0x1F),
}

COUNTERS = (CLIP_COUNT, FLOOR_COUNT, LOST_VALID_COUNT, DROP_COUNT, SLIP_COUNT,
            MODE_CHANGE_COUNT)
COUNTER_INPUTS = {
    CLIP_COUNT: "clip_count",
    FLOOR_COUNT: "floor_count",
    LOST_VALID_COUNT: "lost_valid",
    DROP_COUNT: "drop",
    SLIP_COUNT: "slip",
    MODE_CHANGE_COUNT: "mode_change",
}
MONITORS = {
    AGC_GAIN: ("agc_gain", 12),
    CARRIER_EST: ("carrier_level", 10),
    MSE: ("mse", 16),
    SNR_DB: ("snr_db", 16),
    CPR_PHASE: ("cpr_phase", 12),
    LMS_Z2: ("lms_z2", 24),
    LMS_Z4: ("lms_z4", 32),
}
READ_ONLY = {ID, BUILD, STATUS, SNAP_DATA} | set(COUNTERS) | set(MONITORS)
WRITE_ONLY = {CMD, TAP_WDATA}
MAPPED = (READ_ONLY | WRITE_ONLY | set(SHADOWS) | set(PLAIN) | {IRQ_STATUS})

# Reset values seen by a read, monitors and snapshot data excepted
RESET_READS = {ID: ID_VALUE, CTRL: 0, CMD: 0, STATUS: 0, IRQ_STATUS: 0,
               IRQ_ENABLE: 0, TAP_INDEX: 0, TAP_WDATA: 0, SNAP_INDEX: 0}
RESET_READS.update({address: value for address, (value, _) in SHADOWS.items()})
RESET_READS.update({address: 0 for address in COUNTERS})

# Compensator registers, mapped in CDC = 1 builds only
CDC_SHADOWS = {CDC_CTRL: (0, 0x1)}
CDC_DATA_MASK = 0x0FFF0FFF
CDC_INDEX_BANK = 1 << 8


# Kernel registers, mapped in VOLTERRA = 1 builds only
KERNEL_SHADOWS = {KERNEL_CTRL: (0x10008, 0x1011F)}
KERNEL_INDEX_MASK = 0x10F
KERNEL_INDEX_BANK = 1 << 8
KERNEL_ENTRIES = 16
SNAP_KERNEL_FIRST = 32
SNAP_KERNEL_LAST = 47


def cdc_index_mask(cdc_n):
    return (cdc_n - 1) | CDC_INDEX_BANK


def merge_bytes(old, data, strobe):
    value = old
    for byte in range(4):
        if strobe >> byte & 1:
            mask = 0xFF << (8 * byte)
            value = (value & ~mask) | (data & mask)
    return value


def clamp_shadow(address, value, strobe, d_lms):
    """Apply the write clamps to a merged, masked shadow value."""
    if address in (AGC_CTRL, CARRIER_CTRL) and strobe & 0x1:
        least = AGC_LOOP_SHIFT_MIN if address == AGC_CTRL else CARRIER_LOOP_SHIFT_MIN
        loop_shift = max(value >> 4 & 0xF, least)
        value = (value & ~0xF0) | loop_shift << 4
    elif address == CPR_CTRL:
        # every write, also one of byte 0 alone, which can raise KI_SHIFT
        kp_shift = max(value & 0xF, CPR_KP_SHIFT_MIN)
        ki_shift = max(value >> 8 & 0x1F, kp_shift + CPR_KI_ABOVE_KP, CPR_KI_SHIFT_MIN)
        value = (value & ~0x1F0F) | ki_shift << 8 | kp_shift
    elif address in (LMS_CTRL, KERNEL_CTRL) and strobe & 0x1:
        step_k = min(max(value & 0x1F, STEP_K_MIN), STEP_K_MAX)
        value = (value & ~0x1F) | step_k
    elif address == GUARD_CTRL:
        if strobe & 0x1:
            value = (value & ~0xFF) | max(value & 0xFF, GUARD_THRESH_MIN)
        if strobe & 0x4:
            value = (value & ~0xFF0000) | (max(value >> 16 & 0xFF, d_lms) << 16)
    elif address == LOG_FLOOR and strobe & 0x3:
        value = min(max(value, 1), LOG_FLOOR_MAX)
    return value


# SETTINGS STRUCT
# (name, width) from the most significant member of cfg_t down
def cfg_fields(shadows):
    agc = shadows[AGC_CTRL]
    carrier = shadows[CARRIER_CTRL]
    lms = shadows[LMS_CTRL]
    guard = shadows[GUARD_CTRL]
    cpr = shadows[CPR_CTRL]
    demap = shadows[DEMAP_CTRL]
    return [
        ("agc.dark_level", 8, shadows[DARK_LEVEL]),
        ("agc.gain_set", 12, shadows[AGC_GAIN_SET]),
        ("agc.loop_shift", 4, agc >> 4 & 0xF),
        ("agc.use_set", 1, agc >> 1 & 1),
        ("agc.freeze", 1, agc & 1),
        ("log.floor_level", 12, shadows[LOG_FLOOR]),
        ("carrier.level_set", 10, shadows[CARRIER_SET]),
        ("carrier.loop_shift", 4, carrier >> 4 & 0xF),
        ("carrier.use_set", 1, carrier >> 1 & 1),
        ("carrier.freeze", 1, carrier & 1),
        ("nco.freq", 32, shadows[NCO_FREQ]),
        ("ffe.bank_sel", 1, shadows[FFE_CTRL] & 1),
        ("lms.step_k", 5, lms & 0x1F),
        ("lms.leak_shift", 5, lms >> 16 & 0x1F),
        ("lms.freeze", 1, lms >> 8 & 1),
        ("lms.force_mode", 2, lms >> 9 & 3),
        ("lms.guard_en", 1, lms >> 12 & 1),
        ("lms.mse_enter", 16, shadows[LMS_MSE_ENTER]),
        ("lms.mse_exit", 16, shadows[LMS_MSE_EXIT]),
        ("lms.power_high", 8, shadows[LMS_POWER_WINDOW] >> 8 & 0xFF),
        ("lms.power_low", 8, shadows[LMS_POWER_WINDOW] & 0xFF),
        ("lms.guard_thresh", 8, guard & 0xFF),
        ("lms.guard_holdoff", 8, guard >> 16 & 0xFF),
        ("lms.k16_enter", 10, shadows[LMS_K16] & 0x3FF),
        ("lms.k16_exit", 10, shadows[LMS_K16] >> 16 & 0x3FF),
        ("lms.k64_enter", 10, shadows[LMS_K64] & 0x3FF),
        ("lms.k64_exit", 10, shadows[LMS_K64] >> 16 & 0x3FF),
        ("lms.cm64_stage", 10, shadows[LMS_CM64] & 0x3FF),
        ("lms.mse64_enter", 16, shadows[LMS_MSE64] & 0xFFFF),
        ("lms.mse64_exit", 16, shadows[LMS_MSE64] >> 16 & 0xFFFF),
        ("cpr.kp_shift", 4, cpr & 0xF),
        ("cpr.ki_shift", 5, cpr >> 8 & 0x1F),
        ("demap.qam64", 1, demap & 1),
        ("demap.rotation", 2, demap >> 8 & 3),
        ("mse.avg_shift", 4, shadows[MSE_CTRL] & 0xF),
        ("cdc.bank_sel", 1, shadows.get(CDC_CTRL, 0) & 1),
    ]


CFG_WIDTH = sum(width for _, width, _ in cfg_fields({a: v for a, (v, _) in SHADOWS.items()}))


def pack_cfg(shadows):
    word = 0
    for _, width, value in cfg_fields(shadows):
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def unpack_cfg(word):
    """Field values of a packed cfg_t, by name."""
    names = cfg_fields({a: v for a, (v, _) in SHADOWS.items()})
    result = {}
    position = CFG_WIDTH
    for name, width, _ in names:
        position -= width
        result[name] = word >> position & ((1 << width) - 1)
    return result


# PORTS
@dataclass
class RegsInputs:
    """Inputs of the unit in one cycle."""
    rst_n: int = 1
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0
    apply_done: int = 0
    active_bank: int = 0
    snap_done: int = 0
    snap_data: int = 0
    clip_count: int = 0
    floor_count: int = 0
    lost_valid: int = 0
    drop: int = 0
    slip: int = 0
    mode_change: int = 0
    tap_sat: int = 0
    agc_gain: int = 0x100
    carrier_level: int = 0
    mse: int = 0xFFFF
    snr_db: int = 0
    cpr_phase: int = 0
    dd_mode: int = 0
    mode_hold: int = 0  # o_mode_hold of the LMS engine
    cm_stage: int = 0  # o_cm_stage of the LMS engine
    cdc_bank: int = 0  # bank in use (o_active_bank of the compensator)
    cdc_sat: int = 0
    cdc_rdata: int = 0  # CDC_DATA word of the coefficient at CDC_INDEX
    lms_z2: int = 0
    lms_z4: int = 0
    kernel_sat: int = 0  # o_kernel_sat of the tap bank
    kernel_rdata: int = 0  # KERNEL_DATA word of the entry at KERNEL_INDEX


@dataclass
class RegsOutputs:
    prdata: int = 0
    pready: int = 0
    pslverr: int = 0
    soft_rst: int = 0
    apply: int = 0
    cfg: int = 0
    tap_wr: int = 0
    tap_bank: int = 0
    tap_index: int = 0
    tap_wdata: int = 0
    snap_req: int = 0
    snap_index: int = 0
    irq: int = 0
    cdc_write: tuple = None  # (bank, index, CDC_DATA word) loaded at the end of this cycle
    kernel_write: tuple = None  # (bank, index, KERNEL_DATA word) loaded at the end of this cycle
    access: bool = False  # an access cycle completes in this cycle
    events: list = field(default_factory=list)


class RegsModel:
    def __init__(self, lanes, low_cspr=0, d_lms=17, cdc=0, cdc_n=0, volterra=0):
        self.lanes = lanes
        self.volterra = int(bool(volterra))
        self.low_cspr = low_cspr
        self.d_lms = d_lms
        self.cdc = int(bool(cdc))
        self.cdc_n = cdc_n
        self.shadow_map = dict(SHADOWS)
        self.plain_map = dict(PLAIN)
        self.irq_mask = (1 << IRQ_BITS) - 1
        if self.cdc:
            self.shadow_map.update(CDC_SHADOWS)
            self.plain_map[CDC_INDEX] = (0, cdc_index_mask(cdc_n))
            self.plain_map[IRQ_ENABLE] = (0, 0xFF)
            self.irq_mask = 0xFF
        if self.volterra:
            self.shadow_map.update(KERNEL_SHADOWS)
            self.plain_map[KERNEL_INDEX] = (0, KERNEL_INDEX_MASK)
            self.plain_map[SNAP_INDEX] = (0, 0x3F)
            self.irq_mask |= 1 << IRQ_KERNEL_SAT
            self.plain_map[IRQ_ENABLE] = (0, self.irq_mask)
        self.mapped = MAPPED | set(self.shadow_map) | set(self.plain_map)
        if self.cdc:
            self.mapped |= {CDC_DATA}
        if self.volterra:
            self.mapped |= {KERNEL_DATA}
        self.known = False  # no reset seen yet, state unknown
        self.reset()
        self.known = False

    def reset(self):
        self.known = True
        self.pready_r = 0
        self.plain = {address: value for address, (value, _) in self.plain_map.items()}
        self.shadows = {address: value for address, (value, _) in self.shadow_map.items()}
        self.pending = dict(self.shadows)
        self.apply_pulse = 0
        self.apply_busy = 0
        self.snap_busy = 0
        self.irq_status = 0
        self.irq = 0
        self.counters = {address: 0 for address in COUNTERS}
        self.tap_hold = 0
        self.tap_wr = 0
        self.tap_bank = 0
        self.tap_index = 0
        self.tap_wdata = 0
        self.cdc_wr = None
        self.kernel_wr = None
        self.kernel_sat = 0

    # VIEWS
    @property
    def soft_rst(self):
        return self.plain[CTRL] & 1

    def status(self, inputs):
        return (self.apply_busy * STATUS_APPLY_BUSY
                | self.snap_busy * STATUS_SNAP_BUSY
                | (inputs.dd_mode & 1) * STATUS_DD_MODE
                | self.soft_rst * STATUS_SOFT_RST
                | (inputs.active_bank & 1) * STATUS_ACTIVE_BANK
                | (inputs.cdc_bank & self.cdc) * STATUS_CDC_BANK
                | (inputs.mode_hold & 1) * STATUS_MODE_HOLD
                | (inputs.cm_stage & 1) * STATUS_CM_STAGE
                | self.kernel_sat * STATUS_KERNEL_SAT)

    def read_value(self, address, inputs):
        if address == ID:
            return ID_VALUE
        if address == BUILD:
            return ((self.lanes & 0xFFFF) | (self.low_cspr & 1) << 16 | self.cdc * BUILD_CDC
                    | self.volterra * BUILD_VOLTERRA)
        if address == STATUS:
            return self.status(inputs)
        if address == IRQ_STATUS:
            return self.irq_status
        if address in WRITE_ONLY:
            return 0
        if address == CDC_DATA:
            return inputs.cdc_rdata & CDC_DATA_MASK
        if address == KERNEL_DATA:
            return inputs.kernel_rdata & 0xFFFFFFFF
        if address in self.plain:
            return self.plain[address]
        if address in self.shadows:
            return self.shadows[address]
        if address == SNAP_DATA:
            index = self.plain[SNAP_INDEX]
            kernel = self.volterra and SNAP_KERNEL_FIRST <= index <= SNAP_KERNEL_LAST
            if index > TAP_INDEX_P and not kernel:
                return 0
            return inputs.snap_data & 0xFFFFFFFF
        if address in self.counters:
            return self.counters[address]
        if address in MONITORS:
            name, width = MONITORS[address]
            return getattr(inputs, name) & ((1 << width) - 1)
        raise KeyError(address)

    def tap_write_accepted(self, inputs):
        index = self.plain[TAP_INDEX] & 0x1F
        bank = self.plain[TAP_INDEX] >> 8 & 1
        return (bank != (inputs.active_bank & 1) and not self.apply_busy
                and index <= TAP_INDEX_P)

    def cdc_write_accepted(self, inputs):
        bank = self.plain[CDC_INDEX] >> 8 & 1
        return bank != (inputs.cdc_bank & 1) and not self.apply_busy

    def kernel_write_accepted(self, inputs):
        bank = self.plain[KERNEL_INDEX] >> 8 & 1
        return bank != (inputs.active_bank & 1) and not self.apply_busy

    def decode(self, inputs):
        """(access, write, address, error) of the cycle."""
        pready = self.pready_r & inputs.rst_n
        access = bool(inputs.psel and inputs.penable and pready)
        if not access:
            return False, False, 0, False
        address = inputs.paddr & 0xFFC
        write = bool(inputs.pwrite)
        if address not in self.mapped:
            return True, write, address, True
        if write and address in READ_ONLY:
            return True, write, address, True
        if write and address == TAP_WDATA and not self.tap_write_accepted(inputs):
            return True, write, address, True
        if write and address == CDC_DATA and not self.cdc_write_accepted(inputs):
            return True, write, address, True
        if write and address == KERNEL_DATA and not self.kernel_write_accepted(inputs):
            return True, write, address, True
        return True, write, address, False

    def outputs(self, inputs):
        out = RegsOutputs()
        out.pready = self.pready_r & inputs.rst_n
        out.soft_rst = self.soft_rst
        out.apply = self.apply_pulse
        out.cfg = pack_cfg(self.pending)
        out.tap_wr = self.tap_wr
        out.tap_bank = self.tap_bank
        out.tap_index = self.tap_index
        out.tap_wdata = self.tap_wdata
        out.snap_req = self.snap_busy
        out.snap_index = self.plain[SNAP_INDEX]
        out.irq = self.irq
        out.cdc_write = self.cdc_wr
        out.kernel_write = self.kernel_wr
        access, write, address, error = self.decode(inputs)
        out.access = access
        if access:
            out.pslverr = int(error)
            if not write and not error:
                out.prdata = self.read_value(address, inputs)
        return out

    # EDGE
    def step(self, inputs):
        """Apply the edge that ends the cycle with these inputs; return the
        events of the cycle (names of the rules that acted)."""
        events = []
        if not inputs.rst_n:
            self.reset()
            events.append("reset")
            return events
        if not self.known:
            return events

        access, write, address, error = self.decode(inputs)
        data = inputs.pwdata & 0xFFFFFFFF
        strobe = inputs.pstrb & 0xF
        do_write = access and write and not error

        apply_cmd = do_write and address == CMD and strobe & 1 and data & CMD_APPLY
        snap_cmd = do_write and address == CMD and strobe & 1 and data & CMD_SNAPSHOT
        clear_counters = bool(do_write and address == CMD and strobe & 1
                              and data & CMD_CLEAR_COUNTERS)
        irq_clear = 0
        if do_write and address == IRQ_STATUS:
            irq_clear = merge_bytes(0, data, strobe) & self.irq_mask

        # interrupt sources of the cycle
        source = 0
        source |= (inputs.lost_valid & 1) << IRQ_LOST_VALID
        source |= (inputs.drop & 1) << IRQ_DROP
        source |= (inputs.slip & 1) << IRQ_SLIP
        source |= (inputs.snap_done & self.snap_busy & 1) << IRQ_SNAP_DONE
        source |= (inputs.tap_sat & 1) << IRQ_TAP_SAT
        source |= (inputs.kernel_sat & self.volterra) << IRQ_KERNEL_SAT
        source |= (inputs.mode_change & 1) << IRQ_MODE_CHANGE
        source |= (inputs.cdc_sat & self.cdc) << IRQ_CDC_SAT
        ignored = bool(apply_cmd and self.apply_busy)
        source |= int(ignored) << IRQ_APPLY_IGNORED
        if irq_clear & source:
            events.append("w1c_set_wins")
        if ignored:
            events.append("apply_ignored")

        # apply tag and busy
        next_pulse = 0
        next_busy = self.apply_busy
        if self.apply_busy and inputs.apply_done:
            next_busy = 0
            events.append("apply_done")
        if apply_cmd and not self.apply_busy:
            self.pending = dict(self.shadows)
            next_pulse = 1
            next_busy = 1
            events.append("apply")

        # snapshot
        next_snap = self.snap_busy
        if self.snap_busy and inputs.snap_done:
            next_snap = 0
        if snap_cmd and not self.snap_busy:
            next_snap = 1
            events.append("snapshot")

        # tap write
        next_tap_wr = 0
        if do_write and address == TAP_WDATA:
            self.tap_hold = merge_bytes(self.tap_hold, data, strobe)
            next_tap_wr = 1
            self.tap_bank = self.plain[TAP_INDEX] >> 8 & 1
            self.tap_index = self.plain[TAP_INDEX] & 0x1F
            self.tap_wdata = self.tap_hold
            events.append("tap_write")

        # coefficient access, INDEX steps after every accepted one
        next_cdc_wr = None
        if access and not error and address == CDC_DATA:
            index = self.plain[CDC_INDEX]
            if write:
                word = merge_bytes(inputs.cdc_rdata & CDC_DATA_MASK, data, strobe) & CDC_DATA_MASK
                next_cdc_wr = (index >> 8 & 1, index & (self.cdc_n - 1), word)
                events.append("cdc_write")
            step_index = (index + 1) & (self.cdc_n - 1)
            self.plain[CDC_INDEX] = (index & CDC_INDEX_BANK) | step_index

        # kernel bank access, INDEX steps after every accepted one
        next_kernel_wr = None
        if access and not error and address == KERNEL_DATA:
            index = self.plain[KERNEL_INDEX]
            if write:
                word = merge_bytes(inputs.kernel_rdata & 0xFFFFFFFF, data, strobe)
                next_kernel_wr = (index >> 8 & 1, index & (KERNEL_ENTRIES - 1), word)
                events.append("kernel_write")
            step_index = (index + 1) & (KERNEL_ENTRIES - 1)
            self.plain[KERNEL_INDEX] = (index & KERNEL_INDEX_BANK) | step_index
        self.kernel_sat |= inputs.kernel_sat & self.volterra

        # counters
        for address_counter in COUNTERS:
            increment = getattr(inputs, COUNTER_INPUTS[address_counter])
            if clear_counters:
                if increment:
                    events.append("clear_with_increment")
                self.counters[address_counter] = increment
            else:
                self.counters[address_counter] = min(
                    self.counters[address_counter] + increment, COUNT_MAX)
        if clear_counters:
            events.append("clear_counters")

        # plain and shadow writes
        if do_write and address in self.plain_map:
            mask = self.plain_map[address][1]
            self.plain[address] = merge_bytes(self.plain[address], data, strobe) & mask
        if do_write and address in self.shadow_map:
            mask = self.shadow_map[address][1]
            value = merge_bytes(self.shadows[address], data, strobe) & mask
            clamped = clamp_shadow(address, value, strobe, self.d_lms)
            if clamped != value:
                events.append("clamp")
            self.shadows[address] = clamped

        self.irq_status = (self.irq_status & ~irq_clear | source) & self.irq_mask
        self.irq = int(bool(self.irq_status & self.plain[IRQ_ENABLE]))
        self.apply_pulse = next_pulse
        self.apply_busy = next_busy
        self.snap_busy = next_snap
        self.tap_wr = next_tap_wr
        self.cdc_wr = next_cdc_wr
        self.kernel_wr = next_kernel_wr
        self.pready_r = 1
        return events
