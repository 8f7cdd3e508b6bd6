"""safety_log_clear_race: a fault arriving while software clears the first-error log.

From doc/units/safety.rst (Fault collector) and doc/registers.rst (HN_FLT_LOG0-2, HN_FLT_OVF):
a fault is logged when the log holds none or is cleared by CLR_LOG in the same cycle; an
enabled fault that is not logged sets HN_FLT_OVF.OVF and its source's LOST bit; a set and a
clear in one cycle: the set wins. So a fault never leaves only its status bit: it is either in
the log or OVF and LOST say it was not logged.

Each trial d (TRIALS of them): HN_FLT_STATUS, the log and HN_FLT_OVF cleared; fault A, a raw
GetS with bad parity on port A (CCP_PARITY, PORT A), logged; HN_FLT_OVF written with CLR_LOG
alone (OVF and LOST not cleared, as software does when it has not yet read them) starting at
a falling edge of apb_pclk, and d core cycles later fault B, a raw GetS with bad parity on
port B. d runs over every cycle of the APB write and past it, so B's event falls before, in
and after the cycle in which CLR_LOG takes effect. Once the write has completed and B is
answered: HN_FLT_CNT's CCP_PARITY count 2 (A and B); and either HN_FLT_LOG0 is B's record
{VALID, UNCORR, CCP_PARITY, PORT B} (B came with or after the clear), or LOG0.VALID is 0 and
HN_FLT_OVF.OVF is 1 with LOST bit CCP_PARITY (B came before it, found the log full and was
counted lost; the clear then emptied the log). Anything else (VALID 0 with OVF 0, or A's
record still there) fails the trial. The test also fails unless both outcomes occur (the
trials did not cross the clear's cycle otherwise).
"""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from dv.env.ehn_fault_regs import CLS, SRC, FaultRegs
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_raw_req import RawReqs

SEED = 4207
LINE = 64
REGION = 0x6_D800_0000
TRIALS = 56                 # d = 0 .. TRIALS - 1 core cycles (an APB write: about 35)


@pyuvm.test()
class SafetyLogClearRace(EhnBaseTest):
    SEED = SEED

    async def body(self):
        env = self.env
        await self.wait_sweep()
        regs = FaultRegs(env)
        pa, pb = 0, 1
        raw = RawReqs(self, [pa, pb])
        clr = MAP.field("HN_FLT_OVF", "CLR_LOG").put(0, 1)
        outcomes = {"logged": 0, "lost": 0}
        n = 0
        for d in range(TRIALS):
            await regs.clear_all()
            line_a = REGION + (2 * d) * LINE
            line_b = REGION + (2 * d + 1) * LINE
            for ln in (line_a, line_b):
                env.scoreboard.expect_fault_line(ln)
            raw.kept[pa].clear()
            raw.kept[pb].clear()
            raw.send({pa: line_a})
            await raw.answers(pa)
            log = await regs.read_log()
            if not self.check(log.valid and log.port == pa, f"trial {d}: fault A not logged: "
                              f"{log.text()}"):
                continue
            await FallingEdge(env.dut.apb_pclk)
            wr = cocotb.start_soon(regs.write("HN_FLT_OVF", clr))
            await self.cycles(d)
            raw.send({pb: line_b})
            await wr
            await raw.answers(pb)
            for p in (pa, pb):
                problem = raw.one_err(p)
                self.check(problem is None, f"trial {d}: {problem}")
            log = await regs.read_log()
            ovf = await regs.overflow()
            lost = await regs.lost()
            cnt = await regs.count("CCP_PARITY")
            status = await regs.status()
            self.check(cnt == 2, f"trial {d}: HN_FLT_CNT count of CCP_PARITY {cnt}, expected 2")
            self.check(status == 1 << SRC["CCP_PARITY"], f"trial {d}: HN_FLT_STATUS "
                       f"{status:#x}, expected CCP_PARITY only")
            b_logged = (log.valid, log.cls, log.src, log.port) == (
                1, CLS["UNCORR"], SRC["CCP_PARITY"], pb)
            b_lost = not log.valid and ovf == 1 and lost == 1 << SRC["CCP_PARITY"]
            what = (f"trial {d}: fault B of port {pb} {d} cycles into the CLR_LOG write: "
                    f"HN_FLT_LOG0-2 {log.text()}, HN_FLT_OVF.OVF {ovf} LOST {lost:#x}")
            if b_logged:
                outcomes["logged"] += 1
                self.check(ovf == 0, f"{what}: B logged, but OVF set with no fault lost")
            elif b_lost:
                outcomes["lost"] += 1
            else:
                self.check(False, f"{what}: B neither logged nor reported lost")
            n += 1
        self.logger.info(f"safety_log_clear_race: {n} trials, outcomes {outcomes}")
        self.check(outcomes["logged"] and outcomes["lost"], f"outcomes over {TRIALS} trials: "
                   f"{outcomes}; both B logged and B lost expected (the trials did not cross "
                   f"the cycle of the clear)")
        await regs.clear_all()
