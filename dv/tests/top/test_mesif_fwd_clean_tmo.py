"""mesif_fwd_clean_tmo: in MESIF, a snoop timeout of a silent clean forwarder (F) leaves
memory's copy of the line as it was.

Specification: doc/units/safety.rst, Timeouts: the line is written to memory poisoned "when
the silent target was the line's owner"; an F line is clean and memory holds it
(doc/protocol.rst, the MESIF rows: F is a clean forwarder; doc/units/direct_transfer.rst).

Case (HN_MODE.PROTO = MESIF, HN_TMO_SNP = TMO_SNP): port B (the second MESI-class port) reads
L (E); port A (the first) reads L (Fwd-GetS to B: A holds F, B S); A then takes its snoops
of L and never answers them (its monitor hands them to no client); the requester R reads L:
the Fwd-GetS to A times out (SNP_TMO). R is the third MESI-class port when there is one;
with two (edge-pair, port 1 programmed MESI-class: HN_PORTCFG1.CLASS is writable, CCP_RC_MASK
is only its reset value) R is B after B gave its S copy up (PutS: the directory keeps F with
forwarder A, so B's new GetS is forwarded to A too). An RC port or the I/O port cannot be
R: their GetV of a DIR_F line is served from memory (row GV1), no forward.

Expected: R is answered (RSPH_ERR, or DATA from memory: then memory's line, unpoisoned);
no memory write of L at all after R's request (neither poisoned nor otherwise) and memory's
copy of L equals what it held before; SNP_TMO logged (END_FAULTS). L is lost to the model
(expect_fault_line) from R's request on.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_dtx_order import mem_writes_since, mesi_ports, snoops, wait_for

SEED = 5771
LINE_L = 0x6_2B00_0000
TMO_SNP = 256
ANSWER = 3000
SETTLE = 400


@pyuvm.test()
class MesifFwdCleanTmo(EhnBaseTest):
    SEED = SEED
    END_FAULTS = ("SNP_TMO",)

    def configure(self, cfg):
        cfg.proto = D.PROTO_MESIF
        cfg.watchdog_cycles = 40000
        if len(mesi_ports(cfg)) < 2 and cfg.n_ccp >= 2:
            cfg.mesi_extra = 1 << 1

    async def body(self):
        env = self.env
        await self.wait_sweep()
        regs = FaultRegs(env)
        await self.cycles(await regs.set_tmo(snp=TMO_SNP))
        mesi = mesi_ports(self.cfg)
        if not self.check(len(mesi) >= 2, f"{len(mesi)} MESI-class ports, the case needs 2"):
            return
        a, b = env.ccp[mesi[0]], env.ccp[mesi[1]]
        line = LINE_L
        await b.cache.read(line)
        await a.cache.read(line)
        got = (a.cache.line_state(line), b.cache.line_state(line))
        if not self.check(got == ("F", "S"), f"ports {a.port}, {b.port} hold {got} after the "
                                             f"reads, expected ('F', 'S')"):
            return
        if len(mesi) >= 3:
            r = env.ccp[mesi[2]].cache
        else:
            await b.cache.evict(line)
            r = b.cache
        mem_before = env.store.line(line)
        # A takes its snoops of L and never answers them
        fwd = a.cache.on_msg
        a.monitor.listener = lambda m: None if (
            m.link == "snp" and (m.addr & ~63) == line) else fwd(m)
        env.scoreboard.expect_fault_line(line)
        for c in (a.cache, r):
            c.expect_err = lambda x: x == line
            c.lost_lines.add(line)
        t0 = env.engine.cycle
        n_err = len(r.err_answers)
        task = cocotb.start_soon(r.read(line))
        done = await wait_for(self, task.done, ANSWER)
        if not self.check(done, f"port {r.port}'s GetS of {line:#x} not answered in {ANSWER} "
                                f"cycles"):
            return
        fgs = snoops(env, a.port, line, t0, opcode=D.SNP_FWD_GETS)
        self.check(len(fgs) == 1, f"{len(fgs)} Fwd-GetS of {line:#x} to the forwarder port "
                                  f"{a.port}, expected one (the case needs the forward)")
        data, poison = task.result()
        failed = len(r.err_answers) > n_err
        if not failed:
            self.check(data == mem_before and not poison,
                       f"port {r.port}'s GetS of {line:#x} answered with DATA {data.hex()} "
                       f"poison {poison}: expected memory's line {mem_before.hex()}")
        await self.cycles(SETTLE)
        writes = mem_writes_since(env, line, t0)
        logged = [(ad, p) for m in env.mem for ad, p in m.write_log if ad & ~63 == line]
        self.check(not writes, f"memory written {len(writes)} times for {line:#x} (AW at "
                               f"{writes}; write log (addr, poison) {logged}) after the "
                               f"snoop timeout of clean forwarder port {a.port}: memory "
                               f"held the line and must be left as it was")
        self.check(env.store.line(line) == mem_before,
                   f"memory's copy of {line:#x} changed by the snoop timeout of clean "
                   f"forwarder port {a.port}")
        self.logger.info(f"R = port {r.port}: {'RSPH_ERR' if failed else 'DATA'}; memory "
                         f"writes of the line after its request: {writes}")
        a.monitor.listener = fwd
        await self.cycles(100)
        for c in {a.cache, b.cache, r}:
            await c.evict(line)
