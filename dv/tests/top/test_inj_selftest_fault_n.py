"""inj_selftest_fault_n: the driver's snoop-filter self-test with SF_UNCORR fatal, watched on
the fault_n pin: the per-source fatal mask set and restored around it.

From doc/units/safety.rst (Error injection, the driver self-test table: none of the self-tests
pulls fault_n low; SF_DBL raises SF_UNCORR, whose HN_FLT_FATAL bit is set at reset) and
sw/ehn_drv.h (ehn_selftest: the source's fatal bit cleared for the test and restored after
its status bit is clear, its HN_FLT_EN bit set and restored). The C driver runs by the route
of reg_driver (sw/ehn_drv.c compiled with gcc into a shared library, loaded with ctypes, its
read32/write32 hooks APB accesses in the simulation).

1. ehn_bringup with the requirements' values: EHN_OK; HN_FLT_FATAL read (its reset value:
   SF_UNCORR among its bits).
2. With reads of fresh lines running on port 0 (the self-test needs a lookup; its lines are
   lost to the model, since the injected way's recovery may recall them), ehn_selftest(SF_DBL)
   returns EHN_OK; irq_fault rose during the call (SF_UNCORR was raised) and fault_n stayed
   high every cycle from the call's start to 200 cycles after its return (watched on the
   pins, FaultPins).
3. After it: HN_FLT_FATAL reads the value of step 1 (restored, SF_UNCORR fatal again),
   HN_FLT_EN the value of step 1, HN_FLT_STATUS 0 (the test cleared what it set).
4. Then the same injection made directly (HN_ERRINJ.SEL = SF_DBL with the reset fatal mask):
   fault_n falls (the mask was restored: SF_UNCORR is fatal again), and the status is
   cleared at the end.

Catches: a self-test that leaves the fatal bit set during the injection (fault_n falls in
step 2), or does not restore it (step 3, and fault_n stays high in step 4).
Cycle count: about 2 x SF_SETS + 200 (sweep), the self-test (a few hundred cycles of APB
accesses) and step 4: about 2,000 cycles in edge-pair, 6,000 in soc-cluster.
"""

from ctypes import byref, c_uint

import cocotb
import pyuvm

from dv.env.ehn_fault_regs import FaultPins, FaultRegs
from dv.env.ehn_regbus import RegBus
from dv.env.ehn_regmodel import MAP
from dv.tests.top import test_reg_driver as rd
from dv.tests.top.test_reg_driver_selftest import RegDriverSelftest

SEED = 4331
PORT = 0
MAX_POLLS = 64
AFTER = 200


@pyuvm.test()
class InjSelftestFaultN(RegDriverSelftest):
    """The driver route and its hooks, the reads on port 0 and bringup() of
    reg_driver_selftest; its own body."""
    SEED = SEED
    END_FAULTS = ()

    def now(self):
        return self.env.engine.cycle

    async def body(self):
        env = self.env
        self.rc = rd.return_codes()
        self.lib = rd.build_driver(self.cfg.name)
        self.bus = RegBus(env)
        self.trace = []
        self.hook_errors = []
        self.dev = rd.Dev(rd.READ32(self._read32), rd.WRITE32(self._write32), None)
        await self.wait_sweep()
        n = self.cfg.n_ccp
        flt_all = MAP.field("HN_FLT_EN", "SRC").mask
        proto = MAP.enum("ehn_proto_e")["MESI"]
        rc_mask = sum(1 << p for p in range(n) if self.cfg.port_rc(p))
        ret = await self.drv("ehn_bringup", byref(rd.Bringup(proto, rc_mask, 4096, 65536,
                                                             flt_all)))
        self.expect_rc("ehn_bringup", ret, "EHN_OK")
        regs = FaultRegs(env)
        fatal0 = await regs.read("HN_FLT_FATAL")
        en0 = await regs.read("HN_FLT_EN")
        uncorr = 1 << MAP.enum("ehn_flt_src_e")["SF_UNCORR"]
        self.check(MAP.field("HN_FLT_FATAL", "SRC").get(fatal0) & uncorr,
                   f"HN_FLT_FATAL {fatal0:#x} without SF_UNCORR before the self-test")
        pins = FaultPins(env.dut, self.now)
        pins.start()
        self.lines = set()
        cache = env.ccp[PORT].cache
        cache.expect_err = lambda line: line in self.lines
        self.stop = False
        traffic = cocotb.start_soon(self.reads(cache, env.scoreboard))
        await self.cycles(2)
        t0 = self.now()
        sel = MAP.enum("ehn_errinj_sel_e")
        ret = await self.drv("ehn_selftest", c_uint(sel["SF_DBL"]), c_uint(0),
                             c_uint(MAX_POLLS))
        self.expect_rc("ehn_selftest(SF_DBL)", ret, "EHN_OK")
        await self.cycles(AFTER)
        t1 = self.now()
        self.check(pins.first_rise(t0) is not None, "irq_fault never rose during the SF_DBL "
                   "self-test: SF_UNCORR was not raised")
        low = pins.fault_n_low_since(t0)
        self.check(low is None, f"fault_n fell at cycle {low} during the SF_DBL self-test "
                   f"(cycles {t0} to {t1}): the fatal mask was not set around it")
        fatal1 = await regs.read("HN_FLT_FATAL")
        en1 = await regs.read("HN_FLT_EN")
        status = await regs.status()
        self.check(fatal1 == fatal0, f"HN_FLT_FATAL {fatal1:#x} after the self-test, "
                   f"{fatal0:#x} before: not restored")
        self.check(en1 == en0, f"HN_FLT_EN {en1:#x} after the self-test, {en0:#x} before")
        self.check(status == 0, f"HN_FLT_STATUS {status:#x} after the self-test (it clears "
                   f"what it set)")
        # the same injection made directly: SF_UNCORR is fatal again
        await regs.clear_all()
        t2 = self.now()
        await regs.inject("SF_DBL")
        for _ in range(100):
            if pins.fault_n_low_since(t2) is not None:
                break
            await self.cycles(10)
        self.check(pins.fault_n_low_since(t2) is not None, "fault_n did not fall for an "
                   "SF_DBL injection made after the self-test (SF_UNCORR fatal again)")
        self.stop = True
        await traffic
        await regs.clear_all()
        for text in self.hook_errors:
            self.env.error(text)
        for line in self.lines:
            if cache.rc:
                await cache.acquire()
            elif cache.line_state(line) != "I":
                await cache.evict(line)

