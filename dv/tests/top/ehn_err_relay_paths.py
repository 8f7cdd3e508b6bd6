"""A GetM answered RSPH_ERR while Inv-Acks are relayed for it, by paths other than a memory
timeout after its action, a software isolation and a MOESI snoop timeout of the owner with
queued relays (err_relay_relook_mem, err_relay_auto_iso, err_relay_late_sharer,
err_relay_grant_iso).

Specification: doc/coherent_port.rst, Error response (RSPH_ERR closes the request: no
COMP_ACK, the client frees the txnid and the line; no INV_ACK with the txnid follows it:
every Inv-Ack relayed for the request is on the RSP link before its ERR, and one that arrives
from a sharer after the home decided on the ERR is not relayed) and Ordering rules (rule 6:
COMP_ACK only after DATA or GRANT and all ack_cnt INV_ACKs; rule 10: no INV_ACK with a
request's txnid after the ERR that closed it, whatever made the answer ERR, so the client may
reuse the txnid at once); doc/protocol.rst, Rule table (GM2: Inv others, DATA M from memory;
GM6: GRANT M; GM7: Fwd-GetM and Inv others; the ack count is the number of Inv sent and the
home relays each Inv-Ack), Directory errors (a lookup of a set with a recoverable way
recovers it first and looks up again at once, WAIT_NOW, its data kept in its slot; a way
with valid bit 0 is written empty, no snoop) and Error completion repair; doc/units/
tracker.rst, Error completion (MEM kind before the action: the action's DATA from the
timed-out speculative read is answered RSPH_ERR, a DATA from memory with a new read is
applied as the row gives it; MEM kind after the action: a requester owed DATA from memory is
answered RSPH_ERR) and Isolation; doc/units/safety.rst, Timeouts (the detection bound; a snoop
timeout counts every missing Inv-Ack as given, and a later answer is late: dropped and
reported) and Port isolation (HN_CTRL.ISO_AUTO with a fatal source naming the port; a relay
to an isolated requester is dropped when the request is answered RSPH_ERR instead); doc/
units/snoop.rst, Relays and Safety.

Common checks (rule 10), on the requester A's links, for the GetM's txnid t: exactly one
RSPH_ERR and no DATA or GRANT; every INV_ACK with txnid t that follows the GetM comes before
its RSPH_ERR; after the RSPH_ERR no INV_ACK with txnid t until A's next request with t, and
where A reuses t at once for a GetM of another line L2 (the harm: a stale relay counted for
the new GetM completes it while a sharer still holds L2), every INV_ACK that follows that
GetM follows a sharer's Inv-Ack for L2 (paired in order) and their number is its ack count.
The home is idle at the end and HN_FLT_STATUS holds exactly the case's END_FAULTS.

Cases (MESI-class ports: A the first, then the sharers; edge-pair programs its RC port 1
MESI-class, HN_PORTCFG1.CLASS being writable, so it has A and one sharer):

- "relook_mem" (MESI, both configurations): line L held in S by the sharers (DIR_S, A not a
  holder); the other SF_WAYS - 1 ways of L's set are empty and get their state word made
  uncorrectable (two bits, test-only force, ehn_sf_inject.py): recoverable ways with valid 0.
  HN_TMO_MEM = 1 (due 3 to 10 cycles after the AR) and memory answers reads of L after
  MEM_SLOW cycles. The first sharer H holds its SNP link not ready for HOLD cycles. A sends
  one GetM of L: its lookups recover one way each and look up again (WAIT_NOW), a woken
  entry waiting while its read is outstanding (doc/units/tracker.rst, Victim entries and
  waits), so the speculative read times out before any action (mem_err) and the re-lookup
  that applies GM2 asks for a new read (Error completion: DATA from memory with a new read is
  applied as its row gives it); the Invs go to the sharers and the new read times out after
  that action, so the requester, owed DATA from memory, is answered RSPH_ERR while its
  Inv-Acks are relayed. HN_TMO_MEM is set back to TMO_MEM_NORMAL, A's client is made to take
  t again at once and A sends a GetM of L2 (held in S by A and H: GM2, Inv to H, DATA M ack
  count 1), whose Inv waits behind L's on H's held link. Expected besides the common checks:
  the L2 GetM completes after H's Inv-Ack for L2, A holds L2 in M and H in I; SF_WAYS - 1
  directory fault events; after the late reads, the repaired directory (doc/protocol.rst,
  Error completion repair: RmvI, A was no holder, row RI6 on DIR_EM owner A) is DIR_I, so
  H's read of L meets the model's row for DIR_I (GS1: DATA E) and no snoop of L is sent;
  END_FAULTS SF_UNCORR, MEM_TMO, MEM_RESP. (The pages' other form of a memory timeout
  before the action, the action's DATA taken from the timed-out speculative read, needs the
  report by the first action, which comes 2 cycles after the AR, while the earliest report
  is 5 cycles after it: not built here.)
- "auto_iso" (MESI, both configurations): L held in S by the sharers; memory answers L after
  ISO_MEM_SLOW cycles (A's DATA is never offered before the isolation); HN_CTRL.ISO_AUTO = 1 and
  CCP_PARITY in HN_FLT_FATAL. A holds its RSP link not ready for RSP_HOLD cycles; a late sharer (a
  third sharer, where there is one: not in edge-pair) holds its SNP link for HOLD cycles. A sends
  one GetM of L; the other sharers answer their Invs at once (their Inv-Acks relayed into A's held
  RSP queue); then A sends a REQ with bad parity (a raw txnid its client does not use): CCP_PARITY,
  fatal, isolates A automatically, and the isolation answers the GetM RSPH_ERR. Expected besides the
  common checks: HN_ISO reads bit A; the first-fault log names CCP_PARITY with port A; the late
  sharer's Inv-Ack is not relayed; after the release (ehn_iso_release.py) the sweep has recalled L
  from A, whom the GM2 row recorded as owner (doc/units/tracker.rst, Isolation: no Rmv step
  follows), so L is written to memory poisoned and the first sharer's read of L meets the model's
  row for DIR_I (GS1, DATA E, poisoned: from the recall on the memory agents answer L's reads
  SLVERR, as a memory that stores poison does, which is MEM_RESP); END_FAULTS CCP_PARITY, SNP_TMO,
  MEM_RESP.
- "late_sharer" (MOESI, needs four MESI-class ports: skipped in edge-pair): owner O stores to
  L, sharers S1 and S2 read it (O in O, S1 and S2 in S). O and S2 stop answering snoops of L;
  HN_TMO_SNP = TMO_SNP. A sends a GetM of L (GM7: Fwd-GetM to O, Inv to S1 and S2); S1
  answers at once; the snoop timeout counts S2's Inv-Ack as given (relayed) and answers the
  GetM RSPH_ERR (O's line lost). A reuses t at once for a GetM of L2 (A in O, S1 in S: GM6,
  GRANT with ack count 1, Inv to S1, whose SNP link is held for HOLD cycles), and then S2
  sends its Inv-Ack for L's snoop (the late answer, after the RSPH_ERR). Expected besides
  the common checks: the late Inv-Ack is not relayed (CCP_ILLEGAL for S2 is reported);
  SNP_TMO logged with O and L; O and S2 are isolated and released (the integration guide's
  steps); memory's L written poisoned; A's read of L then meets the model's row for DIR_I
  (GS1: DATA E, poisoned, read SLVERR as in "auto_iso"). HN_TMO_SNP is set back to
  TMO_SNP_NORMAL before the L2 GetM, so that S1's bounded hold is no snoop timeout.
  END_FAULTS SNP_TMO, CCP_ILLEGAL, MEM_RESP.
- "grant_iso" (MOESI, both configurations): the requester P stores to L and the sharers read it (P
  in O, the sharers in S); P reads N_E fresh lines (E). P holds its RSP link not ready for
  GRANT_RSP_HOLD cycles (below the 256 cycles after which an isolated client whose response queue is
  full counts as no longer taking RSP), gives the N_E lines up (PutE: their PUT_ACKs fill P's
  response queue and the last ones stay pending) and sends a GetM of L (GM6: GRANT M with ack count
  the sharers, Inv to each), whose GRANT is pending behind them. The first sharer answers at once
  (its Inv-Ack relayed into P's relay queue); a second sharer (where there is one: not in edge-pair)
  holds its SNP link for HOLD cycles. Software writes HN_ISO bit P: the pending GRANT becomes
  RSPH_ERR (doc/units/tracker.rst, Isolation: a GM6 GRANT included). Expected besides the common
  checks: every PutE answered once (PUT_ACK, or RSPH_ERR where its pending response was replaced);
  the late sharer's Inv-Ack is not relayed; after the release the sweep has recalled L from P (GM6
  recorded P as owner, no Rmv step follows), so L is written to memory poisoned and the first
  sharer's read of L meets the model's row for DIR_I (GS1, DATA E, poisoned, read SLVERR);
  END_FAULTS SNP_TMO, MEM_RESP.

L is a lost line to the scoreboard's model from the fault on (expect_fault_line; its data and
directory checks are notes there), so the test checks L's answers itself; L2 is checked by
the model as usual.
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC
from dv.env.ehn_regmodel import MAP
from dv.model import ehn_rules as R
from dv.tests.top.ehn_dir_error import DirFaultProbe
from dv.tests.top.ehn_err_close import ANSWER_CYCLES, LINE, ErrCloseTest, skip_fewer_mesi
from dv.tests.top.ehn_iso_release import IsoRelease
from dv.tests.top.ehn_sf_inject import SfInject

TMO_MEM_SHORT = 1       # due 3 to 10 cycles after the AR (doc/units/safety.rst, Timeouts)
TMO_MEM_NORMAL = 4096
TMO_SNP = 256
TMO_SNP_NORMAL = 4096
MEM_SLOW = 400          # memory latency of L's read in "relook_mem" (the late R: MEM_RESP)
ISO_MEM_SLOW = 700      # memory latency of L's read in "auto_iso"
HOLD = 600              # cycles a sharer's SNP link is held not ready (bounded)
RSP_HOLD = 300          # cycles A's RSP link is held not ready in "auto_iso" (bounded)
GRANT_RSP_HOLD = 180    # ... in "grant_iso": its response queue is full from the PutE on, so
                        # the hold stays below the 256 cycles after which an isolated client
                        # counts as no longer taking RSP (doc/units/safety.rst, Port isolation)
SETTLE = 50             # idle cycles so that the filter's write buffer has written L's row
RELAY_WAIT = 40         # cycles for relays to reach A's RSP queue
LATE_DONE = 1500        # bound on L's entry closing (late R, snoops, repair steps)
N_E = 6                 # lines P gives up ahead of its GetM in "grant_iso"
PUT_GAP = 20            # cycles between the PutE and the GetM
RAW_TXNID = 63          # the bad-parity REQ's txnid, taken away from A's client
STORE = bytes(range(0xA1, 0xA9))
STORE2 = bytes(range(0xB1, 0xB9))
O_BYTES = bytes(range(0x31, 0x39))

SKIP_LATE = "a GetM requester, the O owner and two S sharers (one silent)"


def skip_late_sharer(name):
    return skip_fewer_mesi(name, 4, SKIP_LATE)


class ErrRelayPathsTest(ErrCloseTest):
    CASE = None
    REGION = 0
    WATCHDOG = 40000

    def configure(self, cfg):
        super().configure(cfg)
        if self.CASE in ("late_sharer", "grant_iso"):
            cfg.proto = D.PROTO_MOESI
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        if len(mesi) < 2 and cfg.n_ccp >= 2:
            cfg.mesi_extra = 1 << 1

    def end_faults(self):
        return {"relook_mem": {"SF_UNCORR", "MEM_TMO", "MEM_RESP"},
                "auto_iso": {"CCP_PARITY", "SNP_TMO", "MEM_RESP"},
                "late_sharer": {"SNP_TMO", "CCP_ILLEGAL", "MEM_RESP"},
                "grant_iso": {"SNP_TMO", "MEM_RESP"}}[self.CASE]

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        await getattr(self, "case_" + self.CASE)()

    # -- helpers ----------------------------------------------------------------------
    def mode(self):
        return R.mode_of(self.cfg.proto)

    def hrsp(self, port, txnid, since, opcode=None):
        return self.env.msg_log.find(port=port, link="hrsp", opcode=opcode, since=since,
                                     txnid=txnid)

    def req_of(self, port, opcode, since, line=None):
        for m in self.env.msg_log.find(port=port, link="req", opcode=opcode, since=since):
            if line is None or (m.addr & ~(LINE - 1)) == line:
                return m
        return None

    async def shared_by(self, line, holders, leave=None):
        """The line in S at every port of holders (the first reads it E, each next one is
        served by a forward, MESI GS6 / MOESI GS7 and GS10); leave, when given, is a holder
        that then gives it up (PutS)."""
        for p in holders:
            await self.env.ccp[p].cache.read(line)
        if leave is not None:
            await self.env.ccp[leave].cache.evict(line)
        return [self.env.ccp[p].cache.line_state(line) for p in holders if p != leave]

    def reuse_txnid(self, cache, txnid):
        """The client takes txnid for its next request (rule 10: it may reuse it at once)."""
        if txnid not in cache.free_ids:
            return False
        cache.free_ids.remove(txnid)
        cache.free_ids.appendleft(txnid)
        return True

    def check_closed(self, a, txnid, t0, t_end, what):
        """The common rule-10 checks of the GetM with txnid t in [t0, t_end): exactly one
        RSPH_ERR, no DATA or GRANT, every INV_ACK of t before the RSPH_ERR. Returns the
        RSPH_ERR's cycle (None when there is not exactly one)."""
        msgs = [m for m in self.hrsp(a, txnid, t0) if m.cycle < t_end]
        errs = [m for m in msgs if m.opcode == D.RSPH_ERR]
        grants = [m for m in msgs if m.opcode == D.RSPH_GRANT]
        data = [m for m in self.env.msg_log.find(port=a, link="hdat", since=t0, txnid=txnid)
                if m.cycle < t_end]
        invs = [m.cycle for m in msgs if m.opcode == D.RSPH_INV_ACK]
        order = [(m.cycle, "ERR" if m.opcode == D.RSPH_ERR else
                  "INV_ACK" if m.opcode == D.RSPH_INV_ACK else str(m.opcode)) for m in msgs]
        self.logger.info(f"{what}: port {a} RSP link for txnid {txnid} from cycle {t0}: "
                         f"{order}")
        if not self.check(len(errs) == 1 and not grants and not data,
                          f"{what}: port {a}'s GetM (txnid {txnid}) got {len(errs)} RSPH_ERR, "
                          f"{len(grants)} GRANT and {len(data)} DATA beats before cycle "
                          f"{t_end}, expected one RSPH_ERR and nothing else"):
            return errs[0].cycle if errs else None
        t_err = errs[0].cycle
        late = [c for c in invs if c > t_err]
        self.check(not late, f"{what}: INV_ACK with txnid {txnid} on port {a}'s RSP link at "
                             f"cycles {late}, after the RSPH_ERR at cycle {t_err} that closed "
                             f"the GetM (ordering rule 10: no INV_ACK with the txnid after "
                             f"its ERR)")
        return t_err

    def check_reuse(self, a, h, txnid, t_reuse, line2, want_acks, what):
        """After A reused txnid for a GetM of line2: every INV_ACK of txnid that follows is
        preceded by a sharer's Inv-Ack for line2 (paired in order), and there are
        want_acks of them (the ack count)."""
        env = self.env
        invs = [m for m in env.msg_log.find(port=h, link="snp", since=t_reuse,
                                            opcode=D.SNP_INV)
                if (m.addr & ~(LINE - 1)) == line2]
        hids = {m.hid for m in invs}
        answers = [m.cycle for m in env.msg_log.find(port=h, link="crsp", since=t_reuse,
                                                      opcode=D.RSPC_INV_ACK)
                   if m.hid in hids]
        relays = [m.cycle for m in self.hrsp(a, txnid, t_reuse, D.RSPH_INV_ACK)]
        self.logger.info(f"{what}: GetM of {line2:#x} (txnid {txnid}, REQ at {t_reuse}): "
                         f"port {h}'s Inv-Acks for it at {answers}, INV_ACKs relayed to port "
                         f"{a} at {relays}")
        early = [r for r, s in zip(relays, answers + [None] * len(relays))
                 if s is None or r <= s]
        self.check(len(relays) == want_acks and not early,
                   f"{what}: port {a}'s GetM of {line2:#x} reusing txnid {txnid} got "
                   f"INV_ACKs at cycles {relays} with port {h}'s Inv-Acks for {line2:#x} at "
                   f"{answers}: expected {want_acks}, each after a sharer's Inv-Ack for the "
                   f"line (an INV_ACK before it belongs to the closed GetM, ordering rule "
                   f"10)")

    async def read_meets(self, cache, line, state, owner, sharers, what, poison=None):
        """The client's read of the line: its answer is the one the model's rule table gives
        for the directory state (owner, sharers) that the pages expect, and no snoop of the
        line is sent when the row has none."""
        rel = R.relations(state, owner, set(sharers), cache.port)
        rule = R.match(self.mode(), "MESI", state, "GetS", *rel)
        t = self.now()
        task = cocotb.start_soon(cache.read(line))
        if not await self.answer(task, ANSWER_CYCLES, f"{what} (port {cache.port} read of "
                                                      f"{line:#x})"):
            return False
        _, got_poison = task.result()
        ids = {r.txnid for r in self.env.msg_log.find(port=cache.port, link="req", since=t,
                                                       opcode=D.REQ_GETS)}
        dat = [m for m in self.env.msg_log.find(port=cache.port, link="hdat", since=t)
               if m.txnid in ids]
        snoops = [m for m in self.env.msg_log.find(link="snp", since=t)
                  if (m.addr & ~(LINE - 1)) == line]
        want = R.GRANT_CODES[rule.grant]
        ok = self.check(len(dat) == 1 and dat[0].grant == want,
                        f"{what}: port {cache.port}'s read of {line:#x} answered "
                        f"{[(m.grant, m.ack_cnt) for m in dat]}, expected DATA with grant "
                        f"{rule.grant} (row {rule.name} on DIR_{state})")
        if not rule.fwd and not rule.inv:
            ok &= self.check(not snoops, f"{what}: snoops {[(m.port, m.opcode) for m in snoops]}"
                                         f" of {line:#x} for a read that row {rule.name} "
                                         f"serves without one")
        if poison is not None:
            ok &= self.check(got_poison == poison, f"{what}: port {cache.port}'s read of "
                                                   f"{line:#x} poisoned {got_poison}, "
                                                   f"expected {poison}")
        return ok

    def invs_answered(self, ports, since):
        """Each port has answered an Inv (INV_ACK on its crsp link) at or after since."""
        return all(self.env.msg_log.first(port=p, link="crsp", since=since,
                                          opcode=D.RSPC_INV_ACK) is not None for p in ports)

    async def late_answers(self, late, t0):
        """The late sharer's SNP hold (from t0) ends after HOLD cycles; until its Inv-Ack."""
        if late is None:
            return
        await self.cycles(max(0, HOLD - (self.now() - t0)))
        self.env.ccp[late].driver.hold_ready("snp", False)
        t_late = self.now()
        await self.until(lambda: self.invs_answered([late], t_late), ANSWER_CYCLES)

    async def release_lost_owner(self, a, line, lost, writes, reader, what):
        """Port a leaves isolation (ehn_iso_release.py); the sweep's recall of the line, which
        the directory names a's, writes it poisoned; memory then answers its reads SLVERR,
        and the reader's read meets the model's row for DIR_I, poisoned."""
        problems = await IsoRelease(self, self.regs).run([a], lost_lines=lost)
        for text in problems:
            self.check(False, f"{what}: leaving isolation: {text}")
        self.check(await self.written_poisoned(line, writes),
                   f"{what}: {line:#x} (its row named port {a} the owner) not written to "
                   f"memory poisoned by the isolation sweep's recall")
        self.poison_store(line)
        await self.read_meets(reader, line, "I", None, (), f"{what}: directory after the "
                                                          f"sweep", poison=True)
        await reader.evict(line)

    async def raw_bad_req(self, a, line):
        """A REQ with bad parity on port a, txnid RAW_TXNID (taken from a's client); its
        RSPH_ERR is kept from the client cache. Returns the list the answers go to."""
        agent = self.env.ccp[a]
        cache = agent.cache
        if RAW_TXNID in cache.free_ids:
            cache.free_ids.remove(RAW_TXNID)
        got = []
        fwd = agent.monitor.listener

        def take(msg):
            if msg.link == "hrsp" and msg.txnid == RAW_TXNID and \
                    msg.opcode not in (D.RSPH_CREDIT, D.RSPH_RETRY):
                got.append(msg)
                return
            fwd(msg)
        agent.monitor.listener = take
        agent.driver.send_raw_req(D.REQ_GETS, RAW_TXNID, line, flip="req_par")

        def restore():
            agent.monitor.listener = fwd
        return got, restore

    # -- relook_mem ----------------------------------------------------------------------
    async def damage_empty_ways(self, line):
        """Make the state word of every empty way of the line's set uncorrectable (two bits
        inverted, in one write of the row; valid 0 kept, the tag word good: recoverable ways,
        doc/protocol.rst, Directory errors). Returns the ways damaged as the row then reads
        them (state word uncorrectable, tag word good, valid 0)."""
        inj = SfInject(self.env.dut, self.cfg)
        p = inj.p
        view, addr = inj.locate(line >> 6)
        row = view.read(addr)
        mask = (1 << p.ent_cw) - 1
        flips = 0
        ways = []
        for w in range(p.sf_ways):
            code = (row >> (w * p.ent_cw)) & mask
            _, tg = p.way_words(code)
            if p.way_classify(code) != ("ok", "ok") or tg & 1:
                continue
            bits = p.state_bits(w)
            flips |= (1 << bits[1]) | (1 << bits[-2])
            ways.append(w)
        view.xor(addr, flips)
        await self.cycles(2)
        row = view.read(addr)
        self.logger.info("damaged row: " + "; ".join(
            f"way {w}: {inj._describe((row >> (w * p.ent_cw)) & mask)}"
            for w in range(p.sf_ways)))
        return [w for w in ways
                if p.way_classify((row >> (w * p.ent_cw)) & mask) == ("uncorr", "ok")]

    async def case_relook_mem(self):
        env = self.env
        mesi = self.need_mesi(2)
        if mesi is None:
            return
        a, sharers = mesi[0], mesi[1:3]
        h = sharers[0]
        ac, hc = env.ccp[a].cache, env.ccp[h].cache
        line = self.REGION
        line2 = self.REGION + LINE
        got = await self.shared_by(line, [a] + sharers, leave=a)
        got2 = await self.shared_by(line2, [a, h])
        if not self.check(got == ["S"] * len(sharers) and got2 == ["S", "S"],
                          f"relook_mem: {line:#x} held {got} by ports {sharers}, {line2:#x} "
                          f"held {got2} by ports {[a, h]}: expected S everywhere "
                          f"(construction)"):
            return
        await self.cycles(SETTLE)
        bad = await self.damage_empty_ways(line)
        n_bad = len(bad)
        if not self.check(n_bad == self.cfg.sf_ways - 1,
                          f"relook_mem: ways {bad} damaged in {line:#x}'s set, "
                          f"expected {self.cfg.sf_ways - 1} (construction)"):
            return
        probe = DirFaultProbe(env.dut.u_dut)
        if not self.check(not probe.missing, f"relook_mem: directory fault event "
                                             f"{probe.missing} not found in ehn_top"):
            return
        cocotb.start_soon(probe.run(env.dut.clk))
        env.scoreboard.expect_fault_line(line)
        self.expect_err_on(line)
        for m in env.mem:
            m.slow_reads(line, line + LINE, MEM_SLOW)
        await self.cycles(await self.regs.set_tmo(mem=TMO_MEM_SHORT))
        hd = env.ccp[h].driver
        hd.hold_ready("snp", True)
        t_hold = self.now()
        t0 = self.now()
        task = self.single(ac, D.REQ_GETM, line, store=(0, STORE))
        if not await self.answer(task, ANSWER_CYCLES, f"relook_mem: port {a}'s GetM of "
                                                      f"{line:#x}"):
            hd.hold_ready("snp", False)
            return
        txn = task.result()
        req = self.req_of(a, D.REQ_GETM, t0, line)
        txnid = req.txnid
        # the txnid is taken again at once (ordering rule 10), once the memory timeout is
        # back at a value that L2's read meets
        await self.cycles(await self.regs.set_tmo(mem=TMO_MEM_NORMAL))
        for m in env.mem:
            m.slow_ranges = [r for r in m.slow_ranges if r[0] != line]
        reused = self.reuse_txnid(ac, txnid)
        t_reuse = self.now()
        task2 = self.single(ac, D.REQ_GETM, line2, store=(0, STORE2))
        await self.until(lambda: self.req_of(a, D.REQ_GETM, t_reuse, line2) is not None, 200)
        req2 = self.req_of(a, D.REQ_GETM, t_reuse, line2)
        if not self.check(reused and req2 is not None and req2.txnid == txnid,
                          f"relook_mem: port {a}'s GetM of {line2:#x} sent with txnid "
                          f"{req2.txnid if req2 else None}, expected the closed txnid "
                          f"{txnid} (construction)"):
            hd.hold_ready("snp", False)
            return
        t_req2 = req2.cycle
        await self.cycles(max(0, HOLD - (self.now() - t_hold)))
        hd.hold_ready("snp", False)
        ok = await self.answer(task2, ANSWER_CYCLES, f"relook_mem: port {a}'s GetM of "
                                                     f"{line2:#x} reusing txnid {txnid}")
        invs = {p: env.msg_log.first(port=p, link="snp", since=t0, addr=line)
                for p in sharers}
        self.logger.info(f"relook_mem: GetM txnid {txnid} REQ at {req.cycle}; Inv of {line:#x}"
                         f" taken at {[(p, m.cycle if m else None) for p, m in invs.items()]}"
                         f"; answer failed={txn.failed}; directory fault events "
                         f"{probe.events}; port {h}'s SNP hold {t_hold}..{self.now()}")
        self.check(all(m is not None and m.opcode == D.SNP_INV for m in invs.values()),
                   f"relook_mem: Inv of {line:#x} to the sharers {sharers}: "
                   f"{[(p, m.opcode if m else None) for p, m in invs.items()]}: expected one "
                   f"each (row GM2 applied; construction)")
        self.check(len(probe.events) == self.cfg.sf_ways - 1,
                   f"relook_mem: {len(probe.events)} directory fault events, expected "
                   f"{self.cfg.sf_ways - 1} (one recovery round per damaged way; "
                   f"construction)")
        self.check_closed(a, txnid, t0, t_req2, "relook_mem")
        if ok:
            self.check_reuse(a, h, txnid, t_req2, line2, 1, "relook_mem")
            txn2 = task2.result()
            self.check(not txn2.failed and txn2.store_done and ac.line_state(line2) == "M"
                       and hc.line_state(line2) == "I",
                       f"relook_mem: port {a}'s GetM of {line2:#x} failed {txn2.failed}, "
                       f"store {txn2.store_done}, ports {a}, {h} hold "
                       f"{ac.line_state(line2)}, {hc.line_state(line2)}: expected M and I")
        closed = await self.until_trk_idle(LATE_DONE)
        self.check(closed, f"relook_mem: HN_STATUS.TRK_IDLE not 1 within {LATE_DONE} cycles "
                           f"(L's entry: late R, snoops, repair)")
        self.check(ac.line_state(line) == "I", f"relook_mem: port {a} holds {line:#x} in "
                                               f"{ac.line_state(line)} after its GetM's "
                                               f"RSPH_ERR, expected I (as before)")
        # Error completion repair: RmvI of A (no holder before the GetM) on DIR_EM owner A
        # (row RI6): DIR_I
        await self.read_meets(hc, line, "I", None, (), "relook_mem: repaired directory")
        await hc.evict(line)
        await ac.evict(line2)

    # -- auto_iso -------------------------------------------------------------------------
    async def case_auto_iso(self):
        env = self.env
        mesi = self.need_mesi(2)
        if mesi is None:
            return
        a, sharers = mesi[0], mesi[1:]
        quick = sharers[:2]
        late = sharers[2] if len(sharers) > 2 else None
        ac = env.ccp[a].cache
        line = self.REGION
        fresh = self.REGION + LINE
        got = await self.shared_by(line, [a] + sharers, leave=a)
        if not self.check(got == ["S"] * len(sharers), f"auto_iso: {line:#x} held {got} by "
                                                       f"ports {sharers}, expected S "
                                                       f"(construction)"):
            return
        regs = self.regs
        await regs.set_fatal(regs.fatal | (1 << SRC["CCP_PARITY"]))
        ctrl = MAP.field("HN_CTRL", "EN").put(0, 1)
        await regs.write("HN_CTRL", MAP.field("HN_CTRL", "ISO_AUTO").put(ctrl, 1))
        writes = self.write_marks()
        env.scoreboard.expect_fault_line(line)
        self.expect_err_on(line)
        for m in env.mem:
            m.slow_reads(line, line + LINE, ISO_MEM_SLOW)
        if late is not None:
            env.ccp[late].driver.hold_ready("snp", True)
        ad = env.ccp[a].driver
        ad.hold_ready("hrsp", True)
        t0 = self.now()
        task = self.single(ac, D.REQ_GETM, line, store=(0, STORE))
        ok = await self.until(lambda: self.invs_answered(quick, t0), ANSWER_CYCLES)
        req = self.req_of(a, D.REQ_GETM, t0, line)
        if not self.check(ok and req is not None, f"auto_iso: sharers {quick} did not answer "
                                                  f"their Invs of {line:#x} (construction)"):
            ad.hold_ready("hrsp", False)
            return
        txnid = req.txnid
        await self.cycles(RELAY_WAIT)
        t_bad = self.now()
        raw, restore = await self.raw_bad_req(a, fresh)
        isolated = False
        for _ in range(40):
            if (await regs.iso() >> a) & 1:
                isolated = True
                break
        t_iso = self.now()
        # no second automatic isolation during the release
        await regs.write("HN_CTRL", ctrl)
        await self.cycles(max(0, RSP_HOLD - (self.now() - t0)))
        ad.hold_ready("hrsp", False)
        t_rel = self.now()
        ok = await self.answer(task, ANSWER_CYCLES, f"auto_iso: port {a}'s GetM of {line:#x}")
        await self.late_answers(late, t0)
        await self.cycles(100)
        self.logger.info(f"auto_iso: GetM txnid {txnid} REQ at {req.cycle}, bad REQ at "
                         f"{t_bad}, HN_ISO bit seen by {t_iso}, RSP taken again at {t_rel}, "
                         f"raw answers {[(m.opcode, m.cycle) for m in raw]}")
        self.check(isolated, f"auto_iso: HN_ISO bit {a} not set after the fatal CCP_PARITY "
                             f"with ISO_AUTO")
        log = await regs.read_log()
        self.check(log.valid and log.src == SRC["CCP_PARITY"] and log.port == a,
                   f"auto_iso: first-fault log {log.text()}, expected CCP_PARITY of port {a}")
        if ok:
            self.check(task.result().failed, f"auto_iso: port {a}'s GetM of {line:#x} was "
                                             f"not answered RSPH_ERR")
        self.check_closed(a, txnid, t0, self.now() + 1, "auto_iso")
        self.check(len(raw) == 1 and raw[0].opcode == D.RSPH_ERR,
                   f"auto_iso: the bad-parity REQ (txnid {RAW_TXNID}) answered "
                   f"{[(m.opcode, m.cycle) for m in raw]}, expected one RSPH_ERR")
        restore()
        await self.release_lost_owner(a, line, (line,), writes, env.ccp[sharers[0]].cache,
                                      "auto_iso")

    # -- late_sharer ----------------------------------------------------------------------
    async def case_late_sharer(self):
        env = self.env
        mesi = self.need_mesi(4)
        if mesi is None:
            return
        a, o, s1, s2 = mesi[:4]
        ac, oc = env.ccp[a].cache, env.ccp[o].cache
        s1c, s2c = env.ccp[s1].cache, env.ccp[s2].cache
        line = self.REGION
        line2 = self.REGION + LINE
        await self.cycles(await self.regs.set_tmo(snp=TMO_SNP))
        await oc.write(line, O_BYTES)
        await s1c.read(line)
        await s2c.read(line)
        await ac.write(line2, STORE)
        await s1c.read(line2)
        got = (oc.line_state(line), s1c.line_state(line), s2c.line_state(line),
               ac.line_state(line2), s1c.line_state(line2))
        if not self.check(got == ("O", "S", "S", "O", "S"),
                          f"late_sharer: states {got}, expected O, S, S for {line:#x} at "
                          f"ports {o}, {s1}, {s2} and O, S for {line2:#x} at ports {a}, {s1} "
                          f"(construction)"):
            return
        env.scoreboard.expect_fault_line(line)
        env.scoreboard.expect_snp_tmo(s2, line)
        self.expect_err_on(line)
        for c in (oc, s2c):
            c.lost_lines.add(line)
        self.silence(o, line)
        self.silence(s2, line)
        writes = self.write_marks()
        t0 = self.now()
        task = self.single(ac, D.REQ_GETM, line, store=(0, STORE2))
        if not await self.answer(task, ANSWER_CYCLES, f"late_sharer: port {a}'s GetM of "
                                                      f"{line:#x}"):
            return
        req = self.req_of(a, D.REQ_GETM, t0, line)
        txnid = req.txnid
        inv2 = env.msg_log.first(port=s2, link="snp", since=t0, addr=line)
        # HN_TMO_SNP back at its requirements value, so that S1's bounded hold below is no
        # snoop timeout; then the txnid is taken again at once
        await self.cycles(await self.regs.set_tmo(snp=TMO_SNP_NORMAL))
        reused = self.reuse_txnid(ac, txnid)
        s1d = env.ccp[s1].driver
        s1d.hold_ready("snp", True)
        t_hold = self.now()
        t_reuse = self.now()
        task2 = self.single(ac, D.REQ_GETM, line2, store=(8, STORE2))
        await self.until(lambda: self.req_of(a, D.REQ_GETM, t_reuse, line2) is not None, 200)
        req2 = self.req_of(a, D.REQ_GETM, t_reuse, line2)
        if not self.check(reused and req2 is not None and req2.txnid == txnid and
                          inv2 is not None,
                          f"late_sharer: GetM of {line2:#x} with txnid "
                          f"{req2.txnid if req2 else None} (expected {txnid}), Inv of "
                          f"{line:#x} to port {s2}: {inv2} (construction)"):
            s1d.hold_ready("snp", False)
            return
        t_req2 = req2.cycle
        await self.cycles(20)
        t_lateack = self.now()
        env.ccp[s2].driver.send_raw_crsp(D.RSPC_INV_ACK, inv2.hid)
        await self.cycles(max(0, HOLD - (self.now() - t_hold)))
        s1d.hold_ready("snp", False)
        ok = await self.answer(task2, ANSWER_CYCLES, f"late_sharer: port {a}'s GetM of "
                                                     f"{line2:#x} reusing txnid {txnid}")
        self.logger.info(f"late_sharer: GetM txnid {txnid} REQ at {req.cycle}, port {s2}'s "
                         f"Inv (hid {inv2.hid}) at {inv2.cycle}, its late INV_ACK sent at "
                         f"{t_lateack}")
        self.check_closed(a, txnid, t0, t_req2, "late_sharer")
        if ok:
            self.check_reuse(a, s1, txnid, t_req2, line2, 1, "late_sharer")
            txn2 = task2.result()
            self.check(not txn2.failed and ac.line_state(line2) == "M"
                       and s1c.line_state(line2) == "I",
                       f"late_sharer: port {a}'s GetM of {line2:#x} failed {txn2.failed}, "
                       f"ports {a}, {s1} hold {ac.line_state(line2)}, "
                       f"{s1c.line_state(line2)}: expected M and I")
        await self.snp_tmo_logged(o, line, "late_sharer: the silent owner")
        for p in (o, s2):
            self.voice(p)
        await self.regs.set_iso((1 << o) | (1 << s2))
        await self.cycles(20)
        problems = await IsoRelease(self, self.regs).run([o, s2], lost_lines=(line,))
        for text in problems:
            self.check(False, f"late_sharer: leaving isolation: {text}")
        env.scoreboard.release_port(o, [line])
        env.scoreboard.release_port(s2, [line])
        self.check(await self.written_poisoned(line, writes),
                   f"late_sharer: {line:#x} not written to memory poisoned after the snoop "
                   f"timeout of its O owner, port {o}")
        self.poison_store(line)
        # Error completion repair: RmvI of A (no holder) and of the silent owner after GM7;
        # S1 and S2 invalidated: DIR_I
        await self.read_meets(ac, line, "I", None, (), "late_sharer: repaired directory",
                              poison=True)
        await ac.evict(line)
        await ac.evict(line2)

    # -- grant_iso ------------------------------------------------------------------------
    async def case_grant_iso(self):
        env = self.env
        mesi = self.need_mesi(2)
        if mesi is None:
            return
        a, sharers = mesi[0], mesi[1:3]
        quick = sharers[0]
        late = sharers[1] if len(sharers) > 1 else None
        ac = env.ccp[a].cache
        line = self.REGION
        e_lines = [self.REGION + (k + 1) * LINE for k in range(N_E)]
        await ac.write(line, O_BYTES)
        for p in sharers:
            await env.ccp[p].cache.read(line)
        for ln in e_lines:
            await ac.read(ln)
        got = [ac.line_state(line)] + [env.ccp[p].cache.line_state(line) for p in sharers] \
            + [ac.line_state(ln) for ln in e_lines]
        want = ["O"] + ["S"] * len(sharers) + ["E"] * N_E
        if not self.check(got == want, f"grant_iso: states {got}, expected {want} "
                                       f"(construction)"):
            return
        for ln in [line] + e_lines:
            env.scoreboard.expect_fault_line(ln)
            self.expect_err_on(ln)
        writes = self.write_marks()
        if late is not None:
            env.ccp[late].driver.hold_ready("snp", True)
        ad = env.ccp[a].driver
        ad.hold_ready("hrsp", True)
        t0 = self.now()
        puts = [cocotb.start_soon(ac.evict(ln)) for ln in e_lines]
        await self.cycles(PUT_GAP)
        task = self.single(ac, D.REQ_GETM, line, store=(0, STORE))
        ok = await self.until(lambda: self.invs_answered([quick], t0), ANSWER_CYCLES)
        req = self.req_of(a, D.REQ_GETM, t0, line)
        if not self.check(ok and req is not None, f"grant_iso: port {quick} did not answer "
                                                  f"its Inv of {line:#x} (construction)"):
            ad.hold_ready("hrsp", False)
            return
        txnid = req.txnid
        await self.cycles(RELAY_WAIT)
        t_iso = self.now()
        await self.regs.set_iso(1 << a)
        await self.cycles(max(0, GRANT_RSP_HOLD - (self.now() - t0)))
        ad.hold_ready("hrsp", False)
        t_rel = self.now()
        ok = await self.answer(task, ANSWER_CYCLES, f"grant_iso: port {a}'s GetM of {line:#x}")
        for k, t in enumerate(puts):
            await self.answer(t, ANSWER_CYCLES, f"grant_iso: port {a}'s PutE of "
                                                f"{e_lines[k]:#x}")
        await self.late_answers(late, t0)
        await self.cycles(100)
        put_answers = []
        for ln in e_lines:
            rq = self.req_of(a, D.REQ_PUTE, t0, ln)
            msgs = self.hrsp(a, rq.txnid, t0) if rq is not None else []
            put_answers.append([m.opcode for m in msgs])
        self.logger.info(f"grant_iso: GetM txnid {txnid} REQ at {req.cycle}, HN_ISO written "
                         f"at {t_iso}, RSP taken again at {t_rel}; PutE answers "
                         f"{put_answers}")
        self.check(all(len(x) == 1 and x[0] in (D.RSPH_PUT_ACK, D.RSPH_ERR)
                       for x in put_answers),
                   f"grant_iso: the PutE answers {put_answers}: expected one PUT_ACK or "
                   f"RSPH_ERR each")
        if ok:
            self.check(task.result().failed, f"grant_iso: port {a}'s GetM of {line:#x} "
                                             f"was not answered RSPH_ERR (its pending GRANT "
                                             f"replaced by the isolation)")
        self.check_closed(a, txnid, t0, self.now() + 1, "grant_iso")
        await self.release_lost_owner(a, line, [line] + e_lines, writes,
                                      env.ccp[quick].cache, "grant_iso")

    async def until_trk_idle(self, cycles):
        t_end = self.now() + cycles
        while self.now() < t_end:
            if await self.regs.status_field("TRK_IDLE"):
                return True
            await self.cycles(20)
        return False
