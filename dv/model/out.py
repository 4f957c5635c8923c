from dataclasses import dataclass, field

DEPTH = 8
LATENCY = 4  # arrival cycle to first presentation
LLR_W = 5
LLR_PER_SYMBOL = 6


def symbols(lanes):
    return lanes // 2


def llr_bits(lanes, qam64):
    return symbols(lanes) * (30 if qam64 else 20)


def tdata_width(lanes):
    return 8 * -(-symbols(lanes) * LLR_W * LLR_PER_SYMBOL // 8)


def keep_mask(lanes, qam64):
    return (1 << -(-llr_bits(lanes, qam64) // 8)) - 1


def beat_data(lanes, llr, qam64):
    return llr & ((1 << llr_bits(lanes, qam64)) - 1)


def top_latency(lanes, low_cspr=False, volterra=False):
    """ADC port to o_tdata with TREADY high, the sum of the unit latencies."""
    from model import equalizer, recon, volterra as kernel

    front = sum(recon.Recon(lanes, low_cspr=bool(low_cspr)).latencies.values())
    ffe = kernel.FFE_LATENCY if volterra else equalizer.FFE_LATENCY
    return ffe + front + equalizer.CPR_LATENCY + equalizer.DEMAP_LATENCY + LATENCY


@dataclass
class OutInputs:
    rst_n: int = 1
    soft_rst: int = 0
    valid: int = 0
    llr: int = 0
    qam64: int = 0
    disc: int = 0
    slip: int = 0
    tready: int = 0


@dataclass
class Entry:
    number: int  # order of writing since the start
    cycle: int  # cycle whose edge wrote the entry
    llr: int
    qam64: int
    disc: int
    slip: int


@dataclass
class OutOutputs:
    tvalid: int = 0
    tdata: int = 0
    tkeep: int = 0
    tlast: int = 1
    tuser: int = 0
    drop: int = 0
    head: Entry = None


@dataclass
class OutEvents:
    accepted: Entry = None
    written: Entry = None
    dropped: bool = False
    flushed: list = field(default_factory=list)


class OutModel:
    def __init__(self, lanes):
        self.lanes = lanes
        self.known = False  # no reset seen yet
        self.queue = []
        self.disc_pending = 1
        self.slip_pending = 0
        self.drop = 0
        self.cycle = 0
        self.written = 0

    def held(self):
        """Blocks written and not yet accepted, in the RAM, in a read or in
        the port FIFO."""
        return len(self.queue)

    def presentable(self):
        return bool(self.queue) and self.queue[0].cycle <= self.cycle - LATENCY

    def outputs(self, inputs):
        out = OutOutputs()
        out.drop = self.drop
        out.tvalid = int(bool(inputs.rst_n) and self.presentable())
        if out.tvalid:
            head = self.queue[0]
            out.head = head
            out.tdata = beat_data(self.lanes, head.llr, head.qam64)
            out.tkeep = keep_mask(self.lanes, head.qam64)
            out.tuser = head.slip << 1 | head.disc
        return out

    def step(self, inputs):
        """Apply the edge that ends the current cycle."""
        events = OutEvents()
        cycle = self.cycle
        presented = self.presentable()
        self.cycle += 1
        if not inputs.rst_n:
            self.known = True
            events.flushed = list(self.queue)
            self.queue = []
            self.disc_pending = 1
            self.slip_pending = 0
            self.drop = 0
            return events
        if not self.known:
            return events

        count_at_start = len(self.queue)
        self.drop = 0

        if presented and inputs.tready:
            events.accepted = self.queue.pop(0)

        if inputs.soft_rst:
            keep = []
            if presented and events.accepted is None:
                keep = self.queue[:1]
            events.flushed = self.queue[len(keep):]
            self.queue = keep
            self.disc_pending = 1
            self.slip_pending = 0
        elif inputs.valid and count_at_start >= DEPTH:
            events.dropped = True
            self.drop = 1
            self.disc_pending = 1
            self.slip_pending |= inputs.slip & 1
        elif inputs.valid:
            entry = Entry(self.written, cycle, inputs.llr, inputs.qam64 & 1,
                          (self.disc_pending | inputs.disc) & 1,
                          (self.slip_pending | inputs.slip) & 1)
            self.written += 1
            self.queue.append(entry)
            events.written = entry
            self.disc_pending = 0
            self.slip_pending = 0
        else:
            self.disc_pending = 1
            self.slip_pending |= inputs.slip & 1
        return events
