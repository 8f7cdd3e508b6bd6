"""A GetM answered RSPH_ERR by its requester's isolation while Inv-Acks relayed for it wait
on the requester's held RSP link (err_relay_iso).

Specification: doc/coherent_port.rst, Error response (RSPH_ERR closes the request: no
COMP_ACK, the txnid and the line freed; no INV_ACK with the txnid follows it: every Inv-Ack
the home relays for the request is on the RSP link before its ERR, and one that arrives after
the home has decided on the ERR is not relayed) and Ordering rules (rule 3: a client may stall
hrsp only for a bounded time; rule 6: the client counts INV_ACKs by txnid; rule 9: every
request is answered exactly once; rule 10: no INV_ACK with a request's txnid after the ERR
that closed it, whatever made the answer ERR, so after an ERR the client may reuse the txnid
at once); doc/units/safety.rst, Port isolation (a request whose line comes from memory and
whose DATA has not been offered on the port's DAT link gets a new RSPH_ERR in the first cycle
of isolation and its line is dropped; a relay to an isolated requester is dropped when the
request is answered RSPH_ERR instead; responses wait for the port while its client takes
them; a client has stopped taking RSP only after 256 cycles without a returned credit while
it holds fewer than two of either kind; leaving isolation) and Port isolation's sweep
(doc/units/snoop_filter.rst, Isolation sweep: a way the isolated port owns is recalled, and
the recall meets the isolated owner, whose snoop timeout completes it at once).

MESI, with A, B, C the first three MESI-class ports, line L fresh: B and C read L (both S),
and the tracker is idle (HN_STATUS.TRK_IDLE) before A's GetM. Memory then answers reads of L
after MEM_LAT (720) cycles, within HN_TMO_MEM (4096 at reset) and long after the isolation
below, so A's DATA is never offered. A's client holds its RSP link not ready from just
before its GetM for RSP_HOLD (200) cycles: bounded (rule 3) and short of the 256 cycles of
the stop detection, so A's client counts as taking RSP. A stores
to L (one GetM, row GM2: Inv to B and C, DATA M from memory with ack count 2). B and C
answer their Invs at once, so two Inv-Acks are relayed toward A while its RSP link is held
(construction: both INV_ACKs on B's and C's crsp links, then RELAY_WAIT cycles for the
relays to reach A's RSP output; no message on A's hrsp or hdat link for the GetM). Software
then writes HN_ISO bit A, within the hold, so the isolation answers the GetM RSPH_ERR. Then
A's client takes RSP again.

Expected on A's RSP and DAT links for the GetM's txnid, after the hold: exactly one RSPH_ERR
(A's GetM closed, failed); no INV_ACK after that RSPH_ERR (every INV_ACK of the txnid before
it, at most the two relayed, or none: the relays may be dropped); no DATA, GRANT or other
answer. A then leaves isolation as the safety page says (IsoRelease: A's client reset, the
sweep done, HN_STATUS.IDLE, HN_ISO_CLR) and the home is idle at the end. Faults: a software
isolation raises no fault source of its own; the GetM's row recorded A as L's owner and the
isolation leaves the directory to the sweep, whose recall of L meets the isolated owner and
times out at once: HN_FLT_STATUS holds SNP_TMO and nothing else at the end (END_FAULTS),
and the first-fault log names SNP_TMO with port A and line L. L is lost to the reference
model (expect_fault_line: the recall treats it as lost); the answers are counted here from
A's links.

For the log only (no check rests on it), the relays entering the home's RSP output for A and
the GetM's txnid (the snoop unit's rly_* handshake, doc/architecture.rst, Home-to-client RSP
output) are traced from the top level's wires where the build makes them visible.

The case needs three MESI-class ports (requester, two sharers). A release-consistency port
holds only V and I lines, which the home does not track (doc/coherent_port.rst, Messages and
the release-consistency client; doc/units/tracker.rst, Error completion: an RC requester is
never recorded as a holder), so it is never sent an Inv; it sends GetV, PutV and ATOMIC
only, and an ATOMIC's DATA has ack count 0 (doc/units/atomic.rst), so no INV_ACK is ever
relayed to it. It can be neither sharer nor requester here: skipped in edge-pair (one
MESI-class port, one RC port).
"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.tests.top.ehn_err_close import ErrCloseTest, skip_fewer_mesi
from dv.tests.top.ehn_iso_release import IsoRelease

MEM_LAT = 720       # cycles from AR to R for reads of L once the sharers hold it
RSP_HOLD = 200      # cycles A's RSP link is held not ready (short of the 256-cycle stop)
CONSTRUCT = 3000    # cycles for the sharers' reads and A's GetM to reach the home
ANSWERS = 100       # cycles for B's and C's INV_ACKs after A's GetM (they answer at once)
RELAY_WAIT = 20     # cycles after the last sharer's INV_ACK for its relay to be queued
ANSWER = 3000       # cycles after the hold for the GetM's answer
SETTLE = 200        # cycles after the answer in which a later INV_ACK would show
POLL = 10           # cycles between HN_STATUS reads
STORE = bytes(range(0xC1, 0xC9))
LINE = 64
RSP_NAME = {v: k[5:] for k, v in D.names("RSPH_").items()}

SKIP_WHY = "a GetM requester and two S sharers"


def skip(name):
    return skip_fewer_mesi(name, 3, SKIP_WHY)


class ErrRelayIsoTest(ErrCloseTest):
    REGION = 0
    END_FAULTS = ("SNP_TMO",)
    WATCHDOG = 20000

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
        held = (bc.line_state(line), cc.line_state(line))
        if not self.check(held == ("S", "S"), f"ports {b}, {c} hold {held} after their reads, "
                                              f"expected ('S', 'S') (construction)"):
            return
        # the reads' entries free only once their speculative reads have returned: A's
        # GetM starts at an idle tracker, so its Invs follow it at once
        if not self.check(await self.until_trk_idle(CONSTRUCT),
                          f"HN_STATUS.TRK_IDLE not 1 within {CONSTRUCT} cycles of the "
                          f"sharers' reads (construction)"):
            return
        for m in env.mem:
            m.slow_reads(line, line + LINE, MEM_LAT)
        env.scoreboard.expect_fault_line(line)
        self.expect_err_on(line)
        ad = env.ccp[a].driver
        ad.hold_ready("hrsp", True)
        t_hold = self.now()
        try:
            got = await self.construct(a, b, c, ac, line, t_hold)
        finally:
            ad.hold_ready("hrsp", False)
        if got is None:
            return
        task, txnid, t0, t_req = got
        t_rel = self.now()
        if not await self.answer(task, ANSWER, f"port {a}'s GetM (txnid {txnid}) after its "
                                               f"isolation and RSP hold"):
            return
        await self.cycles(SETTLE)
        self.check_answers(a, txnid, task, t0, t_req, t_rel)
        problems = await IsoRelease(self, self.regs).run([a], lost_lines=(line,))
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
        await self.snp_tmo_logged(a, line, f"the isolation sweep's recall of {line:#x} from "
                                           f"its isolated owner, port {a}")

    async def construct(self, a, b, c, ac, line, t_hold):
        """A's GetM, both sharers' INV_ACKs, the relays' wait, HN_ISO, the rest of the hold:
        (task, txnid, t0, the GetM's REQ cycle), or None after a failed construction check."""
        env = self.env
        task = self.single(ac, D.REQ_GETM, line, store=(0, STORE))
        t0 = self.now()

        def getm():
            return env.msg_log.first(port=a, link="req", opcode=D.REQ_GETM, since=t0)

        if not self.check(await self.until(lambda: getm() is not None, CONSTRUCT),
                          f"no GetM of port {a} seen (construction)"):
            return None
        txnid = getm().txnid
        t_req = getm().cycle
        self.trace = self.trace_relays(a, txnid)

        def inv_ack(p):
            return env.msg_log.first(port=p, link="crsp", opcode=D.RSPC_INV_ACK, since=t_req)

        ok = await self.until(lambda: inv_ack(b) and inv_ack(c), ANSWERS)
        if not self.check(ok, f"ports {b}, {c}: INV_ACK seen {inv_ack(b) is not None}, "
                              f"{inv_ack(c) is not None} within {ANSWERS} cycles of port {a}'s "
                              f"GetM at cycle {t_req}, expected both (construction)"):
            return None
        await self.cycles(RELAY_WAIT)
        early = env.msg_log.find(port=a, link="hrsp", since=t0) + \
            env.msg_log.find(port=a, link="hdat", since=t0)
        if not self.check(not early, f"port {a} took {len(early)} messages (first at cycle "
                                     f"{early[0].cycle if early else 0}) while its RSP link was "
                                     f"held and memory was slow (construction)"):
            return None
        t_iso = self.now()
        await self.regs.set_iso(1 << a)
        t_iso_done = self.now()
        left = RSP_HOLD - (t_iso_done - t_hold)
        if not self.check(left > 0, f"HN_ISO written by cycle {t_iso_done}, {-left} cycles "
                                    f"after the RSP hold's bound (construction)"):
            return None
        await self.cycles(left)
        self.logger.info(f"port {a} GetM txnid {txnid} at cycle {t_req}; INV_ACKs of ports "
                         f"{b}, {c} at {inv_ack(b).cycle}, {inv_ack(c).cycle}; HN_ISO write "
                         f"{t_iso}..{t_iso_done}; RSP hold {t_hold}..{self.now()}; relays "
                         f"into port {a}'s RSP output at {self.trace}")
        return task, txnid, t0, t_req

    async def until_trk_idle(self, cycles):
        t_end = self.now() + cycles
        while self.now() < t_end:
            if await self.regs.status_field("TRK_IDLE"):
                return True
            await self.cycles(POLL)
        return False

    def trace_relays(self, a, txnid):
        """Cycles at which relays for port a and txnid enter the home's RSP output (the
        snoop unit's rly_* handshake at the top level), filled by a coroutine for CONSTRUCT
        cycles from the GetM; a list holding a text instead where the build does not make
        the wires visible. For the log only."""
        top = self.env.dut.u_dut
        names = ("snp_rly_valid", "rspo_rly_ready", "snp_rly_port", "snp_rly_txnid")
        sigs = [getattr(top, n, None) for n in names]
        cycles = []
        if any(s is None for s in sigs):
            cycles.append("(rly_* wires not visible in this build)")
            return cycles
        valid, ready, port, txn = sigs
        clk = self.env.dut.clk

        async def watch():
            for _ in range(CONSTRUCT):
                await RisingEdge(clk)
                try:
                    hit = int(valid.value) and int(ready.value) and \
                        int(port.value) == a and int(txn.value) == txnid
                except ValueError:
                    hit = False
                if hit:
                    cycles.append(self.now())
        cocotb.start_soon(watch())
        return cycles

    def check_answers(self, a, txnid, task, t0, t_req, t_rel):
        env = self.env
        rsp = env.msg_log.find(port=a, link="hrsp", since=t0, txnid=txnid)
        dat = env.msg_log.find(port=a, link="hdat", since=t0, txnid=txnid)
        seq = ", ".join(f"{RSP_NAME.get(m.opcode, m.opcode)} at {m.cycle}" for m in rsp)
        self.logger.info(f"port {a}'s RSP link for txnid {txnid} after the hold's end at "
                         f"{t_rel}: {seq or 'nothing'}; DATA at {[m.cycle for m in dat]}")
        errs = [m for m in rsp if m.opcode == D.RSPH_ERR]
        invs = [m for m in rsp if m.opcode == D.RSPH_INV_ACK]
        other = [m for m in rsp if m.opcode not in (D.RSPH_ERR, D.RSPH_INV_ACK)]
        self.check(len(errs) == 1, f"port {a}'s GetM (txnid {txnid}) answered RSPH_ERR "
                                   f"{len(errs)} times on its RSP link ({seq}), expected once "
                                   f"(the isolation's answer; ordering rule 9)")
        if errs:
            late = [m.cycle for m in invs if m.cycle > errs[0].cycle]
            self.check(not late, f"INV_ACK of txnid {txnid} after the RSPH_ERR that closed "
                                 f"it: port {a}'s RSP link took {seq} (the GetM at cycle "
                                 f"{t_req}); INV_ACKs at cycles {late} follow the RSPH_ERR at "
                                 f"cycle {errs[0].cycle} (ordering rule 10)")
        self.check(len(invs) <= 2, f"port {a}'s GetM (txnid {txnid}) got {len(invs)} relayed "
                                   f"INV_ACKs ({seq}), at most 2 expected (two sharers)")
        self.check(not dat and not other,
                   f"port {a}'s GetM (txnid {txnid}) got {len(dat)} DATA and "
                   f"{[RSP_NAME.get(m.opcode, m.opcode) for m in other]} besides its "
                   f"RSPH_ERR, expected no other answer (its DATA was never offered)")
        txn = task.result()
        self.check(txn.failed and not txn.store_done,
                   f"port {a}'s GetM failed {txn.failed}, store installed {txn.store_done}: "
                   f"expected failed by the RSPH_ERR, no store")
