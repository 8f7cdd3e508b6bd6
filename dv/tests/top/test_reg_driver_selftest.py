"""reg_driver_selftest: the C driver's injection self-test and isolation calls run against the
RTL, by the route of reg_driver (sw/ehn_drv.c compiled with gcc into a shared library,
loaded with ctypes; its read32/write32 hooks run APB accesses in the simulation through
cocotb's bridge and resume). Writes are checked against the register model (PSLVERR); reads
are not, since the registers the self-test polls (HN_ERRINJ.SEL, HN_FLT_STATUS, the log)
change by hardware events the model does not follow.

Expected, from sw/ehn_drv.h and doc/units/safety.rst (Error injection, Port isolation):

1. ehn_bringup with the requirements' values: EHN_OK.
2. With reads running on port PORT (the self-test needs traffic for CCP_PAR, and a
   lookup for SF_DBL): ehn_inject_selftest(PORT) returns EHN_OK (each injection applied,
   HN_ERRINJ.SEL back to NONE, its HN_FLT_STATUS bit set and its source in the first-fault
   log), and afterwards HN_FLT_STATUS reads 0 ("Clears what it set").
3. ehn_inject(SF_SGL): EHN_OK; ehn_fault_log_read then gives VALID with SRC SF_CORR;
   ehn_fault_log_clear and ehn_fault_clear: EHN_OK, the log reads not valid.
4. ehn_isolate(PORT, 1): EHN_OK, HN_ISO reads bit PORT; ehn_isolate(PORT, 0): HN_ISO 0.
   PORT still holds the lines its reads took (E) when it is isolated, so the isolation's
   recalls of them end in snoop timeouts (doc/units/safety.rst, Port isolation): the test
   ends with SNP_TMO set in HN_FLT_STATUS (END_FAULTS).

The reads hit by the injections may be answered RSPH_ERR (a request dropped for the forced
parity error, a read that meets the forced directory error): their lines are lost to the
scoreboard's model and their clients expect the error. Not run: CCP_PAR on other ports.
"""

import random
from ctypes import byref, c_uint, c_uint32

import cocotb
import pyuvm

from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.env.ehn_regbus import RegBus
from dv.env.ehn_regmodel import MAP
from dv.tests.top import test_reg_driver as rd
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2751
PORT = 0
MAX_POLLS = 64
REGION = 0x6_B000_0000
LINE = 64


@pyuvm.test()
class RegDriverSelftest(EhnBaseTest):
    SEED = SEED
    END_FAULTS = ("SNP_TMO",)

    async def bringup(self):
        pass

    async def body(self):
        self.rc = rd.return_codes()
        self.lib = rd.build_driver(self.cfg.name)
        self.bus = RegBus(self.env)
        self.trace = []
        self.hook_errors = []
        self.dev = rd.Dev(rd.READ32(self._read32), rd.WRITE32(self._write32), None)
        await self.wait_sweep()
        n = self.cfg.n_ccp
        flt_all = MAP.field("HN_FLT_EN", "SRC").mask
        proto = MAP.enum("ehn_proto_e")["MESI"]
        rc_mask = sum(1 << p for p in range(n) if self.cfg.port_rc(p))
        cfg = rd.Bringup(proto, rc_mask, 4096, 65536, flt_all)
        ret = await self.drv("ehn_bringup", byref(cfg))
        self.expect_rc("ehn_bringup", ret, "EHN_OK")
        # traffic on PORT while the self-test runs
        self.lines = set()
        sb = self.env.scoreboard
        cache = self.env.ccp[PORT].cache
        cache.expect_err = lambda line: line in self.lines
        self.stop = False
        traffic = cocotb.start_soon(self.reads(cache, sb))
        # the self-test's SF_DBL recovers way 0 of the next looked-up set (EhnModel.
        # expect_sf_dbl): its line, if any, is recalled from every MESI-class port
        sb.expect_sf_dbl(self.cfg.sf_sets)
        ret = await self.drv("ehn_inject_selftest", c_uint(PORT), c_uint(MAX_POLLS))
        self.expect_rc("ehn_inject_selftest", ret, "EHN_OK")
        regs = FaultRegs(self.env)
        status = await regs.status()
        self.check(status == 0, f"HN_FLT_STATUS {status:#x} after ehn_inject_selftest "
                                f"(it clears what it set)")
        sel = MAP.enum("ehn_errinj_sel_e")
        ret = await self.drv("ehn_inject", c_uint(sel["SF_SGL"]), c_uint(0), c_uint(MAX_POLLS))
        self.expect_rc("ehn_inject(SF_SGL)", ret, "EHN_OK")
        await self.cycles(50)
        log = rd.FaultLog()
        ret = await self.drv("ehn_fault_log_read", byref(log))
        self.expect_rc("ehn_fault_log_read", ret, "EHN_OK")
        self.check(log.valid == 1 and log.src == SRC["SF_CORR"],
                   f"ehn_fault_log_read after SF_SGL: valid {log.valid} src {log.src}, "
                   f"expected valid 1 src SF_CORR ({SRC['SF_CORR']})")
        ret = await self.drv("ehn_fault_log_clear")
        self.expect_rc("ehn_fault_log_clear", ret, "EHN_OK")
        ret = await self.drv("ehn_fault_clear", c_uint32(flt_all))
        self.expect_rc("ehn_fault_clear", ret, "EHN_OK")
        log = rd.FaultLog()
        await self.drv("ehn_fault_log_read", byref(log))
        self.check(log.valid == 0, "the log still holds a fault after ehn_fault_log_clear")
        self.stop = True
        await traffic
        ret = await self.drv("ehn_isolate", c_uint(PORT), c_uint(1))
        self.expect_rc("ehn_isolate on", ret, "EHN_OK")
        self.check(await regs.iso() == 1 << PORT, f"HN_ISO after ehn_isolate({PORT}, 1)")
        ret = await self.drv("ehn_isolate", c_uint(PORT), c_uint(0))
        self.expect_rc("ehn_isolate off", ret, "EHN_OK")
        self.check(await regs.iso() == 0, f"HN_ISO after ehn_isolate({PORT}, 0)")
        for text in self.hook_errors:
            self.env.error(text)
        for line in self.lines:
            if cache.rc:
                await cache.acquire()
            else:
                await cache.evict(line)

    async def reads(self, cache, sb):
        rng = random.Random(self.cfg.seed)
        k = 0
        while not self.stop:
            line = REGION + k * LINE
            k += 1
            self.lines.add(line)
            sb.expect_fault_line(line)
            await cache.read(line)
            if cache.rc:
                await cache.acquire()
            else:
                await cache.evict(line)
            await self.cycles(rng.randint(5, 40))

    # -- hooks -------------------------------------------------------------------------------
    def _read32(self, ctx, offset, value):
        try:
            err, val = rd.resume(self.bus.read)(offset)
            self.trace.append(("r", offset, val))
            value[0] = 0 if val is None else val
            return 1 if err else 0
        except BaseException as exc:    # an exception must not cross into C
            self.hook_errors.append(f"read32 hook at {offset:#x}: {exc!r}")
            return 1

    def _write32(self, ctx, offset, data):
        try:
            err = rd.resume(self.bus.check_write)(offset, data, 0xF, "driver")
            self.trace.append(("w", offset, data))
            return 1 if err else 0
        except BaseException as exc:
            self.hook_errors.append(f"write32 hook at {offset:#x}: {exc!r}")
            return 1

    async def drv(self, name, *args):
        return await rd.call(getattr(self.lib, name), byref(self.dev), *args)

    def expect_rc(self, name, ret, exp):
        self.check(ret == self.rc[exp], f"{name} returned {ret}, expected {exp} "
                   f"({self.rc[exp]})")
