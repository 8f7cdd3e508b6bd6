"""iso_release_mesif_fwd: in MESIF, a port that was the forwarder (F) of clean lines is
isolated, its client reset and the port released as doc/units/safety.rst (Port isolation,
Leaving isolation) says; afterwards no line may still name it as forwarder.

Ports A, B, C: the first three MESI-class ports.
1. Four clean lines L0..L3, each read by B (E) and then by A: A holds each in F, B in S
   (checked from the clients' states).
2. HN_ISO bit A; A's client reset (its caches are empty afterwards); HN_ISO_SWEEP read until
   BUSY is 0 and HN_STATUS until IDLE is 1; HN_ISO_CLR bit A, accepted (IsoRelease).
3. At once: A GetS L0; C GetM L1; B GetM L2; C GetS L3.
Expected (the lines are clean and memory holds them; A holds nothing): every request answered
within ANSWER cycles; A's GetS of L0 not refused (no RSPH_ERR); both GetS answered DATA with
memory's data, unpoisoned, from memory: a memory read of the line after the release and no
Fwd-GetS of it to any port (a forward to A, which holds nothing, is answered SNP_ACK and
leaves the requester unanswered: doc/units/direct_transfer.rst, Known weaknesses); both GetM
served. The home is idle at the end (EhnBaseTest.drain).

The reference model is told of the release (release_port: A taken out of the lines' sharers,
each F line with A as forwarder becoming S with no forwarder, as the isolation sweep leaves
it), so it checks the requests of step 3 against the directory a non-holder A meets; the
checks above are this test's own, against the memory store.

Reach: the case needs three MESI-class ports (a forwarder, a sharer that had the line in E,
and a third reader). edge-pair has one MESI-class port (port 1 is RC; an RC client is never
a holder, so no line reaches F there): the test is skipped in any configuration with fewer
than three MESI-class ports and runs in soc-cluster.
"""

import os

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_iso_answers import IsoAnswerTest, mesi_ports
from dv.tests.top.ehn_iso_release import IsoRelease

SEED = 3307
LINE = 64
REGION = 0x6_3300_0000
N_LINES = 4
ANSWER = 3000       # cycles within which every request of step 3 must be answered


_CONFIG = os.environ.get("EHN_CONFIG", "")
SKIP = bool(_CONFIG) and len(mesi_ports(_CONFIG)) < 3
if SKIP:
    print(f"SKIP iso_release_mesif_fwd in {_CONFIG}: fewer than three MESI-class ports, so no "
          "line has a forwarder, a sharer and a third reader (no F state without a second "
          "MESI-class holder)", flush=True)


@pyuvm.test(skip=SKIP)
class IsoReleaseMesifFwd(IsoAnswerTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.proto = D.PROTO_MESIF

    async def body(self):
        env, cfg = self.env, self.cfg
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        self.check(len(mesi) >= 3, f"{len(mesi)} MESI-class ports: the case needs three")
        if len(mesi) < 3:
            return
        await self.wait_sweep()
        pa, pb, pc = mesi[:3]
        ca, cb, cc = (env.ccp[p].cache for p in (pa, pb, pc))
        lines = [REGION + k * LINE for k in range(N_LINES)]

        # 1. A in F, B in S on every line
        for ln in lines:
            await cb.read(ln)
            await ca.read(ln)
            got = (ca.line_state(ln), cb.line_state(ln))
            self.check(got == ("F", "S"), f"line {ln:#x}: ports {pa}, {pb} hold {got} after "
                       f"the reads by {pb} then {pa}, expected ('F', 'S')")

        # 2. isolate A, reset its client, release it
        regs = FaultRegs(env)
        await regs.set_iso(1 << pa)
        got = await regs.iso()
        self.check(got == 1 << pa, f"HN_ISO reads {got:#x} after writing {1 << pa:#x}")
        problems = await IsoRelease(self, regs).run([pa], lost_lines=lines)
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
        env.scoreboard.release_port(pa, lines)
        t_rel = env.engine.cycle
        errs0 = {p: len(env.ccp[p].cache.err_answers) for p in (pa, pb, pc)}

        # 3. the four requests at once
        l0, l1, l2, l3 = lines
        named = [(f"port {pa} GetS of L0 {l0:#x}", ca.read(l0)),
                 (f"port {pc} GetM of L1 {l1:#x}", cc.write(l1, bytes([0xC1] * 8))),
                 (f"port {pb} GetM of L2 {l2:#x}", cb.write(l2, bytes([0xB2] * 8))),
                 (f"port {pc} GetS of L3 {l3:#x}", cc.read(l3))]
        tasks = [(what, cocotb.start_soon(co)) for what, co in named]
        await self.wait_done([t for _, t in tasks], ANSWER)
        late = [what for what, t in tasks if not t.done()]
        self.check(not late, f"not answered within {ANSWER} cycles after the release of port "
                             f"{pa}: {'; '.join(late)}")
        for p in (pa, pb, pc):
            new = env.ccp[p].cache.err_answers[errs0[p]:]
            self.check(not new, f"port {p} got RSPH_ERR after the release of port {pa}: "
                                f"{[(n, hex(a)) for n, a, _ in new]}")
        for (what, t), (p, ln) in zip((tasks[0], tasks[3]), ((pa, l0), (pc, l3))):
            if t.done():
                data, poison = t.result()
                self.check(data == env.store.line(ln) and not poison,
                           f"{what}: DATA other than memory's line (poison {poison})")
            rd = [a for m in env.mem for c, _, a in m.ar_cycles
                  if c >= t_rel and a & ~(LINE - 1) == ln]
            self.check(bool(rd), f"{what}: no memory read of the line after the release (the "
                                 f"line is clean: DATA comes from memory)")
            fwd = [m for m in env.msg_log.find(link="snp", opcode=D.SNP_FWD_GETS, since=t_rel)
                   if m.addr == ln]
            self.check(not fwd, f"{what}: Fwd-GetS to port(s) {sorted({m.port for m in fwd})} "
                                f"after the release (no port holds the line in F)")
        self.logger.info(f"after the release of port {pa}: {len(late)} requests unanswered")
        if late:
            self.hung = True
            return
        for c, ln in ((ca, l0), (cc, l1), (cb, l2), (cc, l3), (cb, l0), (cb, l1), (cb, l3)):
            await c.evict(ln)
