"""A GetM closed by RSPH_ERR at a snoop timeout while its relayed Inv-Acks wait on the
requester's held RSP link: no INV_ACK of its txnid follows the RSPH_ERR (err_relay_snp_moesi).

Specification:

- doc/coherent_port.rst, Error response: RSPH_ERR closes the request (no COMP_ACK; the client
  frees the txnid and the line); no INV_ACK with the txnid follows it: every Inv-Ack that the
  home relays for the request is on the RSP link before its ERR, and one that arrives after
  the home has decided on the ERR is not relayed. Ordering rules 3 (a client may stall hrsp
  for a bounded time), 6 (INV_ACKs are counted by txnid), 9 (every request answered exactly
  once) and 10 (no INV_ACK with a request's txnid after the ERR that closed it, whatever made
  the answer ERR; after an ERR the client may reuse the txnid at once).
- doc/units/safety.rst, Timeouts: at a snoop timeout a line the silent target was to forward
  is lost: the requester is answered RSPH_ERR, and a silent owner's line is written to memory
  poisoned. SNP_TMO names the silent target.
- doc/protocol.rst, rows GM1, GS7, GS10, GM7 and Error completion repair: after GM7 (DIR_O,
  requester no holder: Fwd-GetM to the owner, Inv to the other sharers, DATA M from the
  owner) answered RSPH_ERR by the forward's snoop timeout, the requester is taken out (RmvI,
  row RI6 from DIR_EM with owner r: DIR_I) and then the silent owner (RmvI, row RI10: it holds
  nothing there), so the line is DIR_I and a later read is served from memory.
- doc/integration.rst, Interrupt and fault handling, and doc/units/safety.rst, Port
  isolation, Leaving isolation: the silent port is isolated, its client reset and the port
  released; a memory that stores poison answers the poisoned line so (the integration guide's
  Memory ports), here the memory agents answering its reads SLVERR from then on.

The case (MOESI, HN_TMO_SNP = 256; R, O, S1, S2 the first four MESI-class ports, L a fresh
line, memory at the agents' default timing):

1. O stores to L (GM1: M); S1 reads L (GS7: O in O, S1 in S); S2 reads L (GS10: S2 in S).
   Construction, checked: the clients hold (O, S, S).
2. O's client no longer sees snoops of L (it never answers them); the reference model takes L
   as a lost line (expect_fault_line: its answers, data and directory checks on L are notes,
   a request never answered is still its error). R's client holds its RSP link (hrsp) not
   ready for HOLD (700) cycles, a bounded stall, and sends one GetM of L with a store.
3. Construction, checked during the stall: the Fwd-GetM reaches O and the Invs reach S1 and
   S2, S1 and S2 answer INV_ACK (their two relays wait for R's link), and SNP_TMO reaches
   HN_FLT_STATUS (the GetM's RSPH_ERR is decided) before the stall ends; the first-fault log
   holds SNP_TMO with port O and line L.
4. R takes hrsp again. Expected on R's RSP link for the GetM's txnid, up to SETTLE cycles
   after its answer (and before any later request of R with that txnid): exactly one
   RSPH_ERR; every INV_ACK before it and none after it (at most two, the Invs sent; the pages
   order the relays before the ERR and do not make their number part of the answer); nothing
   else (no GRANT) and no DATA on hdat. R's GetM failed, R holds L in I and sent no COMP_ACK;
   S1 and S2 hold L in I; O's line is written to memory poisoned.
5. HN_FLT_STATUS holds SNP_TMO only. O is isolated, its client reset and the port released
   (IsoRelease); the faults are cleared; from here memory answers reads of L SLVERR.
6. The repair: R reads L: answered DATA with grant E (GS1, DIR_I), poisoned, with no snoop of
   L to any port between its GetS and its DATA; then S1 and the released O read L, each
   answered DATA, poisoned. Every port gives L up and the home is idle at the end (the base
   test's drain and idle check, no fault source left set).

Where a relay of the txnid reaches R after its RSPH_ERR, step 4 fails naming that INV_ACK's
cycle and R's RSP link for the txnid in order.

No MESI or MESIF variant: the pages give no other case with relays queued before a snoop
timeout's RSPH_ERR. In MESI an owner holds DIR_EM, which has no other sharers (GM5: a
Fwd-GetM alone, no Inv, no relay). In MESIF the F forwarder's copy is clean and memory holds
it: a GetM of DIR_F or DIR_S is served from memory with Invs only (GM2, GM3), so a silent
sharer's or forwarder's Inv-Ack is relayed as given and no RSPH_ERR is sent; a GetS of DIR_F
(GS13) sends a Fwd-GetS and no Inv.

The case needs four MESI-class ports (requester, silent owner, two sharers): skipped where a
configuration has fewer (edge-pair, one).
"""

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC
from dv.tests.top.ehn_base_test import src_names
from dv.tests.top.ehn_err_close import ErrCloseTest, skip_fewer_mesi

TMO_SNP = 256
HOLD = 700              # cycles R's hrsp ready is held low (a bounded stall, ordering rule 3)
GETM_ANSWER = HOLD + 2000   # bound on the GetM's answer from its start
SETTLE = 800            # cycles after the answer watched for an INV_ACK of its txnid
                        # (more than three snoop timeout periods)
POLL_STATUS = 20        # cycles between HN_FLT_STATUS reads during the stall
N_INV = 2               # Invs of the GetM (S1 and S2)
O_BYTES = bytes(range(0x31, 0x39))
O_OFF = 0
R_BYTES = bytes(range(0xD1, 0xD9))
R_OFF = 32

SKIP_WHY = "the GetM requester, the silent O owner and two S sharers whose Inv-Acks are relayed"


def skip(test_name):
    """Skip where the configuration has fewer than four MESI-class ports."""
    return skip_fewer_mesi(test_name, 4, SKIP_WHY)


class ErrRelaySnpTest(ErrCloseTest):
    PROTO = D.PROTO_MOESI
    WATCHDOG = 20000
    REGION = 0

    async def body(self):
        env, sb = self.env, self.env.scoreboard
        await self.wait_sweep()
        mesi = self.need_mesi(4)
        if mesi is None:
            return
        r, o, s1, s2 = mesi[:4]
        rc, oc, c1, c2 = (env.ccp[p].cache for p in (r, o, s1, s2))
        line = self.REGION
        what = f"GetM of port {r} at a snoop timeout of silent owner {o}, relays queued"
        await self.cycles(await self.regs.set_tmo(snp=TMO_SNP))

        # 1. O in O, S1 and S2 in S
        await oc.write(line + O_OFF, O_BYTES)
        await c1.read(line)
        await c2.read(line)
        got = tuple(c.line_state(line) for c in (oc, c1, c2))
        if not self.check(got == ("O", "S", "S"),
                          f"{what}: ports {o}, {s1}, {s2} hold {got} after the reads, "
                          f"expected ('O', 'S', 'S') (construction, GM1, GS7, GS10)"):
            return

        # 2. the silent owner, the stall and the GetM
        sb.expect_fault_line(line)
        self.expect_err_on(line)
        self.silence(o, line)
        marks = self.write_marks()
        drv = env.ccp[r].driver
        t0 = self.now()
        drv.hold_ready("hrsp", True)
        task = self.single(rc, D.REQ_GETM, line, store=(R_OFF, R_BYTES))
        txnid, t_tmo = await self.during_hold(r, o, s1, s2, line, t0, what)
        if txnid is None:
            drv.hold_ready("hrsp", False)
            return
        await self.cycles(t0 + HOLD - self.now())
        drv.hold_ready("hrsp", False)
        t_free = self.now()

        # 4. R's RSP link for the GetM's txnid
        if not await self.answer(task, GETM_ANSWER - (self.now() - t0),
                                 f"{what}: port {r}'s GetM of {line:#x}"):
            return
        await self.cycles(SETTLE)
        self.check_rsp_link(r, txnid, t0, t_free, t_tmo, task.result(), what)
        self.check(rc.line_state(line) == "I", f"{what}: port {r} holds {line:#x} in "
                                               f"{rc.line_state(line)} after RSPH_ERR, "
                                               f"expected I (as it held it)")
        for p, c in ((s1, c1), (s2, c2)):
            self.check(c.line_state(line) == "I", f"{what}: port {p} holds {line:#x} in "
                                                  f"{c.line_state(line)} after its Inv, "
                                                  f"expected I")
        self.check(await self.written_poisoned(line, marks),
                   f"{what}: the silent owner's line {line:#x} not written to memory "
                   f"poisoned")

        # 5. exactly SNP_TMO; the owner isolated, reset and released
        want = 1 << SRC["SNP_TMO"]
        status = await self.regs.status()
        self.check(status == want, f"{what}: HN_FLT_STATUS {status:#x} ({src_names(status)}) "
                                   f"before the release, expected {want:#x} "
                                   f"({src_names(want)})")
        self.poison_store(line)
        if not await self.leave_isolation(o, lost_lines=[line]):
            return
        await self.regs.clear_all()

        # 6. the directory's repair: DIR_I, a read served from memory
        if not await self.repaired(r, line, what):
            return
        for c, who in ((c1, "a sharer that took its Inv"), (oc, "the released owner")):
            if not await self.read_served(c, line, f"{what}: {who}", poison=True):
                return
        await self.give_up(line)
        await self.regs.clear_all()

    async def during_hold(self, r, o, s1, s2, line, t0, what):
        """Step 3: (txnid, cycle SNP_TMO was seen) once the snoops, the sharers' INV_ACKs and
        SNP_TMO are seen before the stall ends; (None, None) after a failed check."""
        log = self.env.msg_log
        end = t0 + HOLD - POLL_STATUS

        def getm():
            return log.first(port=r, link="req", opcode=D.REQ_GETM, since=t0, addr=line)

        if not self.check(await self.until(lambda: getm() is not None, HOLD // 2),
                          f"{what}: no GetM of port {r} seen (construction)"):
            return None, None
        txnid = getm().txnid

        def snoops():
            return {p: log.first(port=p, link="snp", since=t0, addr=line) for p in (o, s1, s2)}

        def acks():
            return {p: log.first(port=p, link="crsp", opcode=D.RSPC_INV_ACK, since=t0)
                    for p in (s1, s2)}

        await self.until(lambda: all(snoops().values()) and all(acks().values()),
                         end - self.now())
        sn = {p: (m.opcode if m is not None else None) for p, m in snoops().items()}
        want = {o: D.SNP_FWD_GETM, s1: D.SNP_INV, s2: D.SNP_INV}
        if not self.check(sn == want, f"{what}: snoops of {line:#x} (port: opcode) {sn}, "
                                      f"expected {want} (GM7: Fwd-GetM to the owner, Inv to "
                                      f"the sharers) within the stall (construction)"):
            return None, None
        ak = {p: (m.cycle if m is not None else None) for p, m in acks().items()}
        if not self.check(all(ak.values()), f"{what}: INV_ACKs of ports {s1}, {s2} (cycles) "
                                            f"{ak} within the stall (construction)"):
            return None, None
        t_tmo = None
        while self.now() < end:
            if (await self.regs.status() >> SRC["SNP_TMO"]) & 1:
                t_tmo = self.now()
                break
            await self.cycles(POLL_STATUS)
        if not self.check(t_tmo is not None,
                          f"{what}: SNP_TMO not in HN_FLT_STATUS within the {HOLD}-cycle hrsp "
                          f"stall (construction: the RSPH_ERR must be decided while the "
                          f"relays wait)"):
            return None, None
        await self.snp_tmo_logged(o, line, what)
        if not self.check(self.now() < t0 + HOLD,
                          f"{what}: the checks during the stall ended at cycle {self.now()}, "
                          f"after the stall's end {t0 + HOLD} (construction)"):
            return None, None
        held = log.find(port=r, link="hrsp", since=t0, txnid=txnid)
        if not self.check(not held, f"{what}: port {r} took hrsp messages of txnid {txnid} "
                                    f"while its link was held (construction)"):
            return None, None
        self.logger.info(f"{what}: GetM txnid {txnid} at {getm().cycle}, snoops at "
                         f"{ {p: m.cycle for p, m in snoops().items()} }, INV_ACKs at {ak}, "
                         f"SNP_TMO seen at {t_tmo}, hrsp held {t0}..{t0 + HOLD}")
        return txnid, t_tmo

    def check_rsp_link(self, r, txnid, t0, t_free, t_tmo, txn, what):
        """Step 4: the GetM's txnid on R's RSP and DAT links."""
        log = self.env.msg_log
        req = log.first(port=r, link="req", opcode=D.REQ_GETM, since=t0, txnid=txnid)
        nxt = log.first(port=r, link="req", since=req.cycle + 1, txnid=txnid)
        until = nxt.cycle if nxt is not None else self.now() + 1
        rsp = sorted((m for m in log.find(port=r, link="hrsp", since=t0, txnid=txnid)
                      if m.cycle < until and m.opcode not in (D.RSPH_RETRY, D.RSPH_CREDIT)),
                     key=lambda m: m.cycle)
        names = {D.RSPH_INV_ACK: "INV_ACK", D.RSPH_ERR: "RSPH_ERR", D.RSPH_GRANT: "GRANT",
                 D.RSPH_PUT_ACK: "PUT_ACK", D.RSPH_COMP: "COMP"}
        seq = [(names.get(m.opcode, m.opcode), m.cycle) for m in rsp]
        errs = [m for m in rsp if m.opcode == D.RSPH_ERR]
        invs = [m for m in rsp if m.opcode == D.RSPH_INV_ACK]
        self.logger.info(f"{what}: hrsp taken again at {t_free}; port {r}'s RSP link for "
                         f"txnid {txnid}: {seq}")
        self.check(len(errs) == 1, f"{what}: port {r}'s GetM txnid {txnid} got {len(errs)} "
                                   f"RSPH_ERR, expected exactly one (the silent owner's line "
                                   f"is lost); RSP link {seq}")
        if errs:
            late = [m.cycle for m in invs if m.cycle > errs[0].cycle]
            self.check(not late,
                       f"{what}: INV_ACK of txnid {txnid} at cycle(s) {late} after the "
                       f"RSPH_ERR at cycle {errs[0].cycle} that closed port {r}'s GetM (no "
                       f"INV_ACK with a request's txnid may follow its ERR, ordering rule "
                       f"10); RSP link from cycle {t_free}: {seq}")
        self.check(len(invs) <= N_INV, f"{what}: {len(invs)} INV_ACKs of txnid {txnid}, "
                                       f"expected at most {N_INV} (the Invs sent)")
        other = [s for s in seq if s[0] not in ("INV_ACK", "RSPH_ERR")]
        self.check(not other, f"{what}: port {r}'s GetM txnid {txnid} also got {other} on "
                              f"RSP, expected its RSPH_ERR and Inv-Ack relays only")
        dat = [m.cycle for m in log.find(port=r, link="hdat", since=t0, txnid=txnid)
               if m.cycle < until]
        self.check(not dat, f"{what}: DATA of txnid {txnid} at cycles {dat}, expected none "
                            f"(the line was to come from the silent owner)")
        comp = log.find(port=r, link="crsp", opcode=D.RSPC_COMP_ACK, since=t0)
        self.check(txn.failed and not comp,
                   f"{what}: port {r}'s GetM failed {txn.failed}, COMP_ACKs at "
                   f"{[m.cycle for m in comp]}: expected failed (RSPH_ERR) and no COMP_ACK")
        if errs and t_tmo is not None:
            self.check(errs[0].cycle >= t_free,
                       f"{what}: RSPH_ERR at cycle {errs[0].cycle} before the stall's end "
                       f"{t_free} (construction)")

    async def repaired(self, r, line, what):
        """Step 6, first read: R's GetS is served from memory as from DIR_I (GS1: DATA E,
        no snoop), so the repair left no holder named."""
        log = self.env.msg_log
        rc = self.env.ccp[r].cache
        t = self.now()
        if not await self.read_served(rc, line, f"{what}: the requester after the release",
                                      poison=True):
            return False
        req = log.first(port=r, link="req", opcode=D.REQ_GETS, since=t, addr=line)
        dat = log.first(port=r, link="hdat", since=t, txnid=req.txnid) if req else None
        if not self.check(req is not None and dat is not None,
                          f"{what}: port {r}'s GetS of {line:#x} or its DATA not seen"):
            return False
        snoops = [(m.port, m.opcode, m.cycle) for m in log.find(link="snp", since=req.cycle,
                                                                 addr=line)
                  if m.cycle <= dat.cycle]
        self.check(dat.grant == D.GRANT_E and not snoops,
                   f"{what}: port {r}'s GetS of {line:#x} after the release: DATA grant "
                   f"{dat.grant} (E is {D.GRANT_E}), snoops (port, opcode, cycle) {snoops}: "
                   f"expected grant E and no snoop (GS1: the repair leaves DIR_I, RmvI of the "
                   f"requester and of the silent owner)")
        return True
