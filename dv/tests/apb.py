from dataclasses import dataclass

from cocotb.triggers import Lock, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time


@dataclass
class ApbResult:
    data: int
    error: bool
    wait_states: int
    start_time: int
    end_time: int


class ApbError(Exception):
    pass


class ApbMaster:
    """APB4 master. Inputs are driven just after a rising edge and the slave
    outputs are read in the read-only phase before the next one, so the
    values seen are the ones that edge samples."""

    def __init__(self, dut, clock=None, prefix="", timeout=64):
        self.dut = dut
        self.clock = clock if clock is not None else dut.i_clk
        self.prefix = prefix
        self.timeout = timeout
        self.lock = Lock()
        self.log = []  # every completed transfer, for debugging
        self._last_edge = None
        self.idle()

    def _signal(self, name):
        return getattr(self.dut, self.prefix + name)

    def idle(self):
        self._signal("i_psel").value = 0
        self._signal("i_penable").value = 0
        self._signal("i_pwrite").value = 0
        self._signal("i_paddr").value = 0
        self._signal("i_pwdata").value = 0
        self._signal("i_pstrb").value = 0
        self._signal("i_pprot").value = 0

    async def transfer(self, write, address, data=0, strobe=0xF, prot=0,
                       aligned=False):
        """One transfer. ``aligned`` starts the setup phase without waiting
        for an edge; the caller must then be just past a rising edge."""
        async with self.lock:
            now = get_sim_time("step")
            if not aligned and self._last_edge != now:
                await RisingEdge(self.clock)
            start = get_sim_time("step")

            # setup phase
            self._signal("i_psel").value = 1
            self._signal("i_penable").value = 0
            self._signal("i_pwrite").value = 1 if write else 0
            self._signal("i_paddr").value = address & 0xFFF
            self._signal("i_pwdata").value = data & 0xFFFFFFFF if write else 0
            self._signal("i_pstrb").value = strobe & 0xF if write else 0
            self._signal("i_pprot").value = prot & 0x7
            await RisingEdge(self.clock)

            # access phase
            self._signal("i_penable").value = 1
            waits = 0
            while True:
                await ReadOnly()
                ready = self._signal("o_pready").value
                if ready.is_resolvable and int(ready) == 1:
                    rdata = self._signal("o_prdata").value
                    error = self._signal("o_pslverr").value
                    break
                waits += 1
                if waits > self.timeout:
                    raise ApbError(f"no o_pready within {self.timeout} cycles at 0x{address:03x}")
                await RisingEdge(self.clock)
            await RisingEdge(self.clock)
            self._signal("i_psel").value = 0
            self._signal("i_penable").value = 0
            self._last_edge = get_sim_time("step")

            if not rdata.is_resolvable or not error.is_resolvable:
                raise ApbError(f"unknown read data or error at 0x{address:03x}: {rdata} {error}")
            result = ApbResult(int(rdata), bool(int(error)), waits, start,
                               self._last_edge)
            self.log.append((write, address, data, result))
            return result

    async def write(self, address, data, strobe=0xF, check=True, aligned=False):
        result = await self.transfer(True, address, data, strobe, aligned=aligned)
        if check and result.error:
            raise ApbError(f"write 0x{data:08x} to 0x{address:03x} got PSLVERR")
        return result

    async def read(self, address, check=True, aligned=False):
        result = await self.transfer(False, address, aligned=aligned)
        if check and result.error:
            raise ApbError(f"read of 0x{address:03x} got PSLVERR")
        return result.data
