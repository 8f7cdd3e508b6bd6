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
it holds fewer than two of either kind; a relay to an isolated requester whose DATA has
left is sent as the port's other responses are; leaving isolation) and Port isolation's sweep
(doc/units/snoop_filter.rst, Isolation sweep: a way the isolated port owns is recalled, and
the recall meets the isolated owner, whose snoop timeout completes it at once);
doc/units/ingress.rst, Response output (the per-port round-robin merge of the three RSP
queues, its grant held while the link stalls).

Two forms, by the number of MESI-class ports: three or more (A, B, C the first three) and
two (A and B; edge-pair, whose port 1 is programmed MESI-class: HN_PORTCFGn.CLASS is writable,
CCP_RC_MASK only its reset value). err_relay_iso takes the form the configuration has;
err_relay_iso_pair (TWO_PORTS) takes the two-port form in every configuration, with the
first two MESI-class ports (the others idle). A release-consistency port holds only V and I
lines, which the home does not track (doc/coherent_port.rst, Messages and the
release-consistency client; doc/units/tracker.rst, Error completion: an RC requester is never
recorded as a holder), so it is never sent an Inv, and an ATOMIC's DATA has ack count 0
(doc/units/atomic.rst): it can be neither sharer nor requester here.

Three ports (MESI, line L fresh): B and C read L (both S), and the tracker is idle
(HN_STATUS.TRK_IDLE) before A's GetM. Memory then answers reads of L after MEM_LAT (720)
cycles, within HN_TMO_MEM (4096 at reset) and long after the isolation below, so A's DATA is
never offered. A's client holds its RSP link not ready from just before its GetM for RSP_HOLD
(200) cycles: bounded (rule 3) and short of the 256 cycles of the stop detection, so A's
client counts as taking RSP. A stores to L (one GetM, row GM2: Inv to B and C, DATA M from
memory with ack count 2). B and C answer their Invs at once, so two Inv-Acks are relayed
toward A while its RSP link is held (construction: both INV_ACKs on B's and C's crsp links,
then RELAY_WAIT cycles for the relays to reach A's RSP output; no message on A's hrsp or hdat
link for the GetM). Software then writes HN_ISO bit A, within the hold, so the isolation
answers the GetM RSPH_ERR. Then A's client takes RSP again.

Two ports (MESI, lines L0 and L fresh, in different sets): A then B read L0 and L (both S in
each: A's GetMs are from S, row GM2 with B the one other sharer), and the tracker is idle
before A's first GetM. Memory answers reads of L0 after L0_LAT (30) cycles and of L after
MEM_LAT. A's RSP link is held as above. A stores to L0 (GetM, txnid t0: Inv to B, DATA M
from memory with ack count 1); B answers at once, and RELAY_WAIT cycles later A stores to L
(GetM, txnid t: Inv to B, DATA from memory after MEM_LAT); B answers at once, and after
RELAY_WAIT cycles more and t0's DATA on A's DAT link (its only message there), software
writes HN_ISO bit A within the hold, and A's client then takes RSP again. One Inv-Ack of t is
relayed and waits on A's held RSP link when the isolation answers t RSPH_ERR.
What the construction needs: with one relay and one RSPH_ERR of t queued, the order of the
two on the link is the merge's. The home merges a port's three RSP queues (tracker responses,
relays, ingress responses) round robin and holds the grant while the link stalls
(doc/units/ingress.rst, Response output). The first message offered to A's held link is t0's
relayed INV_ACK (nothing else is queued for A before it: t0's DATA goes on the DAT link), so
it is the first to leave when the hold ends; the transfer before t's INV_ACK and RSPH_ERR
compete is then a relay, after which the round robin's turn is the ingress queue (empty) and
then the tracker queue, before the relay queue. So a merge that took the heads in that turn
alone would send t's RSPH_ERR before t's INV_ACK; rule 10 says the INV_ACK comes first.
A relayed INV_ACK as the last transfer before the hold would not do: the first message
offered while the link stalls keeps the grant, and with t's relay alone ahead of the RSPH_ERR
that is t's INV_ACK, whatever the merge's turn.
(The construction checks that t0's INV_ACK is the first message on A's RSP link after the
hold: the grant held while the link stalled.) t0's GetM had its DATA offered before the
isolation, so it is not answered RSPH_ERR: its relay is part of the DATA its client already
has and is sent while the client takes RSP (Port isolation).

Expected on A's RSP and DAT links for t (the GetM of L), after the hold: exactly one
RSPH_ERR (A's GetM closed, failed); no INV_ACK after that RSPH_ERR (every INV_ACK of the
txnid before it, at most one per sharer, or none: the relays may be dropped); no DATA, GRANT
or other answer. Two ports, for t0: its DATA, exactly one INV_ACK and no RSPH_ERR, and the
GetM of L0 completes. A then leaves isolation as the safety page says (IsoRelease: A's client
reset, the sweep done, HN_STATUS.IDLE, HN_ISO_CLR) and the home is idle at the end. Faults:
a software isolation raises no fault source of its own; the GetM rows recorded A as owner of
L (and of L0) and the isolation leaves the directory to the sweep, whose recall meets the
isolated owner and times out at once: HN_FLT_STATUS holds SNP_TMO and nothing else at the end
(END_FAULTS), and the first-fault log names SNP_TMO with port A and line L (two ports: L or
L0, as the sweep's start set decides which it meets first). L (and L0 from the isolation on)
is lost to the reference model (expect_fault_line: the recall treats it as lost); the answers
are counted here from A's links.

For the log only (no check rests on it), the relays entering the home's RSP output for A and
the GetMs' txnids (the snoop unit's rly_* handshake, doc/architecture.rst, Home-to-client RSP
output) are traced from the top level's wires where the build makes them visible.
"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC
from dv.tests.top.ehn_err_close import ErrCloseTest
from dv.tests.top.ehn_iso_release import IsoRelease

MEM_LAT = 720       # cycles from AR to R for reads of L once the sharers hold it
L0_LAT = 30         # two ports: cycles from AR to R for reads of L0 (its DATA before HN_ISO)
RSP_HOLD = 200      # cycles A's RSP link is held not ready (short of the 256-cycle stop)
CONSTRUCT = 3000    # cycles for the sharers' reads and A's GetM to reach the home
ANSWERS = 100       # cycles for B's and C's INV_ACKs after A's GetM (they answer at once)
DATA0 = 150         # two ports: cycles after the GetM of L0 for its DATA on A's DAT link
RELAY_WAIT = 20     # cycles after the last sharer's INV_ACK for its relay to be queued
ANSWER = 3000       # cycles after the hold for the GetM's answer
SETTLE = 200        # cycles after the answer in which a later INV_ACK would show
POLL = 10           # cycles between HN_STATUS reads
STORE = bytes(range(0xC1, 0xC9))
STORE0 = bytes(range(0xD1, 0xD9))
LINE = 64
RSP_NAME = {v: k[5:] for k, v in D.names("RSPH_").items()}


class ErrRelayIsoTest(ErrCloseTest):
    REGION = 0
    TWO_PORTS = False   # the two-port form wherever there are two or more MESI-class ports
    END_FAULTS = ("SNP_TMO",)
    WATCHDOG = 20000

    def configure(self, cfg):
        super().configure(cfg)
        # HN_PORTCFGn.CLASS is writable (CCP_RC_MASK is its reset value): with one MESI-class
        # port, port 1 is programmed MESI-class to be the sharer
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        if len(mesi) < 2 and cfg.n_ccp >= 2:
            cfg.mesi_extra = 1 << 1

    async def body(self):
        await self.wait_sweep()
        mesi = self.need_mesi(2)
        if mesi is None:
            return
        if len(mesi) >= 3 and not self.TWO_PORTS:
            await self.case_three(*mesi[:3])
        else:
            await self.case_two(*mesi[:2])

    async def case_three(self, a, b, c):
        env = self.env
        ac, bc, cc = (env.ccp[p].cache for p in (a, b, c))
        line = self.REGION
        await bc.read(line)
        await cc.read(line)
        held = (bc.line_state(line), cc.line_state(line))
        if not self.check(held == ("S", "S"), f"ports {b}, {c} hold {held} after their reads, "
                                              f"expected ('S', 'S') (construction)"):
            return
        if not await self.slow_l(line, "sharers' reads"):
            return
        got = await self.rsp_held(a, lambda t_hold: self.construct(a, b, c, ac, line, t_hold))
        if got is None:
            return
        task, txnid, t0, t_req = got
        t_rel = self.now()
        if not await self.answer(task, ANSWER, f"port {a}'s GetM (txnid {txnid}) after its "
                                               f"isolation and RSP hold"):
            return
        await self.cycles(SETTLE)
        self.check_answers(a, txnid, task, t0, t_req, t_rel, 2)
        problems = await IsoRelease(self, self.regs).run([a], lost_lines=(line,))
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
        await self.snp_tmo_logged(a, line, f"the isolation sweep's recall of {line:#x} from "
                                           f"its isolated owner, port {a}")

    async def case_two(self, a, b):
        env = self.env
        ac, bc = env.ccp[a].cache, env.ccp[b].cache
        line = self.REGION
        line0 = self.REGION + 2 * LINE
        for ln in (line0, line):
            await ac.read(ln)
            await bc.read(ln)
        for ln in (line0, line):
            held = (ac.line_state(ln), bc.line_state(ln))
            if not self.check(held == ("S", "S"), f"ports {a}, {b} hold {ln:#x} in {held} "
                                                  f"after their reads, expected ('S', 'S') "
                                                  f"(construction)"):
                return
        if not await self.slow_l(line, "reads"):
            return
        for m in env.mem:
            m.slow_reads(line0, line0 + LINE, L0_LAT)
        got = await self.rsp_held(a, lambda t_hold: self.construct_two(a, b, ac, line0, line,
                                                                       t_hold))
        if got is None:
            return
        task0, txnid0, task, txnid, t0, t_req = got
        t_rel = self.now()
        for tk, tx, ln in ((task0, txnid0, line0), (task, txnid, line)):
            if not await self.answer(tk, ANSWER, f"port {a}'s GetM of {ln:#x} (txnid {tx}) "
                                                 f"after its isolation and RSP hold"):
                return
        await self.cycles(SETTLE)
        rsp = env.msg_log.find(port=a, link="hrsp", since=t_rel)
        first = rsp[0] if rsp else None
        self.check(first is not None and first.opcode == D.RSPH_INV_ACK
                   and first.txnid == txnid0,
                   f"port {a}'s first RSP message after the hold: "
                   f"{env.msg_log.text(first) if first else 'none'}, expected the INV_ACK of "
                   f"txnid {txnid0} (the one message offered while the link was held, its "
                   f"grant held: construction)")
        self.check_answers(a, txnid, task, t0, t_req, t_rel, 1)
        self.check_answers_data(a, txnid0, task0, t0)
        problems = await IsoRelease(self, self.regs).run([a], lost_lines=(line, line0))
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
        status = await self.regs.status()
        log = await self.regs.read_log()
        self.check((status >> SRC["SNP_TMO"]) & 1 and log.valid and log.src == SRC["SNP_TMO"]
                   and log.port == a and log.addr in (line, line0),
                   f"the isolation sweep's recalls of {line:#x} and {line0:#x} from their "
                   f"isolated owner, port {a}: HN_FLT_STATUS {status:#x}, log {log.text()}: "
                   f"expected SNP_TMO logged with port {a}, addr {line:#x} or {line0:#x}")

    async def slow_l(self, line, reads):
        """The tracker idle after the `reads` (a failed construction check if not), then
        memory slow for L and L lost to the model; False after a failed check."""
        # the reads' entries free only once their speculative reads have returned: A's
        # GetM starts at an idle tracker, so its Invs follow it at once
        if not self.check(await self.until_trk_idle(CONSTRUCT),
                          f"HN_STATUS.TRK_IDLE not 1 within {CONSTRUCT} cycles of the "
                          f"{reads} (construction)"):
            return False
        for m in self.env.mem:
            m.slow_reads(line, line + LINE, MEM_LAT)
        self.env.scoreboard.expect_fault_line(line)
        self.expect_err_on(line)
        return True

    async def rsp_held(self, a, construct):
        """construct(t_hold) run while A's client holds its RSP link not ready."""
        ad = self.env.ccp[a].driver
        ad.hold_ready("hrsp", True)
        try:
            return await construct(self.now())
        finally:
            ad.hold_ready("hrsp", False)

    async def construct_two(self, a, b, ac, line0, line, t_hold):
        """A's GetM of L0, B's INV_ACK, A's GetM of L, B's INV_ACK, the relays' wait, L0's
        DATA, HN_ISO, the rest of the hold: (task0, txnid0, task, txnid, t0, the GetM of L's
        REQ cycle), or None after a failed construction check."""
        env = self.env
        t0 = self.now()

        async def getm(ln, store):
            task = self.single(ac, D.REQ_GETM, ln, store=(0, store))

            def req():
                return env.msg_log.first(port=a, link="req", opcode=D.REQ_GETM, since=t0,
                                         addr=ln)

            if not self.check(await self.until(lambda: req() is not None, CONSTRUCT),
                              f"no GetM of {ln:#x} of port {a} seen (construction)"):
                return None
            m = req()
            trace = self.trace_relays(a, m.txnid)

            def inv_ack():
                return env.msg_log.first(port=b, link="crsp", opcode=D.RSPC_INV_ACK,
                                         since=m.cycle)

            if not self.check(await self.until(lambda: inv_ack() is not None, ANSWERS),
                              f"port {b}: no INV_ACK within {ANSWERS} cycles of port {a}'s "
                              f"GetM of {ln:#x} at cycle {m.cycle} (construction)"):
                return None
            await self.cycles(RELAY_WAIT)
            return task, m.txnid, m.cycle, inv_ack().cycle, trace

        got0 = await getm(line0, STORE0)
        if got0 is None:
            return None
        task0, txnid0, t_req0, t_ack0, trace0 = got0
        got = await getm(line, STORE)
        if got is None:
            return None
        task, txnid, t_req, t_ack, trace = got

        def data0():
            return env.msg_log.find(port=a, link="hdat", since=t0, txnid=txnid0)

        if not self.check(await self.until(lambda: data0(), DATA0),
                          f"no DATA of port {a}'s GetM of {line0:#x} (txnid {txnid0}) within "
                          f"{DATA0} cycles (construction)"):
            return None
        # L0's GetM has its DATA; from the isolation on its line is the sweep's to recall
        env.scoreboard.expect_fault_line(line0)
        iso = await self.iso_in_hold(a, t_hold, t0, {"txnid": txnid},
                                     f"on its held RSP link or for txnid {txnid}")
        if iso is None:
            return None
        t_iso, t_iso_done = iso
        self.logger.info(f"port {a} GetMs: {line0:#x} txnid {txnid0} at cycle {t_req0}, "
                         f"{line:#x} txnid {txnid} at {t_req}; INV_ACKs of port {b} at "
                         f"{t_ack0}, {t_ack}; DATA of txnid {txnid0} at "
                         f"{[m.cycle for m in data0()]}; HN_ISO write {t_iso}..{t_iso_done}; "
                         f"RSP hold {t_hold}..{self.now()}; relays into port {a}'s RSP output "
                         f"at {trace0} (txnid {txnid0}), {trace} (txnid {txnid})")
        return task0, txnid0, task, txnid, t0, t_req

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
        iso = await self.iso_in_hold(a, t_hold, t0, {},
                                     "while its RSP link was held and memory was slow")
        if iso is None:
            return None
        t_iso, t_iso_done = iso
        self.logger.info(f"port {a} GetM txnid {txnid} at cycle {t_req}; INV_ACKs of ports "
                         f"{b}, {c} at {inv_ack(b).cycle}, {inv_ack(c).cycle}; HN_ISO write "
                         f"{t_iso}..{t_iso_done}; RSP hold {t_hold}..{self.now()}; relays "
                         f"into port {a}'s RSP output at {self.trace}")
        return task, txnid, t0, t_req

    async def iso_in_hold(self, a, t_hold, t0, dat, what):
        """No message on A's RSP link since t0, nor on its DAT link (of the fields `dat`);
        then software writes HN_ISO bit A, and the rest of the RSP hold follows: (the
        write's start and end cycles), or None after a failed construction check (a
        message, or the write ended after the hold's bound)."""
        log = self.env.msg_log
        early = log.find(port=a, link="hrsp", since=t0) + \
            log.find(port=a, link="hdat", since=t0, **dat)
        if not self.check(not early, f"port {a} took {len(early)} messages (first at cycle "
                                     f"{early[0].cycle if early else 0}) {what} "
                                     f"(construction)"):
            return None
        t_iso = self.now()
        await self.regs.set_iso(1 << a)
        t_iso_done = self.now()
        left = RSP_HOLD - (t_iso_done - t_hold)
        if not self.check(left > 0, f"HN_ISO written by cycle {t_iso_done}, {-left} cycles "
                                    f"after the RSP hold's bound (construction)"):
            return None
        await self.cycles(left)
        return t_iso, t_iso_done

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

    def links_of(self, a, txnid, t0):
        """A's RSP and DAT messages of the txnid since t0, and the RSP ones as text."""
        rsp = self.env.msg_log.find(port=a, link="hrsp", since=t0, txnid=txnid)
        dat = self.env.msg_log.find(port=a, link="hdat", since=t0, txnid=txnid)
        seq = ", ".join(f"{RSP_NAME.get(m.opcode, m.opcode)} at {m.cycle}" for m in rsp)
        return rsp, dat, seq

    def check_answers(self, a, txnid, task, t0, t_req, t_rel, sharers):
        rsp, dat, seq = self.links_of(a, txnid, t0)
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
        self.check(len(invs) <= sharers, f"port {a}'s GetM (txnid {txnid}) got {len(invs)} "
                                         f"relayed INV_ACKs ({seq}), at most {sharers} "
                                         f"expected (one per sharer)")
        self.check(not dat and not other,
                   f"port {a}'s GetM (txnid {txnid}) got {len(dat)} DATA and "
                   f"{[RSP_NAME.get(m.opcode, m.opcode) for m in other]} besides its "
                   f"RSPH_ERR, expected no other answer (its DATA was never offered)")
        txn = task.result()
        self.check(txn.failed and not txn.store_done,
                   f"port {a}'s GetM failed {txn.failed}, store installed {txn.store_done}: "
                   f"expected failed by the RSPH_ERR, no store")

    def check_answers_data(self, a, txnid, task, t0):
        """Two ports: the GetM of L0, whose DATA left before the isolation, gets its DATA,
        its one relayed INV_ACK and no RSPH_ERR, and completes."""
        rsp, dat, seq = self.links_of(a, txnid, t0)
        self.logger.info(f"port {a}'s RSP link for txnid {txnid}: {seq or 'nothing'}; DATA "
                         f"at {[m.cycle for m in dat]}")
        invs = [m for m in rsp if m.opcode == D.RSPH_INV_ACK]
        self.check(len(invs) == 1 and len(rsp) == 1 and dat,
                   f"port {a}'s GetM (txnid {txnid}), its DATA offered before the isolation: "
                   f"RSP link {seq or 'nothing'}, {len(dat)} DATA messages, expected its DATA "
                   f"and exactly one INV_ACK (its one sharer's, relayed), no RSPH_ERR")
        txn = task.result()
        self.check(not txn.failed, f"port {a}'s GetM (txnid {txnid}), its DATA offered before "
                                   f"the isolation, failed: expected completed")
