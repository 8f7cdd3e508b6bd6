"""iso_rsp_burst: a port isolated while many of its reads wait gets exactly one answer per
read while its client takes its RSP link (doc/units/safety.rst, Port isolation: "A client that
takes its RSP link gets every RSPH_ERR"; every request outstanding when the isolation starts
gets exactly one answer on its RSP or DAT link; doc/coherent_port.rst, ordering rule 9).

MESI. Port A, the first MESI-class port, sends N_REQ GetS of distinct fresh lines (8 where the
tracker has fewer than 32 entries, as edge-pair's 16; 12 otherwise, as soc-cluster's 128);
memory answers their reads MEM_LAT cycles after AR. A's client keeps RSP ready high in every
cycle (no backpressure) and takes DAT. Once every read has reached memory, HN_ISO bit A is
written (the reads still wait for memory). Checked: every read is answered within ANSWER
cycles of the write, each exactly once (its DATA, or RSPH_ERR, counted by txnid from the
messages on A's links); then A leaves isolation (client reset, sweep, HN_STATUS.IDLE,
HN_ISO_CLR) and the home is idle at the end. The lines are declared lost to the reference
model (any one answer accepted, RSPH_ERR included; one never answered stays an error).

The test ends with SNP_TMO set in HN_FLT_STATUS (END_FAULTS): each read was looked up before
the isolation, so the directory names the port as the line's owner (E granted to a read of a
line no one holds), and the isolation sweep's recall of such a line meets the isolated port,
whose snoop timeout fires at once (doc/units/safety.rst, Port isolation and Timeouts).
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_iso_answers import IsoAnswerTest
from dv.tests.top.ehn_iso_release import IsoRelease

SEED = 3802
LINE = 64
REGION = 0x6_3810_0000
MEM_LAT = 400       # memory read latency of the test's lines, cycles after AR
ANSWER = 3000       # cycles after the HN_ISO write within which every read is answered
AR_WAIT = 300       # cycles for every read to reach the memory AR channel


@pyuvm.test()
class IsoRspBurst(IsoAnswerTest):
    SEED = SEED
    END_FAULTS = ("SNP_TMO",)

    async def body(self):
        env, cfg = self.env, self.cfg
        await self.wait_sweep()
        pa = next(p for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        ca = env.ccp[pa].cache
        n_req = 8 if cfg.trk_depth < 32 else 12
        lines = [REGION + k * 2 * LINE for k in range(n_req)]
        lost = set(lines)
        for ln in lines:
            env.scoreboard.expect_fault_line(ln)
        ca.expect_err = lambda line: line in lost
        for m in env.mem:
            m.slow_reads(REGION, REGION + 2 * n_req * LINE, MEM_LAT)
        t0 = env.engine.cycle
        tasks = [cocotb.start_soon(ca.read(ln)) for ln in lines]
        for _ in range(AR_WAIT):
            seen = {a & ~(LINE - 1) for m in env.mem for c, _, a in m.ar_cycles if c >= t0}
            if lost <= seen:
                break
            await self.cycles(1)
        self.check(lost <= seen, f"{len(lost - seen)} of the {n_req} reads did not reach memory "
                                 f"within {AR_WAIT} cycles")
        regs = FaultRegs(env)
        t_iso = env.engine.cycle
        await regs.set_iso(1 << pa)
        t_set = env.engine.cycle
        self.check(t_set - t0 < MEM_LAT, f"HN_ISO written {t_set - t0} cycles after the reads "
                   f"started: memory ({MEM_LAT} cycles) may already have answered")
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
        self.check(not bad, f"isolated port {pa}, {n_req} reads outstanding at the HN_ISO write: "
                            f"{len(bad)} not answered exactly once within {ANSWER} cycles: "
                            f"{'; '.join(bad)}")
        self.logger.info(f"port {pa} isolated at cycle {t_iso}: {n_err} RSPH_ERR, {n_dat} DATA "
                         f"for {n_req} reads")
        if late:
            self.hung = True
            return
        problems = await IsoRelease(self, regs).run([pa])
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
