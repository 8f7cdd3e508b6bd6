"""APB4 agent: cocotbext-apb's ApbHost on the register port, on apb_pclk.

ApbHost drives PSTRB and PPROT (APB4), waits for PREADY and compares PSLVERR with the
error the caller expects (it raises otherwise), so no driver of our own is needed.
read() and write() return once the access has completed; expect() reads and records a
test error on a mismatch instead of stopping, so a bring-up reads every register back.
"""

from cocotbext.apb import ApbBus, ApbHost
from cocotbext.apb.constants import APBSlvErr
from pyuvm import uvm_component

APB_SIGNALS = ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "prdata",
               "pready", "pslverr"]


class ApbAgent(uvm_component):
    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.host = None
        self.errors = None
        self.progress = None
        self.accesses = 0

    def bind(self, dut, pclk, errors, progress):
        bus = ApbBus(dut, "apb", signals=APB_SIGNALS[:6] + ["prdata", "pready"],
                     optional_signals=["pstrb", "pprot", "pslverr"])
        self.host = ApbHost(bus, pclk, timeout_max=1000)
        self.host.return_int = True
        self.host.log.setLevel("WARNING")
        self.errors = errors
        self.progress = progress

    def reset(self):
        """Kill the access in flight and drive the bus idle. cocotbext-apb's restart drops
        only PSEL and PENABLE; an interrupted write's PWRITE, PADDR, PWDATA and PSTRB would
        stay on the bus and turn the next read into a write of stale data."""
        self.host.clear()
        self.host._restart()
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            sig = getattr(self.host.bus, name, None)
            if sig is not None:
                sig.value = 0

    async def write(self, addr, data, strb=0xF, error_expected=False):
        try:
            await self.host.write(addr, data, strb=strb, error_expected=error_expected)
        except APBSlvErr as exc:
            self.errors(f"APB write {addr:#05x} = {data:#x} strb {strb:#x}: {exc}")
        self.accesses += 1
        self.progress()

    async def read(self, addr, error_expected=False):
        try:
            val = await self.host.read(addr, error_expected=error_expected)
        except APBSlvErr as exc:
            self.errors(f"APB read {addr:#05x}: {exc}")
            val = None
        self.accesses += 1
        self.progress()
        return val

    async def expect(self, addr, value, name=""):
        val = await self.read(addr)
        if val != value:
            got = "error" if val is None else f"{val:#010x}"
            self.errors(f"register {name or hex(addr)} read {got}, expected {value:#010x}")
        else:
            self.logger.info(f"register {name or hex(addr)} = {value:#010x} as expected")
        return val
