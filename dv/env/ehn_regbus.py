"""Register accesses checked against the register model (dv/env/ehn_regmodel.py).

RegBus drives each access with the environment's cocotbext-apb ApbHost and observes the bus
itself: a recorder samples every completed transfer (PSEL, PENABLE and PREADY high) at the
falling edge of apb_pclk, the edge at which ApbHost samples too, and keeps PWRITE, PADDR,
PRDATA and PSLVERR. An access therefore returns its PSLVERR instead of stopping the test, and
an access that completes twice, or a completion no access asked for, is seen.

A write that isolates a port not isolated before starts the snoop filter's isolation sweep
(doc/units/safety.rst, Port isolation), whose status (HN_ISO_SWEEP, HN_STATUS.SWEEP_BUSY) the
mirror cannot time: check_write() then reads HN_ISO_SWEEP until BUSY is 0 (at most
SWEEP_READS reads, a test error otherwise) before the next checked access, so that every
checked access meets the sweep ended.

check_read() and check_write() apply the access to the mirror (RegMirror) and record a test
error when PSLVERR or PRDATA differ from its prediction; check_map() reads every address of
the map (built or not) and compares. PRDATA of a write and of a read answered with PSLVERR
is expected to be zero (doc/units/register_block.rst, "Register table as built").
"""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, FallingEdge

from dv.env.ehn_regmodel import MAP, RegMirror, reg_has

SWEEP_READS = 400


@dataclass
class ApbDone:
    write: bool
    addr: int
    rdata: object               # int, or None when not all bits are 0 or 1
    err: bool
    time_ns: float


def _int(sig):
    try:
        return int(sig.value)
    except ValueError:
        return None


class RegBus:
    def __init__(self, env, mirror=None):
        self.env = env
        self.dut = env.dut
        self.host = env.apb.host
        self.mirror = mirror or RegMirror(env.cfg.params)
        self.log = []               # every completed transfer, in order
        self.done = Event()
        self.accesses = 0
        self.checks = 0
        self._rec = cocotb.start_soon(self._record())

    async def _record(self):
        d = self.dut
        while True:
            await FallingEdge(d.apb_pclk)
            if _int(d.apb_psel) == 1 and _int(d.apb_penable) == 1 and _int(d.apb_pready) == 1:
                self.log.append(ApbDone(_int(d.apb_pwrite) == 1, _int(d.apb_paddr),
                                        _int(d.apb_prdata), _int(d.apb_pslverr) == 1,
                                        cocotb.utils.get_sim_time("ns")))
                self.done.set()

    def error(self, text):
        self.env.error(text)

    # -- raw accesses ------------------------------------------------------------------------
    async def _access(self, write, addr, data=0, strb=0xF):
        first = len(self.log)
        self.host.pslverr_present = False   # PSLVERR is taken from the recorder, not checked
        try:
            if write:
                await self.host.write(addr, data, strb=strb)
            else:
                await self.host.read(addr)
        finally:
            self.host.pslverr_present = True
        while len(self.log) <= first:
            self.done.clear()
            await self.done.wait()
        got = self.log[first:]
        kind = "write" if write else "read"
        if len(got) != 1:
            self.error(f"APB {kind} {addr:#05x}: {len(got)} completions seen, expected one")
        c = got[-1]
        if c.write != write or c.addr != addr:
            self.error(f"APB {kind} {addr:#05x}: completion seen for "
                       f"{'write' if c.write else 'read'} {c.addr}")
        self.accesses += 1
        self.env.apb.progress()
        return c

    async def read(self, addr):
        """-> (pslverr, prdata)."""
        c = await self._access(False, addr)
        return c.err, c.rdata

    async def write(self, addr, data, strb=0xF):
        """-> (pslverr, prdata)."""
        c = await self._access(True, addr, data, strb)
        return c.err, c.rdata

    # -- accesses checked against the mirror ------------------------------------------------
    def _name(self, addr):
        reg = self.mirror.lookup(addr)
        return reg.name if reg else f"{addr:#05x}"

    async def check_read(self, addr, what=""):
        exp_err, exp = self.mirror.read(addr)
        err, val = await self.read(addr)
        self.checks += 1
        where = f"read {self._name(addr)}{' (' + what + ')' if what else ''}"
        if err != exp_err:
            self.error(f"{where}: PSLVERR {int(err)}, expected {int(exp_err)}")
        elif val != exp:
            got = "X" if val is None else f"{val:#010x}"
            self.error(f"{where}: PRDATA {got}, expected {exp:#010x}")
        return err, val

    async def check_write(self, addr, data, strb=0xF, what=""):
        iso_before = self.mirror.values.get("HN_ISO", 0)
        exp_err, reason = self.mirror.write(addr, data, strb)
        err, val = await self.write(addr, data, strb)
        self.checks += 1
        where = (f"write {self._name(addr)} = {data:#010x} strb {strb:#x}"
                 f"{' (' + what + ')' if what else ''}")
        if err != exp_err:
            self.error(f"{where}: PSLVERR {int(err)}, expected {int(exp_err)}"
                       f"{' (' + reason + ')' if reason else ''}")
        if val != 0:
            self.error(f"{where}: PRDATA {val} during a write, expected 0")
        if not err and self.mirror.values.get("HN_ISO", 0) & ~iso_before:
            await self.wait_sweep(where)
        return err

    async def wait_sweep(self, what):
        """Read HN_ISO_SWEEP (unchecked) until BUSY is 0; the mirror is told."""
        if not reg_has("HN_ISO_SWEEP", "BUSY"):
            return
        busy = MAP.field("HN_ISO_SWEEP", "BUSY")
        for _ in range(SWEEP_READS):
            err, val = await self.read(MAP.addr("HN_ISO_SWEEP"))
            if not err and val is not None and busy.get(val) == 0:
                self.mirror.set_sweep(False)
                return
        self.error(f"{what}: HN_ISO_SWEEP.BUSY not 0 in {SWEEP_READS} reads after the write")

    async def wait_idle(self, polls=50):
        """Read HN_STATUS until IDLE is 1 (at most polls reads); the mirror is told. An
        entry may free a few cycles after the last message of its request."""
        idle = MAP.field("HN_STATUS", "IDLE")
        for _ in range(polls):
            err, val = await self.read(MAP.addr("HN_STATUS"))
            if not err and val is not None and idle.get(val) == 1:
                self.mirror.set_idle(True)
                return True
        self.error(f"HN_STATUS.IDLE not 1 in {polls} reads with no request outstanding")
        return False

    async def check_map(self, what=""):
        """Read every register of the description (built or not) and compare."""
        for reg in MAP.regs.values():
            await self.check_read(reg.offset, what)
