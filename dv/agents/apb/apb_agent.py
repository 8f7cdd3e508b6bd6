"""APB4 agent: cocotbext-apb's ApbHost on the register port, on apb_pclk.

ApbHost drives PSTRB and PPROT (APB4) and waits for PREADY, so no driver of our own is needed.
Its own PSLVERR check raises inside its background task, which would end the test without
naming the access; so the agent turns it off for its accesses and compares PSLVERR itself:
a recorder samples every completed transfer (PSEL, PENABLE and PREADY high) at the falling
edge of apb_pclk, the edge ApbHost samples at, and a PSLVERR other than the caller expects is
recorded as a test error naming the access (the test goes on). read() and write() return once
the access has completed (read: None when it was answered PSLVERR); expect() reads and records
a test error on a mismatch instead of stopping, so a bring-up reads every register back.
"""

import cocotb
from cocotb.triggers import Event, FallingEdge
from cocotbext.apb import ApbBus, ApbHost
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
        self.completed = []     # (pwrite, paddr, pslverr) of every completed transfer
        self._done = Event()
        cocotb.start_soon(self._record(dut, pclk))

    async def _record(self, dut, pclk):
        def bit(sig):
            try:
                return int(sig.value)
            except ValueError:
                return None
        while True:
            await FallingEdge(pclk)
            if bit(dut.apb_psel) == 1 and bit(dut.apb_penable) == 1 and bit(dut.apb_pready) == 1:
                self.completed.append((bit(dut.apb_pwrite), bit(dut.apb_paddr),
                                       bit(dut.apb_pslverr) == 1))
                self._done.set()

    async def _access(self, kind, addr, coro, error_expected):
        """Run one host access; -> PSLVERR of its completion (a test error when it differs
        from error_expected)."""
        first = len(self.completed)
        self.host.pslverr_present = False
        result = await coro
        while len(self.completed) <= first:
            self._done.clear()
            await self._done.wait()
        err = self.completed[first][2]
        if err != error_expected:
            self.errors(f"APB {kind} {addr:#05x}: PSLVERR {int(err)}, expected "
                        f"{int(error_expected)}")
        self.accesses += 1
        self.progress()
        return err, result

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
        await self._access(f"write {data:#x} strb {strb:#x} to", addr,
                           self.host.write(addr, data, strb=strb), error_expected)

    async def read(self, addr, error_expected=False):
        err, val = await self._access("read", addr, self.host.read(addr), error_expected)
        return None if err else val

    async def expect(self, addr, value, name=""):
        val = await self.read(addr)
        if val != value:
            got = "error" if val is None else f"{val:#010x}"
            self.errors(f"register {name or hex(addr)} read {got}, expected {value:#010x}")
        else:
            self.logger.info(f"register {name or hex(addr)} = {value:#010x} as expected")
        return val
