"""iso_atomic_held: a port isolated while its ATOMIC's memory line waits for a sharer's
Inv-Ack gets exactly one answer for the ATOMIC (doc/units/safety.rst, Port isolation: every
request of the port outstanding when the isolation starts gets exactly one answer on its RSP
or DAT link while the client takes them; a request whose line comes from memory gets
RSPH_ERR, and direct transfer drops the port's lines where they wait, the atomic unit's
old-line return included; doc/coherent_port.rst, ordering rule 9).

MESI. S is the first MESI-class port; W, the requester, is the first RC port where there is
one (edge-pair), else the second MESI-class port. S reads a fresh line L (E); W reads it (RC:
GetV, row GV3; MESI-class: GetS, row GS6): S holds L in S. S then holds its SNP link not
ready for STALL cycles (a bounded stall, far below HN_TMO_SNP's reset value 4096, so no
timeout is involved) and W sends ATOMIC ADD on L (row AT2: Inv others and r; mem; DATA
none): its line comes from memory and, by doc/units/direct_transfer.rst (Atomic lines),
waits for S's Inv-Ack. Once memory has answered W's read, HN_ISO bit W is written. Checked:
W's ATOMIC is answered exactly once (DATA or RSPH_ERR, counted by txnid from the messages on
W's links) within ANSWER cycles of the stall's end; then W leaves isolation (client reset,
sweep, HN_STATUS.IDLE, HN_ISO_CLR) and the home is idle at the end. L is declared lost to
the reference model (any one answer accepted; one never answered stays an error).
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_dtx_order import mesi_ports, rc_ports, stall_link, wait_for
from dv.tests.top.ehn_iso_answers import IsoAnswerTest
from dv.tests.top.ehn_iso_release import IsoRelease

SEED = 3823
LINE = 64
REGION = 0x6_3830_0000
STALL = 800         # S's SNP stall, cycles
MEM_WAIT = 600      # cycles for memory to answer the ATOMIC's read
ANSWER = 3000       # cycles after the stall's end within which W's ATOMIC is answered
OPD = 0x0000_0000_0000_0007


@pyuvm.test()
class IsoAtomicHeld(IsoAnswerTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000

    async def body(self):
        env, cfg = self.env, self.cfg
        await self.wait_sweep()
        mesi, rc = mesi_ports(cfg), rc_ports(cfg)
        s = env.ccp[mesi[0]].cache
        w = env.ccp[rc[0] if rc else mesi[1]].cache
        line = REGION
        env.scoreboard.expect_fault_line(line)
        w.expect_err = lambda x: x == line
        await s.read(line)
        await w.read(line)
        if not self.check(s.line_state(line) == "S", f"port {s.port} holds {line:#x} in "
                          f"{s.line_state(line)} after port {w.port}'s read, expected S "
                          f"(construction)"):
            return
        t0 = env.engine.cycle
        release = stall_link(env, s.port, "snp", STALL)
        task = cocotb.start_soon(w.atomic(line + 8, D.AOP_ADD, D.ASIZE_64, OPD))
        ar = await wait_for(self, lambda: any(a & ~(LINE - 1) == line and c >= t0
                                              for m in env.mem for c, _, a in m.ar_cycles),
                            MEM_WAIT)
        done = ar and await wait_for(self, lambda: all(not m.r_pending for m in env.mem),
                                     MEM_WAIT)
        if not self.check(done and env.engine.cycle < release,
                          f"port {w.port}'s ATOMIC read of {line:#x}: AR seen {ar}, memory "
                          f"done by cycle {env.engine.cycle} (stall until {release}): the "
                          f"case needs the line in the home while port {s.port} stalls"):
            return
        regs = FaultRegs(env)
        t_iso = env.engine.cycle
        await regs.set_iso(1 << w.port)
        self.check(env.engine.cycle < release, f"HN_ISO written at cycle {env.engine.cycle}, "
                                               f"after the stall's end ({release})")
        late = await self.wait_done([task], max(0, release - env.engine.cycle) + ANSWER)
        req = env.msg_log.first(port=w.port, link="req", opcode=D.REQ_ATOMIC, since=t0)
        txnid = req.txnid if req is not None else None
        err = env.msg_log.find(port=w.port, link="hrsp", opcode=D.RSPH_ERR, since=t0,
                               txnid=txnid)
        dat = env.msg_log.find(port=w.port, link="hdat", since=t0, txnid=txnid)
        self.logger.info(f"port {w.port} isolated at cycle {t_iso}, port {s.port}'s SNP stall "
                         f"until {release}: {len(err)} RSPH_ERR, {len(dat)} DATA for the "
                         f"ATOMIC (txnid {txnid})")
        self.check(req is not None and len(err) + len(dat) == 1,
                   f"isolated port {w.port}'s ATOMIC of {line:#x} (txnid {txnid}), its line "
                   f"waiting for port {s.port}'s Inv-Ack at the HN_ISO write: {len(err)} "
                   f"RSPH_ERR, {len(dat)} DATA within {ANSWER} cycles of the stall's end, "
                   f"expected exactly one answer")
        if late:
            self.hung = True
            return
        problems = await IsoRelease(self, regs).run([w.port])
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
