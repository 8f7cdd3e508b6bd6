"""iso_dat_committed: a port isolated while its reads' lines are being delivered over a slow
DAT link gets exactly one answer per read (doc/units/safety.rst, Port isolation: every request
of the port outstanding when the isolation starts gets exactly one answer on its RSP or DAT
link while the client takes them; a line not yet offered on the link is discarded and the
RSPH_ERR is the answer, a line already offered completes there; doc/coherent_port.rst,
ordering rule 3: a client may stall hdat for a bounded time, and ordering rule 9: every
request message is answered exactly once).

MESI. Port A, the first MESI-class port, sends N_REQ GetS of distinct fresh lines; memory
answers them after its default latency. From before the reads, A's client takes its DAT
link at a slow pace: ready high for one cycle in every PACE cycles (a bounded stall, the
beats are taken). Once the first of the lines has reached A (its DATA on A's link), HN_ISO
bit A is written; from the write on A's client takes DAT in every cycle again. Checked: every
read is answered within ANSWER cycles of the write, each exactly once (its DATA, or RSPH_ERR,
counted by txnid from the messages on A's links); then A leaves isolation (client reset,
sweep, HN_STATUS.IDLE, HN_ISO_CLR) and the home is idle at the end. The lines are declared
lost to the reference model (any one answer accepted, RSPH_ERR included; one never answered
stays an error).

The test ends with SNP_TMO set in HN_FLT_STATUS (END_FAULTS), as iso_rsp_burst: each read
was looked up before the isolation, so the directory names A as the owner of lines it may
not hold, and the isolation sweep's recall of such a line meets the isolated port.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_iso_answers import IsoAnswerTest
from dv.tests.top.ehn_iso_release import IsoRelease

SEED = 3811
LINE = 64
REGION = 0x6_3820_0000
N_REQ = 8           # fits edge-pair's 16 entries with room for the home's own
PACE = 16           # A's DAT ready: high one cycle in every PACE cycles until the HN_ISO write
FIRST_WAIT = 3000   # cycles for the first line to reach A
ANSWER = 3000       # cycles after the HN_ISO write within which every read is answered


@pyuvm.test()
class IsoDatCommitted(IsoAnswerTest):
    SEED = SEED
    END_FAULTS = ("SNP_TMO",)

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000

    async def body(self):
        env, cfg = self.env, self.cfg
        await self.wait_sweep()
        pa = next(p for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        agent = env.ccp[pa]
        ca, drv = agent.cache, agent.driver
        lines = [REGION + k * 2 * LINE for k in range(N_REQ)]
        lost = set(lines)
        for ln in lines:
            env.scoreboard.expect_fault_line(ln)
        ca.expect_err = lambda line: line in lost
        pacing = [True]

        async def pace():
            while pacing[0]:
                drv.hold_ready("hdat", True)
                await self.cycles(PACE - 1)
                if not pacing[0]:
                    break
                drv.hold_ready("hdat", False)
                await self.cycles(1)
            drv.hold_ready("hdat", False)

        pacer = cocotb.start_soon(pace())
        t0 = env.engine.cycle
        tasks = [cocotb.start_soon(ca.read(ln)) for ln in lines]
        first = None
        for _ in range(FIRST_WAIT // 5):
            first = env.msg_log.first(port=pa, link="hdat", since=t0)
            if first is not None:
                break
            await self.cycles(5)
        if not self.check(first is not None, f"no DATA reached port {pa} within {FIRST_WAIT} "
                                             f"cycles of its reads (construction)"):
            pacing[0] = False
            return
        regs = FaultRegs(env)
        t_iso = env.engine.cycle
        await regs.set_iso(1 << pa)
        pacing[0] = False
        await pacer
        n_before = len(env.msg_log.find(port=pa, link="hdat", since=t0))
        late = await self.wait_done(tasks, ANSWER)
        txnid = {}
        for m in env.msg_log.find(port=pa, link="req", since=t0):
            txnid.setdefault(m.addr & ~(LINE - 1), m.txnid)
        n_err = n_dat = 0
        bad = []
        for ln in lines:
            t = txnid.get(ln)
            err = [m for m in env.msg_log.find(port=pa, link="hrsp", opcode=D.RSPH_ERR,
                                               since=t0) if m.txnid == t]
            dat = [m for m in env.msg_log.find(port=pa, link="hdat", since=t0) if m.txnid == t]
            n_err += len(err)
            n_dat += len(dat)
            if len(err) + len(dat) != 1:
                bad.append(f"{ln:#x} (txnid {t}): {len(err)} RSPH_ERR, {len(dat)} DATA")
        self.logger.info(f"port {pa} isolated at cycle {t_iso} ({n_before} DATA by the end of "
                         f"the write): {n_err} RSPH_ERR, {n_dat} DATA for {N_REQ} reads")
        self.check(not bad, f"isolated port {pa}, {N_REQ} reads outstanding at the HN_ISO "
                            f"write, DAT link paced 1 in {PACE}: {len(bad)} not answered "
                            f"exactly once within {ANSWER} cycles: {'; '.join(bad)}")
        if late:
            self.hung = True
            return
        problems = await IsoRelease(self, regs).run([pa])
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
