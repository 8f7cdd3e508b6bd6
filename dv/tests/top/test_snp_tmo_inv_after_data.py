"""snp_tmo_inv_after_data: a GetM served by the owner's line while a sharer's Inv-Ack times out
is answered exactly once (doc/coherent_port.rst, ordering rule 9: every request message is
answered exactly once; doc/units/tracker.rst, Error completion, SNP kind: RSPH_ERR only when
the line was to come from the silent owner; doc/units/safety.rst, Timeouts: a missing Inv-Ack
is relayed as if answered, and a forwarded line that committed restarts the snoop timer).

MOESI, HN_TMO_SNP = 256. With A, B, C the first three MESI-class ports: A stores to a fresh
line L (M); B reads L (row GS7: A holds O with its dirty data, B holds S); B's client then
never sees snoops of L (so never answers them); C sends one GetM of L with a store (row GM7:
Fwd-GetM to A, Inv to B). Expected:

- C receives DATA with grant M and ack count 1, the line A held (memory's line with A's
  bytes), from A's forward;
- at the snoop timeout, HN_FLT_STATUS has SNP_TMO and the log names port B and L; the home
  relays the missing Inv-Ack to C (RSPH_INV_ACK with C's txnid) and C sends COMP_ACK;
- no other answer to C's txnid follows within WATCH_CYCLES after the COMP_ACK (two snoop
  timeout periods): an RSPH_ERR there is the failure;
- C holds L in M with A's and C's bytes; after B is isolated, reset and released
  (doc/integration.rst, Interrupt and fault handling), A and B read L as C wrote it.

The case needs three MESI-class ports: skipped in edge-pair (one), run in soc-cluster. The
scoreboard's model takes L as a lost line (expect_fault_line: the timeout's relayed Inv-Ack is
not a client answer it can see), so a second answer to C's txnid is also its error (an
answer that matches no outstanding request); the checks above are the test's own.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_err_close import ErrCloseTest, skip_fewer_mesi

SEED = 3451
REGION = 0x6_5800_0000
TMO_SNP = 256
TMO_ANSWER = 2000       # C's transaction ends within one snoop timeout plus its messages
WATCH_CYCLES = 800      # after the COMP_ACK: more than two snoop timeout periods
A_BYTES = bytes(range(0x21, 0x29))
C_BYTES = bytes(range(0xB1, 0xB9))
C_OFF = 24

SKIP = skip_fewer_mesi("snp_tmo_inv_after_data", 3, "an owner, a silent sharer and a GetM "
                       "requester")


@pyuvm.test(skip=SKIP)
class SnpTmoInvAfterData(ErrCloseTest):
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
        exp = bytearray(env.store.line(line))
        exp[0:len(A_BYTES)] = A_BYTES
        await ac.write(line, A_BYTES)
        await bc.read(line)
        got = (ac.line_state(line), bc.line_state(line))
        if not self.check(got == ("O", "S"), f"ports {a}, {b} hold {got} after the read, "
                                             f"expected ('O', 'S') (construction, GS7)"):
            return
        sb.expect_fault_line(line)
        self.silence(b, line)
        t = self.now()
        task = self.single(cc, D.REQ_GETM, line, store=(C_OFF, C_BYTES))
        if not await self.answer(task, TMO_ANSWER, f"port {c}'s GetM of {line:#x}"):
            return
        txn = task.result()
        req = env.msg_log.first(port=c, link="req", since=t, addr=line)
        txnid = req.txnid if req is not None else txn.txnid
        log = env.msg_log
        data = log.first(port=c, link="hdat", since=t, txnid=txnid)
        self.check(not txn.failed and data is not None and data.grant == D.GRANT_M
                   and data.ack_cnt == 1 and data.data == bytes(exp) and not data.poison,
                   f"port {c}'s GetM: failed {txn.failed}, DATA "
                   f"{None if data is None else (data.grant, data.ack_cnt, data.poison)}: "
                   f"expected DATA grant M, ack count 1, unpoisoned, port {a}'s line")
        if data is not None and data.data != bytes(exp):
            self.check(False, f"port {c}'s DATA {data.data.hex()}, expected port {a}'s line "
                              f"{bytes(exp).hex()}")
        fwd = log.first(port=a, link="snp", since=t, addr=line)
        inv = log.first(port=b, link="snp", since=t, addr=line)
        self.check(fwd is not None and fwd.opcode == D.SNP_FWD_GETM and inv is not None
                   and inv.opcode == D.SNP_INV,
                   f"snoops: to port {a} {None if fwd is None else fwd.opcode}, to port {b} "
                   f"{None if inv is None else inv.opcode}: expected Fwd-GetM and Inv (GM7)")
        acks = log.find(port=c, link="hrsp", opcode=D.RSPH_INV_ACK, since=t, txnid=txnid)
        self.check(len(acks) == 1, f"{len(acks)} relayed Inv-Acks to port {c} (expected 1, "
                                   f"relayed for the silent sharer)")
        comp = log.first(port=c, link="crsp", opcode=D.RSPC_COMP_ACK, since=t)
        self.check(comp is not None, f"no COMP_ACK from port {c}")
        await self.snp_tmo_logged(b, line, "the silent sharer's Inv")
        await self.cycles(WATCH_CYCLES)
        after = comp.cycle if comp is not None else t
        extra = [m for m in log.find(port=c, link="hrsp", since=after, txnid=txnid)
                 if m.opcode not in (D.RSPH_RETRY, D.RSPH_CREDIT)]
        self.check(not extra, f"port {c}'s GetM txnid {txnid} answered again after its "
                              f"COMP_ACK (cycle {after}): hrsp opcodes "
                              f"{[(m.opcode, m.cycle) for m in extra]}")
        self.check(cc.line_state(line) == "M", f"port {c} holds {line:#x} in "
                                               f"{cc.line_state(line)}, expected M")
        exp[C_OFF:C_OFF + len(C_BYTES)] = C_BYTES
        if await self.leave_isolation(b, lost_lines=[line]):
            await self.regs.clear_all()
            for p in (a, b):
                if not await self.read_served(env.ccp[p].cache, line, f"port {p} after "
                                              f"port {c}'s GetM", data=bytes(exp),
                                              poison=False):
                    break
            else:
                await self.give_up(line)
        await self.regs.clear_all()
