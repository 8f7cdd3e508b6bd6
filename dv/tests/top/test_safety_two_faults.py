"""safety_two_faults: two faults of one source on two ports in one cycle, none lost.

From doc/units/safety.rst (Fault collector: no fault lost; automatic isolation) and
doc/registers.rst (HN_FLT_LOG0-2, HN_FLT_OVF, HN_ISO): two events of one source in one cycle
are both recorded or counted, both reach automatic isolation when fatal, and HN_FLT_OVF says
what was not logged.

HN_CTRL.ISO_AUTO = 1 and CCP_PARITY in HN_FLT_FATAL; ports A and B are the first two ports
(edge-pair: 0 and 1). One raw GetS with bad parity per port, queued in the same step with no
other traffic, so both REQs are taken in the same cycle (checked: otherwise the case is not
shown and the test fails). Expected:

- each REQ answered once, RSPH_ERR;
- HN_ISO reads A and B (each fatal event that names a coherent port isolates it);
- HN_FLT_STATUS: CCP_PARITY only; HN_FLT_LOG0 {VALID, FATAL, CCP_PARITY, PORT A} (the lowest
  port first), TRK and ADDR zero (the source supplies neither);
- HN_FLT_CNT0's CCP_PARITY count 2 (one per port named in the cycle);
- HN_FLT_OVF.OVF = 1 and LOST bit CCP_PARITY: B's event is not in the one-entry log, so the
  overflow says it (and its source) was not logged;
- irq_fault high, fault_n low (a fatal class is set).

Then both ports leave isolation (IsoRelease), the faults are cleared (irq_fault low, fault_n
high) and both ports read a fresh line with the memory's data.
"""

import pyuvm

from dv.env.ehn_fault_regs import CLS, SRC, FaultRegs
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_iso_release import IsoRelease
from dv.tests.top.ehn_raw_req import RawReqs

SEED = 4206
LINE = 64
REGION = 0x6_D000_0000


@pyuvm.test()
class SafetyTwoFaults(EhnBaseTest):
    SEED = SEED

    def now(self):
        return self.env.engine.cycle

    async def body(self):
        env = self.env
        await self.wait_sweep()
        regs = FaultRegs(env)
        pa, pb = 0, 1
        raw = RawReqs(self, [pa, pb])
        lines = {pa: REGION, pb: REGION + LINE}
        for ln in lines.values():
            env.scoreboard.expect_fault_line(ln)
        await regs.set_fatal(regs.fatal | (1 << SRC["CCP_PARITY"]))
        ctrl = MAP.field("HN_CTRL", "ISO_AUTO").put(MAP.field("HN_CTRL", "EN").put(0, 1), 1)
        await regs.write("HN_CTRL", ctrl)
        await regs.clear_all()
        t = self.now()
        raw.send(lines)
        hs = await raw.handshakes(t, [pa, pb])
        self.check(len(hs) == 2 and hs[pa] == hs[pb], f"REQ handshakes with bad parity: {hs}; "
                   f"both in one cycle expected (the case is not shown otherwise)")
        for p in (pa, pb):
            await raw.answers(p)
            problem = raw.one_err(p)
            self.check(problem is None, f"{problem}")
        await self.cycles(10)
        got = await regs.iso()
        want = (1 << pa) | (1 << pb)
        self.check(got == want, f"HN_ISO reads {got:#x} after fatal parity errors of ports {pa} "
                   f"and {pb} in one cycle with ISO_AUTO, expected {want:#x}")
        status = await regs.status()
        self.check(status == 1 << SRC["CCP_PARITY"], f"HN_FLT_STATUS {status:#x}, expected "
                   f"CCP_PARITY only")
        log = await regs.read_log()
        exp = (1, CLS["FATAL"], SRC["CCP_PARITY"], pa, 0, 0)
        have = (log.valid, log.cls, log.src, log.port, log.trk, log.addr)
        self.check(have == exp, f"HN_FLT_LOG0-2 {log.text()}: expected {{valid 1, FATAL, "
                   f"CCP_PARITY, port {pa}, trk 0, addr 0}}")
        cnt = await regs.count("CCP_PARITY")
        self.check(cnt == 2, f"HN_FLT_CNT count of CCP_PARITY {cnt} after two events in one "
                   f"cycle, expected 2")
        ovf = await regs.overflow()
        lost = await regs.lost()
        self.check(ovf == 1 and lost == 1 << SRC["CCP_PARITY"], f"HN_FLT_OVF.OVF {ovf} LOST "
                   f"{lost:#x}: port {pb}'s event is in no log, expected OVF 1 and LOST "
                   f"{1 << SRC['CCP_PARITY']:#x} (CCP_PARITY)")
        await self.cycles(4)
        irq, fault_n = int(env.dut.irq_fault.value), int(env.dut.fault_n.value)
        self.check(irq == 1 and fault_n == 0, f"irq_fault {irq} fault_n {fault_n} with a fatal "
                   f"CCP_PARITY set (expected 1 and 0)")
        rel = IsoRelease(self, regs, raw)
        problems = await rel.run([pa, pb])
        await regs.clear_all()
        await self.cycles(6)
        irq, fault_n = int(env.dut.irq_fault.value), int(env.dut.fault_n.value)
        self.check(irq == 0 and fault_n == 1, f"irq_fault {irq} fault_n {fault_n} after "
                   f"HN_FLT_STATUS was cleared")
        problems += await rel.reads_ok({p: REGION + (8 + p) * LINE for p in (pa, pb)})
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
