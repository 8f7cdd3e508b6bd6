"""The safety manager's registers and outputs as the fault tests see them.

Written from doc/registers.rst and doc/units/safety.rst; addresses, fields and encodings
come from the register description through the register model (dv/env/ehn_regmodel.py),
never from the RTL include.

- FaultRegs: APB reads and writes of HN_FLT_STATUS, HN_FLT_LOG0-2, HN_FLT_OVF, HN_ERRINJ,
  HN_ISO (write-one-to-set), HN_ISO_CLR (write 1 to release a port; refused with PSLVERR while
  the isolation sweep runs), HN_ISO_SWEEP, HN_FLT_FATAL, HN_CTRL and the timeout registers;
  read_log() decodes the first-fault log into a FaultLog; lost() and count() read
  HN_FLT_OVF.LOST and a source's HN_FLT_CNTn count; expected_class() gives a source's class
  from HN_FLT_FATAL and the base classes of doc/units/safety.rst ("Fault sources and
  classes").
- FaultPins: watches irq_fault and fault_n of the wrapper every cycle and keeps the cycle of
  every change, so a test measures when a fault was detected without an APB read.
- SOURCES: which log fields each source supplies (the table's PORT, TRK and ADDR columns,
  typed in from the page).
"""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.ehn_regmodel import MAP, reg_has

SRC = MAP.enum("ehn_flt_src_e")
CLS = MAP.enum("ehn_flt_class_e")
SEL = MAP.enum("ehn_errinj_sel_e")
SRC_NAME = {v: k for k, v in SRC.items()}
CLS_NAME = {v: k for k, v in CLS.items()}
FLT_ALL = MAP.field("HN_FLT_EN", "SRC").mask

# doc/units/safety.rst, "Fault sources and classes": base class and the fields supplied
# (PORT, TRK, ADDR; DIR_TAG also WAY, not kept here). A field a source does not supply is
# logged as zero.
SOURCES = {
    "CCP_PARITY": ("UNCORR", True, False, False),
    "CCP_ILLEGAL": ("UNCORR", True, False, False),
    "SF_CORR": ("CORR", False, False, False),
    "SF_UNCORR": ("UNCORR", True, True, True),
    "REQ_TMO": ("UNCORR", True, True, True),
    "SNP_TMO": ("UNCORR", True, True, True),
    "MEM_TMO": ("UNCORR", True, True, True),
    "MEM_RESP": ("UNCORR", False, True, True),
    "IOP_PROTO": ("UNCORR", True, False, False),
    "DIR_STATE": ("UNCORR", False, True, True),
    "CCP_TMO": ("UNCORR", True, False, False),
    "DIR_TAG": ("UNCORR", False, False, True),
}


@dataclass
class FaultLog:
    valid: int
    cls: int
    src: int
    port: int
    trk: int
    addr: int

    def text(self):
        return (f"{{valid {self.valid}, class {CLS_NAME.get(self.cls, self.cls)}, src "
                f"{SRC_NAME.get(self.src, self.src)}, port {self.port}, trk {self.trk}, "
                f"addr {self.addr:#x}}}")


class FaultRegs:
    def __init__(self, env):
        self.apb = env.apb
        self.fatal = MAP.field("HN_FLT_FATAL", "SRC").reset   # as last written here
        self.reset()

    def reset(self):
        """The values the core reset leaves (call after a reset of the home)."""
        self.fatal = MAP.field("HN_FLT_FATAL", "SRC").reset
        self.tmo = {n: MAP.field(n, "CYCLES").reset
                    for n in ("HN_TMO_SNP", "HN_TMO_REQ", "HN_TMO_MEM")}

    async def read(self, name):
        val = await self.apb.read(MAP.addr(name))
        return 0 if val is None else val

    async def write(self, name, value):
        await self.apb.write(MAP.addr(name), value)

    async def status(self):
        return MAP.field("HN_FLT_STATUS", "SRC").get(await self.read("HN_FLT_STATUS"))

    async def read_log(self):
        l0 = await self.read("HN_FLT_LOG0")
        lo = await self.read("HN_FLT_LOG1")
        hi = await self.read("HN_FLT_LOG2")
        f = lambda reg, fld, v: MAP.field(reg, fld).get(v)  # noqa: E731
        addr = (f("HN_FLT_LOG2", "ADDR_HI", hi) << 32) | f("HN_FLT_LOG1", "ADDR_LO", lo)
        return FaultLog(f("HN_FLT_LOG0", "VALID", l0), f("HN_FLT_LOG0", "CLASS", l0),
                        f("HN_FLT_LOG0", "SRC", l0), f("HN_FLT_LOG0", "PORT", l0),
                        f("HN_FLT_LOG0", "TRK", l0), addr)

    async def overflow(self):
        return MAP.field("HN_FLT_OVF", "OVF").get(await self.read("HN_FLT_OVF"))

    async def lost(self):
        """HN_FLT_OVF.LOST: bit k, an enabled fault of source k was not logged."""
        return MAP.field("HN_FLT_OVF", "LOST").get(await self.read("HN_FLT_OVF"))

    async def count(self, src_name):
        """The source's HN_FLT_CNTn count (enabled events since its status bit was cleared)."""
        src = SRC[src_name]
        reg = f"HN_FLT_CNT{src // 4}"
        return MAP.field(reg, f"SRC{src % 4}").get(await self.read(reg))

    async def clear_status(self):
        await self.write("HN_FLT_STATUS", FLT_ALL)

    async def clear_log(self, ovf=True):
        """CLR_LOG; with ovf also OVF and every LOST bit (where the description has them)."""
        val = MAP.field("HN_FLT_OVF", "CLR_LOG").put(0, 1)
        if ovf:
            val = MAP.field("HN_FLT_OVF", "OVF").put(val, 1)
            if reg_has("HN_FLT_OVF", "LOST"):
                val |= MAP.field("HN_FLT_OVF", "LOST").mask
        await self.write("HN_FLT_OVF", val)

    async def clear_all(self):
        await self.clear_status()
        await self.clear_log()

    async def set_fatal(self, mask):
        self.fatal = mask
        await self.write("HN_FLT_FATAL", MAP.field("HN_FLT_FATAL", "SRC").put(0, mask))

    def expected_class(self, src_name):
        if (self.fatal >> SRC[src_name]) & 1:
            return CLS["FATAL"]
        return CLS[SOURCES[src_name][0]]

    async def inject(self, sel_name, port=0):
        val = MAP.field("HN_ERRINJ", "SEL").put(0, SEL[sel_name])
        val = MAP.field("HN_ERRINJ", "PORT").put(val, port)
        await self.write("HN_ERRINJ", val)

    async def inject_sel(self):
        return MAP.field("HN_ERRINJ", "SEL").get(await self.read("HN_ERRINJ"))

    async def set_tmo(self, snp=None, req=None, mem=None):
        """Write the timeouts; returns the cycles to wait before a timer started counts with
        the new values: a change restarts the time base (doc/units/safety.rst, Timeouts:
        the new step is taken at the end of the cycle the change is seen in, the count
        restarts one cycle later), so 8 cycles cover that and the register write's
        completion."""
        wait = 0
        for name, val in (("HN_TMO_SNP", snp), ("HN_TMO_REQ", req), ("HN_TMO_MEM", mem)):
            if val is not None and val != self.tmo[name]:
                wait = 8
                await self.write(name, val)
                self.tmo[name] = val
        return wait

    async def set_iso(self, mask):
        """HN_ISO written with mask: the ports whose bits are 1 are isolated (write-one-to-set;
        a 0 releases nothing)."""
        await self.write("HN_ISO", MAP.field("HN_ISO", "PORTS").put(0, mask))

    async def iso(self):
        return MAP.field("HN_ISO", "PORTS").get(await self.read("HN_ISO"))

    async def iso_clr(self, mask, refused=False):
        """HN_ISO_CLR written with mask (the ports whose bits are 1 released); refused: the
        write must complete with PSLVERR (the isolation sweep runs), else without."""
        reg = MAP.reg("HN_ISO_CLR")
        await self.apb.write(reg.offset, reg.fields[0].put(0, mask), error_expected=refused)

    async def sweep(self):
        """(BUSY, SETS_LEFT) of HN_ISO_SWEEP."""
        v = await self.read("HN_ISO_SWEEP")
        return (MAP.field("HN_ISO_SWEEP", "BUSY").get(v),
                MAP.field("HN_ISO_SWEEP", "SETS_LEFT").get(v))

    async def wait_sweep_done(self, reads=400):
        """Read HN_ISO_SWEEP until BUSY is 0: the SETS_LEFT values read while busy, and True
        once it ended (False after `reads` reads)."""
        left = []
        for _ in range(reads):
            busy, sets_left = await self.sweep()
            if not busy:
                return left, True
            left.append(sets_left)
        return left, False

    async def status_field(self, name):
        return MAP.field("HN_STATUS", name).get(await self.read("HN_STATUS"))

    async def wait_idle(self, reads=200):
        """Read HN_STATUS until IDLE is 1 (True) or `reads` reads have passed (False)."""
        for _ in range(reads):
            if await self.status_field("IDLE"):
                return True
        return False


def tmo_step(tmo):
    """Time-base step P = ceil(HN_TMO / 8) (doc/units/safety.rst, Timeouts)."""
    return (tmo + 7) // 8


def tmo_window(tmo):
    """Cycles from a timer's start event to its due register (doc/units/safety.rst,
    Timeouts, detection bound): the first tick 1 to P cycles after the start, eight more
    steps of P, one cycle for the register, so 8P + 2 to 9P + 1; within the page's general
    bound HN_TMO + 2 to HN_TMO + P + 8, and 4098 to 4609 for HN_TMO = 4096 as the page
    says."""
    p = tmo_step(tmo)
    return 8 * p + 2, 9 * p + 1


class FaultPins:
    """irq_fault and fault_n of the wrapper: (cycle, value) of every change."""

    def __init__(self, dut, cycle):
        self.dut = dut
        self.cycle = cycle
        self.irq = []
        self.fault_n = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        last_irq = last_fn = None
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            irq = int(self.dut.irq_fault.value)
            fn = int(self.dut.fault_n.value)
            if irq != last_irq:
                self.irq.append((self.cycle(), irq))
                last_irq = irq
            if fn != last_fn:
                self.fault_n.append((self.cycle(), fn))
                last_fn = fn

    def first_rise(self, since):
        """Cycle of the first rise of irq_fault at or after `since` (None if none)."""
        return next((c for c, v in self.irq if c >= since and v), None)

    def fault_n_low_since(self, since):
        return next((c for c, v in self.fault_n if c >= since and not v), None)
