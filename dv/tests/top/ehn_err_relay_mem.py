"""A GetM closed by RSPH_ERR at a memory timeout while a sharer's Inv is still held, and the
requester's next GetM with the same txnid (err_relay_mem).

Specification: doc/coherent_port.rst, Error response (RSPH_ERR closes the request: no
COMP_ACK, the client frees the txnid and the line; no INV_ACK with the txnid follows it:
every Inv-Ack the home relays for the request is on the RSP link before its ERR, and one
that arrives from a sharer after the home has decided on the ERR is not relayed) and
Ordering rules 1 (the SNP link to a client is ordered), 2 (a client answers snoops in the
order received), 6 (COMP_ACK only after DATA or GRANT and all ``ack_cnt`` INV_ACKs) and 10
(every INV_ACK that follows a request on the RSP link, up to the next request with the same
txnid, belongs to that request, and after an ERR the client may reuse the txnid at once);
doc/units/safety.rst, Timeouts (a memory timeout answers a Get RSPH_ERR when its answer needs
the line from memory not yet committed; detection bound; the late R is reported MEM_RESP;
the snoop timer times the snoop answers, so a SNP stall far within HN_TMO_SNP is no fault);
doc/protocol.rst, row GM2 (GetM of a line in S: Inv to the other sharers, DATA M from
memory with their count) and Error completion repair (the client keeps the line as it held
it). The requirements: single-writer-multiple-reader is checked at every grant.

Case (MESI, HN_TMO_SNP 4096 as at reset). A is the first MESI-class port, B and C the
second and third; with two MESI-class ports there is no C and B is the sharer of both lines
(edge-pair: its port 1 is programmed MESI-class, as HN_PORTCFGn.CLASS is writable and
CCP_RC_MASK only its reset value; an RC port holds only V and I lines, is never a holder
and receives no Inv, so it cannot be a sharer here). Lines L and L2, fresh.

1. Three MESI-class ports: B then C read L and L2 (both S each; A holds neither). Two: A
   then B read L and L2 (both S each: A's GetMs are from S).
2. HN_TMO_MEM = TMO_MEM (200) and memory answers reads MEM_SLOW (400 to 450) cycles after
   AR. B's client holds its SNP link not ready for HOLD_B (1,000) cycles, bounded and far
   within HN_TMO_SNP. Cycle 0: A sends GetM L (txnid T, a store): row GM2, Inv to the other
   sharers (C, where there is one, answers at once), DATA from memory.
3. Expected: A's GetM of L is answered RSPH_ERR, no DATA (memory's line did not come within
   HN_TMO_MEM; construction: within HOLD_B + ANSWER cycles, whether the home sends it
   before or after B's answer); the first-fault log names MEM_TMO, port A, line L (read at
   the end, so that nothing but the HN_TMO_MEM write stands between the RSPH_ERR and step 4).
4. Then memory answers in MEM_FAST (10 to 30) cycles and HN_TMO_MEM = 4096. The sharer of
   L2 whose Inv is held: C, whose client holds its SNP link not ready for HOLD_C (1,800)
   cycles from here (B's hold of step 2 runs to its end); with no C, B (its hold of step 2
   still running, or, if the ERR came after it ended, B holds again for HOLD_B cycles). A
   sends GetM L2 with the same txnid T at once (the test puts T first in the client's free
   txnids; the client's rule is only that a txnid is unique among its outstanding ones).
   Row GM2: Inv to B and C (or B), DATA M with their count.
5. Expected, counted from A's RSP link and the sharers' answers (crsp INV_ACKs matched to
   their Invs in link order, ordering rule 2):
   - no INV_ACK with txnid T between the RSPH_ERR and the GetM of L2;
   - after that GetM, exactly its DATA's ack count of INV_ACKs with txnid T (counted
     ANSWER / 10 cycles after the last hold ends; one after that is an INV_ACK for no
     outstanding request to the client agent and the model), and the k-th of them after
     the k-th Inv-Ack that L2's sharers sent for L2's Invs (no more relays than answers);
   - A's COMP_ACK for L2 after the last of L2's sharers' Inv-Acks (before it, A would hold
     L2 in M while a sharer still holds it in S: single-writer broken); A holds L2 in M with
     its store.
   The reference model checks every answer, snoop and grant of L2 (the relayed INV_ACKs
   against the ack count at COMP_ACK, single-writer at every grant); L is lost to it from
   the GetM of L on (expect_fault_line: the model does not time memory).
The test ends with MEM_TMO and MEM_RESP (the late R of L) in HN_FLT_STATUS and nothing else.

On an RTL that relays the late Inv-Ack of the closed GetM of L with txnid T, A counts it for
its GetM of L2: the count or the order check fails naming that INV_ACK's cycle, and in the
three-port case the COMP_ACK check fails while C still holds L2 in S.
"""

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC
from dv.tests.top.ehn_dtx_order import mesi_ports, stall_link
from dv.tests.top.ehn_err_close import ANSWER_CYCLES, LINE, ErrCloseTest

MEM_FAST = (10, 20)     # read latency 10 + 0..20 cycles
MEM_SLOW = (400, 50)    # 400 + 0..50 cycles
TMO_MEM = 200
TMO_MEM_BACK = 4096
HOLD_B = 1000           # cycles B's SNP link is held not ready (bounded)
HOLD_C = 1800           # cycles C's SNP link is held not ready for L2 (bounded)
ANSWER = ANSWER_CYCLES
ERR_BOUND = HOLD_B + ANSWER     # bound on the RSPH_ERR of the GetM of L
STORE_L = bytes(range(0x31, 0x39))
STORE_L2 = bytes(range(0x51, 0x59))


class ErrRelayMemTest(ErrCloseTest):
    REGION = 0x6_4930_0000
    WATCHDOG = 40000
    END_FAULTS = ("MEM_TMO", "MEM_RESP")

    def configure(self, cfg):
        super().configure(cfg)
        # HN_PORTCFGn.CLASS is writable (CCP_RC_MASK is its reset value): with one MESI-class
        # port, port 1 is programmed MESI-class to be the lines' sharer
        if len(mesi_ports(cfg)) < 2 and cfg.n_ccp >= 2:
            cfg.mesi_extra = 1 << 1

    def set_mem(self, timing):
        for m in self.env.mem:
            m.set_read_timing(latency=timing[0], spread=timing[1])

    def inv_acks_of(self, port, line, since):
        """[(Inv, its INV_ACK or None)] of the port's Invs of the line since `since` (a
        cycle before which the port has no Inv unanswered): the client answers its snoops in
        the order received (ordering rule 2), so its INV_ACKs on crsp pair with its Invs in
        link order."""
        log = self.env.msg_log
        invs = log.find(port=port, link="snp", opcode=D.SNP_INV, since=since)
        acks = log.find(port=port, link="crsp", opcode=D.RSPC_INV_ACK, since=since)
        out = []
        for k, inv in enumerate(invs):
            if (inv.addr & ~(LINE - 1)) == line:
                out.append((inv, acks[k] if k < len(acks) else None))
        return out

    async def body(self):
        env = self.env
        await self.wait_sweep()
        mesi = self.need_mesi(2)
        if mesi is None:
            return
        a, b = mesi[0], mesi[1]
        c = mesi[2] if len(mesi) >= 3 else None
        ac = env.ccp[a].cache
        la, l2 = self.REGION, self.REGION + 2 * LINE
        self.set_mem(MEM_FAST)

        # 1. the sharers
        readers = (b, c) if c is not None else (a, b)
        for ln in (la, l2):
            for p in readers:
                await env.ccp[p].cache.read(ln)
        want = {p: "S" for p in readers}
        for ln in (la, l2):
            got = {p: env.ccp[p].cache.line_state(ln) for p in readers}
            if not self.check(got == want, f"ports {readers} hold {ln:#x} in {got} after "
                                           f"their reads, expected S each (construction)"):
                return
        sharers = [p for p in (b, c) if p is not None]

        # 2. the GetM of L at a slow memory, B's Inv held
        env.scoreboard.expect_fault_line(la)
        self.expect_err_on(la)
        await self.cycles(await self.regs.set_tmo(mem=TMO_MEM))
        self.set_mem(MEM_SLOW)
        t0 = self.now()
        holds = {b: (t0, stall_link(env, b, "snp", HOLD_B))}   # port: (start, release)
        task1 = self.single(ac, D.REQ_GETM, la, store=(0, STORE_L))

        def rel(t):
            return f"+{t - t0}" if t is not None else "none"

        def req_of(line, since):
            return env.msg_log.first(port=a, link="req", opcode=D.REQ_GETM, since=since,
                                     addr=line)

        if not self.check(await self.until(lambda: req_of(la, t0) is not None, ANSWER),
                          f"no GetM of {la:#x} from port {a} seen (construction)"):
            return
        txnid = req_of(la, t0).txnid
        # 3. its RSPH_ERR
        if not await self.answer(task1, ERR_BOUND, f"port {a}'s GetM of {la:#x} (txnid "
                                                   f"{txnid}) at HN_TMO_MEM {TMO_MEM}"):
            return
        errs = env.msg_log.find(port=a, link="hrsp", opcode=D.RSPH_ERR, since=t0, txnid=txnid)
        dat1 = env.msg_log.find(port=a, link="hdat", since=t0, txnid=txnid)
        if not self.check(task1.result().failed and len(errs) == 1 and not dat1,
                          f"port {a}'s GetM of {la:#x} (txnid {txnid}): {len(errs)} RSPH_ERR, "
                          f"{len(dat1)} DATA, expected one RSPH_ERR (memory answers after "
                          f"{MEM_SLOW[0]} cycles, HN_TMO_MEM {TMO_MEM}) (construction)"):
            return
        t_err = errs[0].cycle
        before = env.msg_log.find(port=a, link="hrsp", opcode=D.RSPH_INV_ACK, since=t0,
                                  txnid=txnid)
        self.logger.info(f"GetM {la:#x} txnid {txnid} at cycle {t0}: RSPH_ERR at "
                         f"{rel(t_err)}, INV_ACKs before it at "
                         f"{[rel(m.cycle) for m in before if m.cycle < t_err]}; port {b}'s "
                         f"SNP held {rel(holds[b][0])}..{rel(holds[b][1])}")

        # 4. the GetM of L2 with the same txnid
        self.set_mem(MEM_FAST)
        await self.cycles(await self.regs.set_tmo(mem=TMO_MEM_BACK))
        if c is not None:
            holds[c] = (self.now(), stall_link(env, c, "snp", HOLD_C))
        elif self.now() >= holds[b][1]:
            holds[b] = (self.now(), stall_link(env, b, "snp", HOLD_B))
        if not self.check(txnid in ac.free_ids and not ac.busy,
                          f"port {a}'s client: txnid {txnid} not free or requests outstanding "
                          f"({len(ac.busy)}) after the RSPH_ERR (construction)"):
            return
        ac.free_ids.remove(txnid)
        ac.free_ids.appendleft(txnid)
        t2 = self.now()
        task2 = self.single(ac, D.REQ_GETM, l2, store=(0, STORE_L2))
        if not self.check(await self.until(lambda: req_of(l2, t2) is not None, ANSWER),
                          f"no GetM of {l2:#x} from port {a} seen (construction)"):
            return
        req2 = req_of(l2, t2)
        if not self.check(req2.txnid == txnid, f"port {a}'s GetM of {l2:#x} sent with txnid "
                                               f"{req2.txnid}, expected {txnid} reused "
                                               f"(construction)"):
            return
        bound = max(until for _, until in holds.values()) - self.now() + ANSWER
        if not await self.answer(task2, bound, f"port {a}'s GetM of {l2:#x} (txnid {txnid}, "
                                               f"reused)"):
            return
        # the sharers' holds end and every Inv is answered before the counts are taken
        await self.cycles(max(0, max(until for _, until in holds.values()) - self.now()))
        await self.cycles(ANSWER // 10)
        self.check_reuse(a, sharers, la, l2, txnid, t0, t_err, req2, task2, holds, rel)
        # read after the GetM of L2, which reuses the txnid at once; the log keeps its first
        # record (the late R's MEM_RESP comes later)
        log = await self.regs.read_log()
        self.check(log.valid and log.src == SRC["MEM_TMO"] and log.port == a
                   and log.addr == la,
                   f"first-fault log {log.text()}, expected MEM_TMO with port {a}, addr "
                   f"{la:#x}")

    def check_reuse(self, a, sharers, la, l2, txnid, t0, t_err, req2, task2, holds, rel):
        env = self.env
        acks = env.msg_log.find(port=a, link="hrsp", opcode=D.RSPH_INV_ACK, since=t_err,
                                txnid=txnid)
        # an INV_ACK in the cycle of the GetM's REQ handshake cannot be a relay for it
        gap = [m for m in acks if t_err < m.cycle <= req2.cycle]
        after = [m for m in acks if m.cycle > req2.cycle]
        dat = env.msg_log.find(port=a, link="hdat", since=req2.cycle, txnid=txnid)
        late_l = {p: self.inv_acks_of(p, la, t0) for p in sharers}
        own = sorted((ans.cycle, p) for p in sharers
                     for inv, ans in self.inv_acks_of(p, l2, t0) if ans is not None)
        n_inv = sum(len(self.inv_acks_of(p, l2, t0)) for p in sharers)
        late_txt = "; ".join(f"port {p}'s Inv-Ack of {la:#x} at "
                             f"{[rel(ans.cycle if ans else None) for _, ans in v]}"
                             for p, v in late_l.items())
        own_txt = ", ".join(f"port {p} {rel(t)}" for t, p in own)
        self.logger.info(f"GetM {l2:#x} txnid {txnid} at {rel(req2.cycle)}: DATA at "
                         f"{[(rel(m.cycle), m.grant, m.ack_cnt) for m in dat]}, INV_ACKs "
                         f"txnid {txnid} after the RSPH_ERR at {[rel(m.cycle) for m in acks]}; "
                         f"{late_txt}; L2's sharers' Inv-Acks: {own_txt}; SNP holds "
                         + ", ".join(f"port {p} {rel(t)}..{rel(u)}"
                                     for p, (t, u) in holds.items()))
        if not self.check(len(dat) == 1 and dat[0].grant == D.GRANT_M
                          and dat[0].ack_cnt == len(sharers) and n_inv == len(sharers),
                          f"port {a}'s GetM of {l2:#x} (txnid {txnid}): DATA (cycle, grant, "
                          f"ack count) {[(m.cycle, m.grant, m.ack_cnt) for m in dat]}, {n_inv} "
                          f"Inv of {l2:#x} to ports {sharers}, expected one DATA M with ack "
                          f"count {len(sharers)} (row GM2) (construction)"):
            return
        need = dat[0].ack_cnt
        self.check(not gap, f"INV_ACK with txnid {txnid} at cycles "
                            f"{[rel(m.cycle) for m in gap]} after the RSPH_ERR at "
                            f"{rel(t_err)} that closed port {a}'s GetM of {la:#x}, before the "
                            f"txnid's next request (GetM of {l2:#x} at {rel(req2.cycle)})")
        self.check(len(after) == need,
                   f"port {a}'s GetM of {l2:#x} (txnid {txnid}, reused after the RSPH_ERR at "
                   f"{rel(t_err)} of its GetM of {la:#x}): {len(after)} INV_ACKs with the "
                   f"txnid at {[rel(m.cycle) for m in after]}, expected its ack count {need} "
                   f"(its sharers' Inv-Acks at {own_txt}; {late_txt})")
        comp = env.msg_log.find(port=a, link="crsp", opcode=D.RSPC_COMP_ACK,
                                since=req2.cycle, hid=dat[0].hid)
        for k, m in enumerate(after):
            answered = [t for t, _ in own if t < m.cycle]
            done = f", after its COMP_ACK at {rel(comp[0].cycle)}" \
                if comp and comp[0].cycle < m.cycle else ""
            self.check(len(answered) > k,
                       f"INV_ACK {k + 1} with txnid {txnid} at {rel(m.cycle)} after port {a}'s "
                       f"GetM of {l2:#x}{done}: its sharers had sent {len(answered)} Inv-Acks "
                       f"of {l2:#x} by then ({own_txt}; {late_txt}): more INV_ACKs relayed "
                       f"than Inv-Acks of that GetM")
        last = own[-1][0] if len(own) == need else None
        if self.check(len(comp) == 1, f"port {a}'s GetM of {l2:#x}: {len(comp)} COMP_ACK, "
                                      f"expected 1"):
            pend = [(p, t) for t, p in own if t >= comp[0].cycle]
            missing = [p for p in sharers if p not in {q for _, q in own}]
            self.check(last is not None and comp[0].cycle > last,
                       f"port {a} completed its GetM of {l2:#x} (COMP_ACK at "
                       f"{rel(comp[0].cycle)}, holding it in M) before its sharers' "
                       f"Inv-Acks: port(s) {[p for p, _ in pend] + missing} still held "
                       f"{l2:#x} in S then (Inv-Acks at {own_txt}): single-writer broken")
        txn = task2.result()
        self.check(not txn.failed and txn.store_done and env.ccp[a].cache.line_state(l2) == "M",
                   f"port {a}'s GetM of {l2:#x}: failed {txn.failed}, store installed "
                   f"{txn.store_done}, state {env.ccp[a].cache.line_state(l2)}, expected M "
                   f"with its store")
