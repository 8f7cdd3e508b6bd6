"""mem_bresp_lost_poison: a write-back answered SLVERR on its first attempt and on its retry is
abandoned; what memory then holds for the line is unknown, so the next reads of the line are
poisoned, and the fault log holds the line's address (doc/units/memory_interface.rst, B
responses, errors and freeing; doc/units/safety.rst, Fault sources and classes: MEM_RESP,
UNCORR).

The first MESI-class port stores the whole line (GetM) and replaces it (PutM); both B
responses of the line's write are SLVERR (the memory agent's inject_error for the line,
writes only, count 2; the agent still writes its store at each B, so memory's contents are
the written line, which the home cannot know). Once the two error B responses have been seen
(at most LOST_WAIT cycles), the same port and then every other port read the line.

Checked:
- the write was issued twice (the first attempt and its retry) and the line's write was never
  acknowledged OKAY;
- every read of the line after the abandoned write returns DATA poisoned (a read that
  returns the line unpoisoned would hand out data the home cannot vouch for);
- HN_FLT_STATUS holds MEM_RESP (the end-of-test check: MEM_RESP is declared, nothing else),
  the first-error log (HN_FLT_LOG0-2) names MEM_RESP with class UNCORR (FATAL where
  HN_FLT_FATAL sets it) and the line's address, and HN_FLT_CNT counts two MEM_RESP events
  (the retry's and the lost write's);
- the scoreboard is told the line is lost (a poisoned answer is accepted for it); every other
  message and memory write is checked as in every test.
The fault caught: an abandoned write that frees its entry and lets later reads take memory's
copy unpoisoned, and a lost write that is not reported with its address.

Cycles: about 3,000 in either configuration.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import CLS_NAME, SRC, FaultRegs
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 6102
LINE = 64
ADDR = 0x6_2000_0040
LOST_WAIT = 2000


@pyuvm.test()
class MemBrespLostPoison(EhnBaseTest):
    SEED = SEED
    END_FAULTS = ("MEM_RESP",)

    def configure(self, cfg):
        cfg.watchdog_cycles = 20000

    def b_errors(self):
        return sum(1 for m in self.env.mem for a, _ in m.write_log if a == ADDR)

    async def body(self):
        regs = FaultRegs(self.env)
        for m in self.env.mem:
            m.set_write_timing(latency=50)
        await self.cycles(50)
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        w = mesi[0]
        wc = self.env.ccp[w].cache
        data = bytes((0x3C + 5 * i) & 0xFF for i in range(LINE))
        await wc.write(ADDR, data)
        self.env.scoreboard.expect_fault_line(ADDR)
        for a in self.env.ccp:
            a.cache.expect_err = lambda line: line == ADDR
        for m in self.env.mem:
            m.inject_error(ADDR, ADDR + LINE, D.AXI_RESP_SLVERR, kinds=("write",), count=2)
        await wc.evict(ADDR)
        for _ in range(LOST_WAIT // 10):
            if self.b_errors() >= 2:
                break
            await self.cycles(10)
        await self.cycles(50)
        n = self.b_errors()
        self.check(n == 2, f"line {ADDR:#x}: {n} writes answered (expected the first attempt "
                           f"and its retry, both SLVERR) within {LOST_WAIT} cycles")
        for p in [w] + [q for q in range(self.cfg.n_ccp) if q != w]:
            c = self.env.ccp[p].cache
            if c.rc:
                await c.acquire()
            got, poison = await c.read(ADDR)
            self.check(poison, f"port {p}'s read of line {ADDR:#x} after its write-back was "
                               f"abandoned (SLVERR to the write and to its retry) returned "
                               f"the line not poisoned")
            await c.evict(ADDR)
        log = await regs.read_log()
        self.logger.info(f"fault log after the lost write: {log.text()}")
        cls = regs.expected_class("MEM_RESP")
        self.check(log.valid and log.src == SRC["MEM_RESP"] and log.cls == cls
                   and log.addr == ADDR,
                   f"fault log {log.text()}: expected MEM_RESP, class {CLS_NAME[cls]}, "
                   f"address {ADDR:#x}")
        cnt = await regs.count("MEM_RESP")
        self.check(cnt == 2, f"HN_FLT_CNT counts {cnt} MEM_RESP events, expected 2 (the "
                             f"retried write and the lost one)")
