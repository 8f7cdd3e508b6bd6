"""A GetM answered DATA with an ack count whose requester is isolated before its last Inv-Ack
(iso_getm_relay, iso_getm_relay_rsp_stop).

Specification: doc/coherent_port.rst (a GetM answered DATA with an ack count completes when
that many INV_ACKs have been relayed; the requester sends COMP_ACK only after DATA and all
ack_cnt INV_ACKs, ordering rule 6; a client may stall SNP for a bounded time and its answers
never wait for its own requests, ordering rules 2 and 3; every request is answered exactly
once, ordering rule 9); doc/units/safety.rst, Port isolation (every request of the port
outstanding when the isolation starts gets exactly one answer on its RSP or DAT link while
the client takes them; a line already offered on the DAT link is its request's one answer;
responses wait for the port only while its client takes them; a client that has stopped
taking RSP holds its entries for at most that bound); doc/units/tracker.rst, Isolation (the
isolation ends a COMP_ACK wait as if the COMP_ACK had arrived).

MESI, with A, B, C the first three MESI-class ports, line L fresh: B and C read L (both S).
B's client holds its SNP link not ready for SNP_HOLD (400) cycles (bounded). A stores to L
(one GetM, row GM with two sharers): the DATA (grant M, ack count 2) reaches A and C's
Inv-Ack is relayed to A (the construction; B's Inv waits on B's SNP link). Then software
writes HN_ISO bit A. B's hold ends and its client answers the Inv.

- "takes": A's client keeps taking RSP. Expected: the second INV_ACK is relayed to A within
  ANSWER cycles of B's answer, A's GetM completes (grant M, its store installed) and A sends
  COMP_ACK; A's txnid got one DATA, no RSPH_ERR and exactly two INV_ACKs.
- "stops": from the HN_ISO write on, A's client holds its RSP link not ready (it has stopped
  taking RSP, as a dead client). Expected: the entry still closes: HN_STATUS.TRK_IDLE reads 1
  within STOP_BOUND cycles of B's answer (the stop detection's 256 cycles and the answers);
  A's txnid got no RSPH_ERR; and, A still stopped, B and C read a fresh line L2 and B stores
  to it (GetM, C's Inv-Ack relayed to B): B's store completes within ANSWER cycles (no relay
  of another port waits for the stopped client: doc/architecture.rst, no resource one client
  can stop is shared with the other clients). Then A's RSP link is taken again, RESUME cycles
  before the release (a relay left on the link is taken by the client whose GetM it belongs
  to; whether it was sent or dropped is the pages' choice and not checked).

Both then leave isolation as the safety page says (A's client reset, sweep, HN_STATUS.IDLE,
HN_ISO_CLR: IsoRelease) and the home is idle at the end. A software isolation raises no
fault source of its own; but the directory lists A as L's owner after the GetM, so the
isolation sweep marks L and its EVICT's recall meets the isolated owner, whose snoop timeout
completes it at once (doc/units/snoop_filter.rst, Isolation sweep): the test ends with
SNP_TMO in HN_FLT_STATUS (END_FAULTS) and nothing else (no CCP_ILLEGAL for A's COMP_ACK, no
MEM_TMO), and the first-fault log names SNP_TMO with port A and line L. L is lost to the
reference model (expect_fault_line: the sweep's recall poisons it); the answers are counted
here from A's links.

The case needs three MESI-class ports (requester, two sharers): skipped in edge-pair (one).
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_err_close import ErrCloseTest, skip_fewer_mesi
from dv.tests.top.ehn_iso_release import IsoRelease

SNP_HOLD = 400          # cycles B's SNP link is held not ready
CONSTRUCT = 3000        # cycles for A's DATA and the first relayed INV_ACK
ANSWER = 3000           # cycles after B's answer for the second INV_ACK and the completion
STOP_BOUND = 256 + 3000  # cycles after B's answer for the entry to close with A stopped
RESUME = 200           # cycles for A to take what waits on its RSP link after the stop
STORE = bytes(range(0xA1, 0xA9))
LINE = 64

SKIP_WHY = "a GetM requester and two S sharers"


def skip(name):
    return skip_fewer_mesi(name, 3, SKIP_WHY)


class IsoGetmRelayTest(ErrCloseTest):
    CASE = None
    REGION = 0
    END_FAULTS = ("SNP_TMO",)
    WATCHDOG = 40000

    async def body(self):
        env = self.env
        await self.wait_sweep()
        mesi = self.need_mesi(3)
        if mesi is None:
            return
        a, b, c = mesi[:3]
        ac, bc, cc = (env.ccp[p].cache for p in (a, b, c))
        line = self.REGION
        await bc.read(line)
        await cc.read(line)
        got = (bc.line_state(line), cc.line_state(line))
        if not self.check(got == ("S", "S"), f"ports {b}, {c} hold {got} after their reads, "
                                             f"expected ('S', 'S') (construction)"):
            return
        env.scoreboard.expect_fault_line(line)
        self.expect_err_on(line)
        bd = env.ccp[b].driver
        bd.hold_ready("snp", True)
        t_hold = self.now()
        task = self.single(ac, D.REQ_GETM, line, store=(0, STORE))
        t0 = self.now()

        def rsp(opcode, txnid):
            return env.msg_log.find(port=a, link="hrsp", opcode=opcode, since=t0,
                                    txnid=txnid)

        def getm():
            return env.msg_log.first(port=a, link="req", opcode=D.REQ_GETM, since=t0)

        if not self.check(await self.until(lambda: getm() is not None, CONSTRUCT),
                          f"no GetM of port {a} seen (construction)"):
            bd.hold_ready("snp", False)
            return
        txnid = getm().txnid

        def data():
            return env.msg_log.find(port=a, link="hdat", since=t0, txnid=txnid)

        ok = await self.until(lambda: data() and rsp(D.RSPH_INV_ACK, txnid), CONSTRUCT)
        dat = data()
        seen = [(m.grant, m.ack_cnt) for m in dat]
        n_inv = len(rsp(D.RSPH_INV_ACK, txnid))
        if not self.check(ok and dat[0].grant == D.GRANT_M and dat[0].ack_cnt == 2,
                          f"port {a}'s GetM (txnid {txnid}): DATA (grant, ack count) {seen} "
                          f"and {n_inv} relayed INV_ACK in {CONSTRUCT} cycles, expected DATA "
                          f"M with ack count 2 and port {c}'s INV_ACK (construction)"):
            bd.hold_ready("snp", False)
            return
        inv_b = env.msg_log.first(port=b, link="snp", since=t0, addr=line)
        if not self.check(inv_b is None, f"port {b}'s Inv taken at cycle "
                                         f"{inv_b.cycle if inv_b else 0} while its SNP link "
                                         f"was held (construction)"):
            bd.hold_ready("snp", False)
            return
        regs = FaultRegs(env)
        t_iso = self.now()
        await regs.set_iso(1 << a)
        ad = env.ccp[a].driver
        if self.CASE == "stops":
            ad.hold_ready("hrsp", True)
        await self.cycles(max(0, SNP_HOLD - (self.now() - t_hold)))
        bd.hold_ready("snp", False)
        t_rel = self.now()
        ok = await self.until(lambda: env.msg_log.first(port=b, link="crsp", since=t_rel,
                                                        opcode=D.RSPC_INV_ACK) is not None,
                              CONSTRUCT)
        if not self.check(ok, f"port {b} did not answer its Inv within {CONSTRUCT} cycles "
                              f"of its SNP hold's end (construction)"):
            return
        t_ans = self.now()
        self.logger.info(f"{self.CASE}: GetM txnid {txnid} at {t0}, DATA at {dat[0].cycle}, "
                         f"first INV_ACK at {rsp(D.RSPH_INV_ACK, txnid)[0].cycle}, HN_ISO at "
                         f"{t_iso}, port {b}'s SNP hold {t_hold}..{t_rel}, its INV_ACK by "
                         f"{t_ans}")
        if self.CASE == "takes":
            if not await self.takes(a, txnid, task, t0, t_ans):
                return
        else:
            closed = await self.until_status("TRK_IDLE", STOP_BOUND)
            self.check(closed, f"stops: port {a} isolated and not taking RSP after its GetM's "
                               f"DATA: HN_STATUS.TRK_IDLE not 1 within {STOP_BOUND} cycles of "
                               f"port {b}'s INV_ACK (the entry never closed)")
            errs = rsp(D.RSPH_ERR, txnid)
            self.check(not errs, f"stops: port {a}'s GetM (txnid {txnid}) answered RSPH_ERR at "
                                 f"cycles {[m.cycle for m in errs]} after its DATA")
            if not closed:
                ad.hold_ready("hrsp", False)
                self.hung.append(f"port {a}'s GetM entry")
                return
            ok = await self.others_relayed(b, c, line + LINE)
            ad.hold_ready("hrsp", False)
            if not ok:
                return
            # A takes RSP again before its client is reset: a relay still offered on its
            # link (valid stays until taken) goes to the client that has the GetM, not to
            # the reset one, which would see a txnid it never used
            done = await self.until(task.done, RESUME)
            invs = rsp(D.RSPH_INV_ACK, txnid)
            self.logger.info(f"stops: A takes RSP again at {self.now()}; its GetM "
                             f"{'completed' if done else 'still open'} after {RESUME} cycles, "
                             f"INV_ACKs at {[m.cycle for m in invs]}")
        problems = await IsoRelease(self, regs).run([a], lost_lines=(line,))
        for text in problems:
            self.check(False, f"{self.CASE}: leaving isolation: {text}")
        await self.snp_tmo_logged(a, line, f"{self.CASE}: the isolation sweep's recall of "
                                           f"{line:#x} from its isolated owner, port {a}")

    async def takes(self, a, txnid, task, t0, t_ans):
        env = self.env
        ok = await self.answer(task, ANSWER, f"takes: port {a}'s GetM (txnid {txnid}), "
                                             f"isolated after its DATA")
        invs = env.msg_log.find(port=a, link="hrsp", opcode=D.RSPH_INV_ACK, since=t0,
                                txnid=txnid)
        if not ok:
            self.check(False, f"takes: port {a} got {len(invs)} of its GetM's 2 INV_ACKs "
                              f"within {ANSWER} cycles of the other sharer's INV_ACK at cycle "
                              f"{t_ans}: the GetM never completed")
            return False
        txn = task.result()
        errs = env.msg_log.find(port=a, link="hrsp", opcode=D.RSPH_ERR, since=t0,
                                txnid=txnid)
        dat = env.msg_log.find(port=a, link="hdat", since=t0, txnid=txnid)
        comp = env.msg_log.find(port=a, link="crsp", opcode=D.RSPC_COMP_ACK, since=t0,
                                hid=dat[0].hid)
        self.logger.info(f"takes: INV_ACKs at {[m.cycle for m in invs]}, COMP_ACK at "
                         f"{[m.cycle for m in comp]}, RSPH_ERR at {[m.cycle for m in errs]}")
        self.check(len(invs) == 2, f"takes: port {a}'s GetM (txnid {txnid}) got {len(invs)} "
                                   f"relayed INV_ACKs, expected 2 (its ack count)")
        self.check(not errs and len(dat) == 1,
                   f"takes: port {a}'s GetM (txnid {txnid}) got {len(dat)} DATA and "
                   f"{len(errs)} RSPH_ERR (cycles {[m.cycle for m in errs]}), expected its "
                   f"DATA only")
        self.check(not txn.failed and txn.store_done and len(comp) == 1,
                   f"takes: port {a}'s GetM failed {txn.failed}, store installed "
                   f"{txn.store_done}, {len(comp)} COMP_ACK sent: expected complete with its "
                   f"store and one COMP_ACK")
        return True

    async def others_relayed(self, b, c, line2):
        """With A still not taking RSP: B and C read a fresh line (both S), then B stores to
        it (GetM from S: DATA M with ack count 1, C's INV_ACK relayed to B). B's store must
        complete within ANSWER cycles: the relays of other ports never wait for a client
        that does not take RSP (doc/architecture.rst, no resource one client can stop is
        shared with the other clients)."""
        bc, cc = self.env.ccp[b].cache, self.env.ccp[c].cache
        for cache in (bc, cc):
            task = cocotb.start_soon(cache.read(line2))
            if not await self.answer(task, ANSWER, f"stops: port {cache.port}'s read of "
                                                   f"{line2:#x} while port A did not take RSP"):
                return False
        t2 = self.now()
        task = cocotb.start_soon(bc.write(line2, STORE))
        if not await self.answer(task, ANSWER, f"stops: port {b}'s store to {line2:#x} (GetM, "
                                               f"one INV_ACK relayed) while the isolated port "
                                               f"did not take RSP"):
            return False
        self.check(bc.line_state(line2) == "M", f"stops: port {b} holds {line2:#x} in "
                                                f"{bc.line_state(line2)} after its store")
        invs = self.env.msg_log.find(port=b, link="hrsp", opcode=D.RSPH_INV_ACK, since=t2)
        self.check(len(invs) == 1, f"stops: port {b}'s GetM of {line2:#x} got {len(invs)} "
                                   f"relayed INV_ACKs, expected port {c}'s one (construction)")
        await bc.evict(line2)
        return True

    async def until_status(self, field, cycles):
        regs = FaultRegs(self.env)
        t_end = self.now() + cycles
        while self.now() < t_end:
            if await regs.status_field(field):
                return True
            await self.cycles(20)
        return False
