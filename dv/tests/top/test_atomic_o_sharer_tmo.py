"""atomic_o_sharer_tmo: an ATOMIC of a DIR_O line whose owner answers its Fwd-GetM while a
sharer's Inv-Ack times out is answered exactly once, and the owner's dirty line is not lost.

Specification: doc/protocol.rst, row AT3 (DIR_O, requester not the owner: I, owner none, clr;
FGM; Inv others and r; owner; DATA none; cmp) and the Rule table (for ATOMIC the home collects
the Inv-Acks itself); doc/coherent_port.rst, ordering rule 9 (every request message is
answered exactly once); doc/units/safety.rst, Timeouts (a snoop timeout completes the entry as
if the silent target had answered without data; a missing Inv-Ack is relayed as given; each
entry has exactly one outcome, DATA or RSPH_ERR, never neither); the requirements (a silent
client is detected, contained and reported, never a hang).

MOESI, HN_TMO_SNP = 256. With A, B, C the first three MESI-class ports: A stores to a fresh
line L (M); B reads L (row GS7: A holds O with its dirty data, B holds S); B's client then
never sees snoops of L (so never answers them); C sends ATOMIC ADD on L (row AT3: Fwd-GetM
to A, which answers with its dirty line at once, and Inv to B, which never answers).
Expected, from the pages above and the reference model's ALU (dv/model/ehn_atomic.py):

- C's ATOMIC is answered within TMO_ANSWER cycles (one snoop timeout and its messages):
  either DATA (GRANT_NONE, the old line = A's line, unpoisoned) or RSPH_ERR, and no second
  answer to its txnid follows within WATCH_CYCLES;
- HN_FLT_STATUS has SNP_TMO and the log names port B and L;
- after B is isolated, reset and released (doc/integration.rst, Interrupt and fault
  handling), a read of L returns, for the DATA outcome, the model's result line (A's line
  with the addition), and for the RSPH_ERR outcome A's line or a poisoned line (the line
  treated as lost and reported); never memory's older copy unpoisoned (A's store lost).

The case needs three MESI-class ports (an owner, a silent sharer and a requester other than
both): skipped in edge-pair (one), run in soc-cluster. The scoreboard's model takes L as a
lost line (expect_fault_line), as in snp_tmo_inv_after_data; the checks above are the
test's own.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.model.ehn_atomic import atomic_op, operand_line
from dv.tests.top.ehn_atomic import hexdiff
from dv.tests.top.ehn_err_close import ErrCloseTest, skip_fewer_mesi

SEED = 3467
REGION = 0x6_5A00_0000
TMO_SNP = 256
TMO_ANSWER = 3000       # one snoop timeout (at most 256 + 32 + 9 cycles) and the messages
WATCH_CYCLES = 800      # after the answer: more than two snoop timeout periods
A_BYTES = bytes(range(0x41, 0x49))
OPD_OFF = 16
OPD = 0x0000_0001_0000_0005

SKIP = skip_fewer_mesi("atomic_o_sharer_tmo", 3, "a DIR_O owner, a silent sharer and an "
                       "ATOMIC requester")


@pyuvm.test(skip=SKIP)
class AtomicOSharerTmo(ErrCloseTest):
    SEED = SEED
    PROTO = D.PROTO_MOESI

    async def body(self):
        env, sb = self.env, self.env.scoreboard
        await self.wait_sweep()
        mesi = self.need_mesi(3)
        if mesi is None:
            return
        a, b, c = mesi[:3]
        ac, bc, cc = (env.ccp[p].cache for p in (a, b, c))
        await self.cycles(await self.regs.set_tmo(snp=TMO_SNP))
        line = REGION
        owned = bytearray(env.store.line(line))
        owned[0:len(A_BYTES)] = A_BYTES
        owned = bytes(owned)
        addr = line + OPD_OFF
        res = atomic_op(owned, operand_line(addr, D.ASIZE_64, OPD), addr, D.AOP_ADD,
                        D.ASIZE_64)
        await ac.write(line, A_BYTES)
        await bc.read(line)
        got = (ac.line_state(line), bc.line_state(line))
        if not self.check(got == ("O", "S"), f"ports {a}, {b} hold {got} after the read, "
                                             f"expected ('O', 'S') (construction, GS7)"):
            return
        sb.expect_fault_line(line)
        self.expect_err_on(line)
        self.silence(b, line)
        t = self.now()
        task = cocotb.start_soon(cc.atomic(addr, D.AOP_ADD, D.ASIZE_64, OPD))
        if not await self.answer(task, TMO_ANSWER, f"port {c}'s ATOMIC ADD of {addr:#x} "
                                                   f"(owner {a} answered, sharer {b} silent)"):
            await self.regs.clear_all()
            return
        old, poison, failed = task.result()
        log = env.msg_log
        req = log.first(port=c, link="req", since=t, addr=line)
        fwd = log.first(port=a, link="snp", since=t, addr=line)
        inv = log.first(port=b, link="snp", since=t, addr=line)
        self.check(fwd is not None and fwd.opcode == D.SNP_FWD_GETM and inv is not None
                   and inv.opcode == D.SNP_INV,
                   f"snoops: to port {a} {None if fwd is None else fwd.opcode}, to port {b} "
                   f"{None if inv is None else inv.opcode}: expected Fwd-GetM and Inv (AT3)")
        if not failed:
            self.check(not poison and old == res.old_line,
                       f"port {c}'s ATOMIC DATA: poisoned {poison}, old line "
                       f"{hexdiff(res.old_line, old)} (expected port {a}'s line)")
        await self.snp_tmo_logged(b, line, "the silent sharer's Inv")
        ans_cycle = self.now()
        await self.cycles(WATCH_CYCLES)
        if req is not None:
            extra = [m for m in log.find(port=c, link="hrsp", since=ans_cycle,
                                         txnid=req.txnid)
                     if m.opcode not in (D.RSPH_RETRY, D.RSPH_CREDIT)]
            extra += log.find(port=c, link="hdat", since=ans_cycle, txnid=req.txnid)
            self.check(not extra, f"port {c}'s ATOMIC txnid {req.txnid} answered again after "
                                  f"its answer (cycle {ans_cycle}): "
                                  f"{[(m.link, m.opcode, m.cycle) for m in extra]}")
        if await self.leave_isolation(b):
            await self.regs.clear_all()
            what = f"after port {c}'s ATOMIC ({'RSPH_ERR' if failed else 'DATA'})"
            if not await self.final_read(ac, line, what, failed, res.new_line, owned):
                return
            await self.give_up(line)
        await self.regs.clear_all()

    async def final_read(self, cache, line, what, failed, new_line, owned):
        """The read of L after the ATOMIC: the model's result line (DATA outcome); A's line
        or a poisoned line (RSPH_ERR outcome); never another unpoisoned value."""
        n_err = len(self.errs(cache, line))
        task = cocotb.start_soon(cache.read(line))
        if not await self.answer(task, 3000, f"{what}: port {cache.port}'s read of "
                                             f"{line:#x}"):
            return False
        data, poison = task.result()
        if not self.check(not self.errs(cache, line)[n_err:],
                          f"{what}: port {cache.port}'s read of {line:#x} answered RSPH_ERR, "
                          f"expected DATA"):
            return False
        if not failed:
            return self.check(not poison and data == new_line,
                              f"{what}: port {cache.port} read {line:#x} poisoned {poison}, "
                              f"{hexdiff(new_line, data)} (expected the atomic's result)")
        return self.check(poison or data == owned,
                          f"{what}: port {cache.port} read {line:#x} unpoisoned as "
                          f"{hexdiff(owned, data)}: port {self.mesi_ports()[0]}'s dirty line "
                          f"is lost and not reported")
