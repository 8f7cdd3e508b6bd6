"""litmus_mp_atomic_stall: the MP litmus shape with a far atomic as the data write and a
reader that stalls its SNP link, directed.

MP (message passing, the requirements' litmus shapes): writer W: D := f(D) (an ATOMIC ADD
on the data line D), then F := 1 (a store to the flag line F); reader R: r1 := F, then
r2 := D. Forbidden: r1 = the new flag and r2 = the old D. doc/protocol.rst, Rule table: for
ATOMIC the home collects the Inv-Acks itself (ack count 0), so W's DATA, after which W goes
on to the flag, must come after R's Inv-Ack of D; R may stall its SNP link for a bounded time
(doc/coherent_port.rst, ordering rule 3).

Ports: R is the second MESI-class port and W the first; with one MESI-class port (edge-pair)
R is the MESI port and W the RC port (an RC client's ATOMIC is row AT2 too; its flag store is
a GetV, the store, and a release: PutV). R and W read D (GS to an E owner, or GetV row GV3:
R holds D in S); R holds its SNP link not ready for STALL cycles; W performs the ATOMIC, then
stores the flag (and releases); once W is done R reads F (a miss: GetS, the new flag from W
or from memory) and then D (a hit while R still holds D in S, else a miss). Checks: if r1
is the new flag, r2 is the new D (the image after the ADD, the reference model's ALU), and
W's flag store completed; the outcome is logged.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_atomic import LineImage, hexdiff
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_dtx_order import mesi_ports, rc_ports, stall_link, wait_for

SEED = 5743
REGION = 0x6_2500_0000
LINE_D = REGION
LINE_F = REGION + 0x40          # the next line: another snoop-filter set
STALL = 500
ANSWER = 3000
FLAG = bytes([0x5A] * 8)


@pyuvm.test()
class LitmusMpAtomicStall(EhnBaseTest):
    SEED = SEED

    async def body(self):
        env = self.env
        mesi = mesi_ports(self.cfg)
        if len(mesi) >= 2:
            w, r = env.ccp[mesi[0]].cache, env.ccp[mesi[1]].cache
        else:
            w, r = env.ccp[rc_ports(self.cfg)[0]].cache, env.ccp[mesi[0]].cache
        img = LineImage(self.cfg.seed)
        await r.read(LINE_D)
        await w.read(LINE_D)
        if not self.check(r.line_state(LINE_D) == "S",
                          f"reader port {r.port} holds {r.line_state(LINE_D)} in D, expected "
                          f"S (the shape needs D shared)"):
            return
        addr = LINE_D + 16
        opd = 0x77
        res = img.apply(addr, D.AOP_ADD, D.ASIZE_64, opd)
        old_flag = img.get(LINE_F)[:len(FLAG)]
        release = stall_link(env, r.port, "snp", STALL)
        t0 = env.engine.cycle

        async def writer():
            old, poison, failed = await w.atomic(addr, D.AOP_ADD, D.ASIZE_64, opd)
            self.check(not failed and not poison and old == res.old_line,
                       f"writer port {w.port}: atomic failed {failed} poisoned {poison}, old "
                       f"line {hexdiff(res.old_line, old)}")
            await w.write(LINE_F, FLAG)
            if w.rc:
                await w.release()
        task = cocotb.start_soon(writer())
        done = await wait_for(self, task.done, ANSWER + STALL)
        if not self.check(done, f"writer port {w.port} not done in {ANSWER + STALL} "
                                f"cycles"):
            return
        t_w = env.engine.cycle
        r1, _ = await r.read(LINE_F)
        r2, _ = await r.read(LINE_D)
        flag_new = r1[:len(FLAG)] == FLAG
        d_new = r2 == res.new_line
        d_old = r2 == res.old_line
        self.logger.info(f"MP: writer done at cycle {t_w} ({t_w - t0} cycles after the "
                         f"ATOMIC was started), reader's SNP stall until {release}; r1 "
                         f"{'new' if flag_new else 'old' if r1[:8] == old_flag else 'other'}"
                         f" flag, r2 {'new' if d_new else 'old' if d_old else 'other'} D")
        self.check(flag_new, f"reader port {r.port} read flag {r1[:8].hex()} after the "
                             f"writer completed its store of {FLAG.hex()}")
        self.check(not (flag_new and not d_new),
                   f"MP forbidden outcome: reader port {r.port} read the new flag and then "
                   f"{'the old' if d_old else 'another'} D ({hexdiff(res.new_line, r2)}) "
                   f"while holding D in S with its SNP link stalled until cycle {release}; "
                   f"the writer's ATOMIC completed at or before cycle {t_w}")
        for c in (r, w):
            if c.rc:
                await c.acquire()
            else:
                await c.evict(LINE_D)
                await c.evict(LINE_F)
