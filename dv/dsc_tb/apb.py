"""APB3 master for cocotb."""

from collections import namedtuple

from cocotb.simtime import get_sim_time
from cocotb.triggers import Lock, ReadOnly, RisingEdge

ApbResult = namedtuple("ApbResult", "data error")


class ApbError(Exception):
    pass


def _bit(handle):
    value = handle.value
    if not value.is_resolvable:
        raise ApbError(f"{handle._name} is {value}")
    return int(value)


class ApbMaster:
    """Drives an APB3 slave whose ports are named <prefix>psel, <prefix>penable and so on.

    Signals are driven just after a rising edge and the slave's PREADY,
    PRDATA and PSLVERR are sampled in the read-only phase before the edge that
    ends the access cycle. Transfers issued by concurrent tasks are
    serialized, and a transfer that follows another in the same task or in a
    waiting task starts its setup phase in the cycle after the previous access
    phase, with no idle cycle.
    """

    def __init__(self, dut, clk=None, prefix="s_apb_", timeout_cycles=64):
        self.clk = clk if clk is not None else dut.clk
        self.psel = getattr(dut, prefix + "psel")
        self.penable = getattr(dut, prefix + "penable")
        self.pwrite = getattr(dut, prefix + "pwrite")
        self.paddr = getattr(dut, prefix + "paddr")
        self.pwdata = getattr(dut, prefix + "pwdata")
        self.prdata = getattr(dut, prefix + "prdata")
        self.pready = getattr(dut, prefix + "pready")
        self.pslverr = getattr(dut, prefix + "pslverr")
        self.timeout_cycles = timeout_cycles
        self.lock = Lock()
        self.transfers = 0
        self.wait_cycles = 0
        self._end_time = None
        self.idle()

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0

    async def read(self, addr, aligned=False):
        """Read a word. Returns (data, error)."""
        return await self.transfer(addr, None, aligned)

    async def write(self, addr, data, aligned=False):
        """Write a word. Returns (data, error), data being PRDATA as sampled."""
        return await self.transfer(addr, data, aligned)

    async def transfer(self, addr, data=None, aligned=False):
        """Run one transfer, a write when data is given.

        With aligned set the caller has just awaited a rising edge, and the
        setup phase is driven in the current cycle. A transfer called in the
        time step in which the previous one ended follows it back to back.
        Otherwise the setup phase starts after the next rising edge. The
        access phase is held until PREADY is high, for at most timeout_cycles
        cycles.
        """
        async with self.lock:
            if not (aligned or get_sim_time() == self._end_time):
                await RisingEdge(self.clk)

            # setup
            self.psel.value = 1
            self.penable.value = 0
            self.pwrite.value = 0 if data is None else 1
            self.paddr.value = addr
            self.pwdata.value = 0 if data is None else data & 0xFFFF_FFFF
            await RisingEdge(self.clk)

            # access
            self.penable.value = 1
            waited = 0
            while True:
                await ReadOnly()
                if _bit(self.pready):
                    break
                waited += 1
                if waited > self.timeout_cycles:
                    raise ApbError(f"no PREADY after {waited} cycles at 0x{addr:03x}")
                await RisingEdge(self.clk)
            error = bool(_bit(self.pslverr))
            rdata = self.prdata.value
            rdata = rdata.to_unsigned() if rdata.is_resolvable else None
            if data is None and rdata is None:
                raise ApbError(f"PRDATA unresolved in read of 0x{addr:03x}")
            await RisingEdge(self.clk)

            # the transfer ends at this edge; a queued transfer overrides the idle values
            self.idle()
            self._end_time = get_sim_time()
            self.transfers += 1
            self.wait_cycles += waited
        return ApbResult(rdata, error)

    async def burst(self, ops):
        """Run transfers back to back. ops holds (addr, data or None). Returns the results."""
        results = []
        for addr, data in ops:
            results.append(await self.transfer(addr, data))
        return results
