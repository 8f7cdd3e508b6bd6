"""Python client cache: the client side of doc/coherent_port.rst and doc/protocol.rst.

One per coherent port. A MESI-class client holds I, S, E, M (and O, F when the directory
mode grants them: the snoop answers below already follow doc/protocol.rst "Client behaviour
on snoops" for MESI, MOESI and MESIF); a release-consistency (RC) client holds V and I only
and uses GetV and PutV with byte enables.

Tests call the coroutines read(), write(), evict(), atomic() and, for RC, release() and
acquire(); client_reset() resets the client while the home keeps running.
Each waits until the line has no outstanding request (ordering rule 6: one request per
line), then hits locally or issues a request; several lines may be outstanding at once
(distinct txnids; at most CCP_WD_SLOTS requests with data, rule 5).

Stores: a store that needs its line (GetM, or GetV on an RC client) is applied to the line in
the same step that installs the grant, before any other task of the client can run: another
task's acquire (which drops clean V lines) or release cannot fall between the grant and the
store, so no store is lost when several threads share one port.

Far atomics (atomic()): the operand goes on WR_DATA at the word's byte lanes of beat addr[5]
(CAS: the compare value there, the swap value at the same lanes of the other beat; byte
enables on those lanes); the home returns the old line as DATA with GRANT_NONE and ack
count 0, nothing is installed and COMP_ACK follows. A MESI-class client holding the line in
E, M or O writes it back first (an owner's ATOMIC is illegal, row AT4); an RC client writes
its dirty bytes back with PutV and drops the line first.

Completion: a Get (GetS, GetM, GetV) is complete when DATA (or GRANT) and all ack_cnt
relayed INV_ACKs have arrived; the client then sends COMP_ACK with the DATA's hid and
frees the line and the txnid once COMP_ACK has transferred. A Put completes at PUT_ACK,
a PutV at COMP; the line's data is kept until then (a snoop may still need it).

Snoops (doc/protocol.rst, "Client behaviour on snoops"): each is answered at once, in the
order received, from the line's current state: SNP data goes on cdat ahead of any WR_DATA
line not yet started, INV_ACK on crsp; neither waits for the client's own requests. While a
Put is outstanding the line keeps its pre-Put state and data until PUT_ACK, so a snoop is
answered from that state (Fwd-GetS as from the state, Fwd-GetM and Inv end in I). An Inv to
a line whose GetM from S or F is outstanding moves it to I (SM_AD to IM_AD): the DATA that
follows is installed as the whole line. A snoop that the table does not allow for the
line's state (a Fwd-GetS to I or S, Inv to E, M or O, any snoop to an RC client) is a test
error; the client still answers (SNP_ACK for a forward, INV_ACK for an Inv) so that the
run goes on to the end-of-test checks. ``snoop_cover`` counts (snoop, state, what is
outstanding on the line) for the cover points.

Error response: RSPH_ERR closes the request it names (no COMP_ACK, its write-data slot
free); the line keeps what the client held. It is a test error unless the test's
``expect_err(line)`` says the request may fail; ``err_answers`` lists them. No INV_ACK with
its txnid follows it (ordering rule 10): a relayed INV_ACK that arrives before the client
reuses the txnid is a test error naming the ERR that closed the request (``err_closed``,
kept until the txnid is reused or the home resets). On a line in
``lost_lines`` (a test corrupted its directory entry) an Inv to E is answered INV_ACK without
an error. A Fwd-GetM to a client in S, F or I is answered SNP_ACK (the line to I), as the
client table's row for the recovery of a directory error says, on any line: the recovery of
an injected error (HN_ERRINJ SF_DBL) recalls a line that no test names, and the reference
model checks whether the home may send that snoop.

Views for the scoreboard: line_state(line_addr) is the state the client may use now: the
pre-Put state while a Put is outstanding (changed only by the snoops it answers), the state
held before a Get while the Get waits for its data or Inv-Acks (the grant is installed when
the last of them arrives, just before COMP_ACK is queued; a GetM whose line was invalidated
reports I); line_data(line_addr) is its 64 bytes, or None when the state is I.
"""

from collections import Counter, deque

from cocotb.triggers import Event

from dv.agents.ccp.ccp_line import CcpLine
from dv.agents.ccp.ccp_retry import CcpRetry
from dv.agents.ccp.ccp_txn import CcpClientTxn
from dv.env.ehn_defs import D

LINE_MASK = ~(D.EHN_LINE_BYTES - 1)
GRANT_STATE = {D.GRANT_S: "S", D.GRANT_E: "E", D.GRANT_M: "M", D.GRANT_F: "F",
               D.GRANT_V: "V"}
# Grants a request may receive (doc/coherent_port.rst, Messages).
LEGAL_GRANT = {D.REQ_GETS: (D.GRANT_S, D.GRANT_E, D.GRANT_F), D.REQ_GETM: (D.GRANT_M,),
               D.REQ_GETV: (D.GRANT_V,), D.REQ_ATOMIC: (D.GRANT_NONE,)}
GETS = (D.REQ_GETS, D.REQ_GETM, D.REQ_GETV, D.REQ_ATOMIC)
PUTS = (D.REQ_PUTS, D.REQ_PUTE, D.REQ_PUTM, D.REQ_PUTO)
WITH_DATA = (D.REQ_PUTM, D.REQ_PUTO, D.REQ_PUTV, D.REQ_ATOMIC)
OPC_NAME = {v: k[4:] for k, v in D.names("REQ_").items()}
STORE_TRIES = 4     # requests a store makes for its line before it reports an error


class CcpClientCache:
    def __init__(self, port, rc, proto, driver, errors, progress, cycle):
        self.port = port
        self.rc = rc                      # True: release-consistency client
        self.proto = proto                # HN_MODE.PROTO the home was programmed with
        self.drv = driver
        self.errors = errors              # callable(str)
        self.progress = progress          # callable(): a transaction completed
        self.cycle = cycle                # callable() -> current cycle
        self.drv.on_sent["crsp"] = self._crsp_sent
        self.retry = CcpRetry(self, driver)   # RETRY and CREDIT (ccp_retry.py)
        self.completed = 0
        self.latencies = []               # (opcode, cycles from issue to completion)
        self.snoop_cover = Counter()      # (snoop, state, outstanding) -> count
        self.grant_cover = Counter()      # ('GRANT', state) and ('DATA after Inv', grant)
        self.err_answers = []             # (request, line, cycle) of every RSPH_ERR
        self.expect_err = lambda line: False   # a test sets it: lines whose requests may fail
        self.lost_lines = set()           # lines whose directory entry a test corrupted
        self.client_resets = 0            # client_reset() calls (the home kept running)
        self.reset()

    # -- state -------------------------------------------------------------------
    def reset(self):
        """Everything is lost at reset: lines, outstanding requests."""
        self.lines = {}
        self.txns = {}                    # txnid -> CcpClientTxn
        self.busy = {}                    # line -> CcpClientTxn (one request per line)
        self.free_ids = deque(range(1 << D.CCP_TXN_W))
        self.err_closed = {}              # txnid -> (request, line, cycle) of its closing ERR
        self.wd_out = 0
        self.changed = Event()
        self.retry.reset()

    def client_reset(self):
        """The client resets while the home does not (its port and the home keep running).

        Every line, outstanding request, retried request and unused credit is forgotten and
        the driver drops what it had not started sending (CcpDriver.client_reset). Callers
        waiting on a forgotten request return (the request is marked failed; a read returns
        whatever the line held). CREDITs that arrive afterwards for the forgotten retried
        requests are taken without an error (CcpRetry.stale_credits). Messages for any other
        forgotten request are reported as for an unknown txnid, so a test resets a client
        only while none of its requests is admitted and unanswered. Returns the links still
        offering a transfer when the reset was taken."""
        forgotten = list(self.txns.values()) + [t for t in self.busy.values()
                                                if t not in self.txns.values()]
        links = self.drv.client_reset()
        self.lines = {}
        self.txns = {}
        self.busy = {}
        self.free_ids = deque(range(1 << D.CCP_TXN_W))
        self.wd_out = 0
        self.retry.client_reset()
        self.client_resets += 1
        for txn in forgotten:
            txn.failed = True
            txn.done.set()
        self.changed.set()
        return links

    def _line(self, line):
        ln = self.lines.get(line)
        if ln is None:
            ln = CcpLine()
            self.lines[line] = ln
        return ln

    def _err(self, text):
        self.errors(f"port {self.port} client: {text}")

    def line_state(self, line_addr):
        ln = self.lines.get(line_addr & LINE_MASK)
        return ln.state if ln is not None else "I"

    def line_data(self, line_addr):
        ln = self.lines.get(line_addr & LINE_MASK)
        if ln is None or ln.state == "I":
            return None
        return bytes(ln.data)

    def outstanding(self):
        return len(self.busy)

    async def wait_idle(self):
        while self.busy:
            self.changed.clear()
            await self.changed.wait()

    # -- request issue ----------------------------------------------------------------
    async def _wait_line(self, line):
        while line in self.busy:
            self.changed.clear()
            await self.changed.wait()

    async def _request(self, opcode, line, data=None, be=None, store=None, addr=None, aop=0,
                       asize=0, poison=False):
        """Issue one request for a line that the caller has checked is not busy. ``store``
        (offset, bytes) is applied when the grant is installed; ``addr`` is the request's
        byte address (the line when None; an ATOMIC's word address)."""
        txn = CcpClientTxn(opcode, line, with_data=opcode in WITH_DATA, store=store)
        self.busy[line] = txn
        while not self.free_ids or (txn.with_data and self.wd_out >= D.CCP_WD_SLOTS):
            self.changed.clear()
            await self.changed.wait()
        txn.txnid = self.free_ids.popleft()
        self.err_closed.pop(txn.txnid, None)
        txn.issue_cycle = self.cycle()
        self.txns[txn.txnid] = txn
        self.drv.send_req(opcode, txn.txnid, line if addr is None else addr, aop, asize)
        if txn.with_data:
            self.wd_out += 1
            txn.be = be if be is not None else (1 << D.EHN_LINE_BE_W) - 1
            self.drv.send_line(D.DATC_WR_DATA, txn.txnid, bytes(data), be=txn.be,
                               poison=poison)
        await txn.done.wait()
        return txn

    def _finish(self, txn):
        self.txns.pop(txn.txnid, None)
        self.free_ids.append(txn.txnid)
        if self.busy.get(txn.line) is txn:
            del self.busy[txn.line]
        self.completed += 1
        self.latencies.append((txn.opcode, self.cycle() - txn.issue_cycle))
        self.progress()
        txn.done.set()
        self.changed.set()

    # -- operations for tests ---------------------------------------------------------
    async def read(self, addr):
        """Load a line: (64 bytes, poisoned)."""
        line = addr & LINE_MASK
        await self._wait_line(line)
        ln = self.lines.get(line)
        if ln is None or ln.state == "I":
            await self._request(D.REQ_GETV if self.rc else D.REQ_GETS, line)
            ln = self._line(line)
        return bytes(ln.data), ln.poison

    async def write(self, addr, data):
        """Store bytes at addr (within one line)."""
        line = addr & LINE_MASK
        off = addr - line
        if off + len(data) > D.EHN_LINE_BYTES:
            raise ValueError("a store stays within one line")
        for _ in range(STORE_TRIES):
            await self._wait_line(line)
            ln = self.lines.get(line)
            st = ln.state if ln is not None else "I"
            txn = None
            if self.rc:
                if st != "V":
                    txn = await self._request(D.REQ_GETV, line, store=(off, bytes(data)))
            elif st == "E":
                ln.state = "M"               # silent upgrade
            elif st != "M":
                txn = await self._request(D.REQ_GETM, line, store=(off, bytes(data)))
            if txn is not None:
                if txn.store_done:
                    return
                continue                     # the request failed: ask again
            self._apply_store(self._line(line), off, data)
            return
        self._err(f"store to line {line:#x} not performed after {STORE_TRIES} requests")

    def _apply_store(self, ln, off, data):
        ln.data[off:off + len(data)] = data
        ln.poison = False
        if self.rc:
            ln.dirty_be |= ((1 << len(data)) - 1) << off

    async def atomic(self, addr, aop, asize, operand, swap=0, opd_poison=False):
        """A far atomic at addr: (old line, poisoned, failed) once its DATA (or ERR) has
        arrived. operand and swap are integers of the size (ASIZE_32 or ASIZE_64);
        opd_poison sends the operand's WR_DATA beats poisoned."""
        line = addr & LINE_MASK
        while True:
            await self._wait_line(line)
            ln = self.lines.get(line)
            st = ln.state if ln is not None else "I"
            if self.rc and st == "V":
                if ln.dirty_be:
                    await self._request(D.REQ_PUTV, line, ln.data, ln.dirty_be)
                    continue
                ln.state = "I"
            elif not self.rc and st in ("E", "M", "O"):
                await self.evict(line)
                continue
            break
        n = 8 if asize == D.ASIZE_64 else 4
        off = (addr - line) // n * n
        opd = bytearray(D.EHN_LINE_BYTES)
        opd[off:off + n] = (operand & ((1 << 8 * n) - 1)).to_bytes(n, "little")
        other = off ^ (D.EHN_LINE_BYTES // 2)
        opd[other:other + n] = (swap & ((1 << 8 * n) - 1)).to_bytes(n, "little")
        be = (((1 << n) - 1) << off) | (((1 << n) - 1) << other)
        txn = await self._request(D.REQ_ATOMIC, line, bytes(opd), be, addr=addr, aop=aop,
                                  asize=asize, poison=opd_poison)
        return bytes(txn.data), txn.poison, txn.failed

    async def evict(self, addr):
        """Replace a line: PutS, PutE, PutM or PutO (RC: PutV of dirty bytes, or drop)."""
        line = addr & LINE_MASK
        await self._wait_line(line)
        ln = self.lines.get(line)
        st = ln.state if ln is not None else "I"
        if st == "I":
            return
        if self.rc:
            if ln.dirty_be:
                await self._request(D.REQ_PUTV, line, ln.data, ln.dirty_be)
            ln.state = "I"
            ln.dirty_be = 0
            return
        opc = {"S": D.REQ_PUTS, "F": D.REQ_PUTS, "E": D.REQ_PUTE, "M": D.REQ_PUTM,
               "O": D.REQ_PUTO}[st]
        await self._request(opc, line, ln.data if opc in WITH_DATA else None)

    async def release(self):
        """RC release: write every dirty line back with PutV (lines stay V, clean)."""
        pending = []
        for line, ln in list(self.lines.items()):
            if ln.state == "V" and ln.dirty_be:
                pending.append(line)
        for line in pending:
            await self._wait_line(line)
            ln = self.lines[line]
            if ln.state == "V" and ln.dirty_be:
                await self._request(D.REQ_PUTV, line, ln.data, ln.dirty_be)

    async def acquire(self):
        """RC acquire: self-invalidate the clean V lines."""
        for line, ln in self.lines.items():
            if ln.state == "V" and not ln.dirty_be and line not in self.busy:
                ln.state = "I"

    # -- message intake (monitor listener) ---------------------------------------------
    def on_msg(self, msg):
        if msg.link == "hdat":
            self._on_data(msg)
        elif msg.link == "hrsp":
            self._on_rsp(msg)
        elif msg.link == "snp":
            self._on_snoop(msg)

    def _txn(self, msg, what):
        txn = self.txns.get(msg.txnid)
        if txn is None:
            self._err(f"{what} at cycle {msg.cycle} for txnid {msg.txnid}, which has no "
                      f"outstanding request")
        return txn

    def _on_data(self, msg):
        txn = self._txn(msg, "DATA")
        if txn is None:
            return
        name = OPC_NAME.get(txn.opcode, txn.opcode)
        if msg.opcode != D.DATH_DATA:
            self._err(f"hdat opcode {msg.opcode} at cycle {msg.cycle} (txnid {msg.txnid})")
        if txn.opcode not in GETS or txn.answered:
            self._err(f"DATA at cycle {msg.cycle} for {name} txnid {msg.txnid} "
                      f"({'already answered' if txn.answered else 'not a read'})")
            return
        if msg.grant not in LEGAL_GRANT[txn.opcode]:
            self._err(f"DATA at cycle {msg.cycle} for {name} txnid {msg.txnid} line "
                      f"{txn.line:#x} grants {msg.grant}")
        if txn.lost_line:
            self.grant_cover[("DATA after Inv", msg.grant)] += 1
        txn.answered = True
        txn.hid = msg.hid
        txn.acks_need = msg.ack_cnt
        txn.grant = msg.grant
        txn.data = msg.data
        txn.poison = msg.poison
        if msg.err:
            self._err(f"DATA with err at cycle {msg.cycle} for {name} line {txn.line:#x}")
            txn.failed = True
        self._try_complete(txn)

    def _on_rsp(self, msg):
        opc = msg.opcode
        if opc in (D.RSPH_RETRY, D.RSPH_CREDIT):
            self.retry.on_rsp(msg)
            return
        if opc == D.RSPH_INV_ACK and msg.txnid in self.err_closed:
            # The txnid has not been reused since the ERR, so no request of it is open.
            req, line, err_cycle = self.err_closed[msg.txnid]
            self._err(f"relayed INV_ACK at cycle {msg.cycle} for txnid {msg.txnid} after the "
                      f"RSPH_ERR at cycle {err_cycle} that closed its {req} of line "
                      f"{line:#x}: no INV_ACK with a request's txnid follows the ERR that "
                      f"closed the request")
            return
        txn = self._txn(msg, f"RSP opcode {opc}")
        if txn is None:
            return
        name = OPC_NAME.get(txn.opcode, txn.opcode)
        if opc == D.RSPH_INV_ACK:
            # Only a GetM's DATA or GRANT carries an ack count that the requester collects
            # (for COMP and ATOMIC the home collects the Inv-Acks itself).
            if txn.opcode != D.REQ_GETM:
                self._err(f"relayed INV_ACK at cycle {msg.cycle} for {name} txnid "
                          f"{msg.txnid} line {txn.line:#x}: only a GetM receives them")
                return
            txn.acks_got += 1
            if txn.acks_need >= 0 and txn.acks_got > txn.acks_need:
                self._err(f"relayed INV_ACK {txn.acks_got} at cycle {msg.cycle} for txnid "
                          f"{msg.txnid} line {txn.line:#x}, ack count {txn.acks_need}")
                return
            self._try_complete(txn)
        elif opc == D.RSPH_GRANT:
            if txn.opcode != D.REQ_GETM or txn.answered or msg.grant != D.GRANT_M:
                self._err(f"GRANT {msg.grant} at cycle {msg.cycle} for {name} txnid "
                          f"{msg.txnid}")
                return
            # GRANT is the owner upgrade of rule GM6: the requester must still hold the line
            # in O (a Fwd-GetM crossing its GetM would have left it in I, and then the home
            # has to send the whole line).
            ln = self.lines.get(txn.line)
            st = ln.state if ln is not None else "I"
            self.grant_cover[("GRANT", st)] += 1
            if st != "O":
                self._err(f"GRANT without data at cycle {msg.cycle} for line {txn.line:#x} "
                          f"held in {st} (only an O owner upgrades without data)")
            txn.answered = True
            txn.hid = msg.hid
            txn.acks_need = msg.ack_cnt
            txn.grant = msg.grant
            self._try_complete(txn)
        elif opc == D.RSPH_PUT_ACK:
            if txn.opcode not in PUTS or txn.answered:
                self._err(f"PUT_ACK at cycle {msg.cycle} for {name} txnid {msg.txnid}")
                return
            txn.answered = True
            self._line(txn.line).state = "I"
            self._release_slot(txn)
            self._finish(txn)
        elif opc == D.RSPH_ERR:
            self._on_err(msg, txn, name)
        elif opc == D.RSPH_COMP:
            if txn.opcode not in (D.REQ_PUTV, D.REQ_ATOMIC) or txn.answered:
                self._err(f"COMP at cycle {msg.cycle} for {name} txnid {msg.txnid}")
                return
            txn.answered = True
            ln = self._line(txn.line)
            ln.dirty_be &= ~txn.be
            self._release_slot(txn)
            self._finish(txn)
        else:
            self._err(f"illegal home-to-client RSP opcode {opc} at cycle {msg.cycle}")

    def _on_err(self, msg, txn, name):
        """RSPH_ERR: the request failed and is closed (no COMP_ACK; its data slot is free).

        The line keeps what the client held before the request (the directory keeps an
        illegal Put's sender as a holder; snoops change it as usual). Expected only where
        the test said so (expect_err): any other is a test error."""
        if txn.answered:
            self._err(f"RSPH_ERR at cycle {msg.cycle} for {name} txnid {msg.txnid}, already "
                      f"answered")
            return
        self.err_answers.append((name, txn.line, msg.cycle))
        if not self.expect_err(txn.line):
            self._err(f"RSPH_ERR at cycle {msg.cycle} for {name} txnid {msg.txnid} line "
                      f"{txn.line:#x}: the request failed")
        txn.answered = True
        txn.failed = True
        self.err_closed[txn.txnid] = (name, txn.line, msg.cycle)
        self._release_slot(txn)
        self._finish(txn)

    def _release_slot(self, txn):
        if txn.with_data:
            self.wd_out -= 1
            txn.with_data = False

    def _try_complete(self, txn):
        if not txn.answered or txn.acks_need < 0 or txn.comp_queued:
            return
        if txn.acks_got > txn.acks_need:
            self._err(f"{txn.acks_got} INV_ACKs for txnid {txn.txnid} line {txn.line:#x}, "
                      f"ack count {txn.acks_need}")
        if txn.acks_got < txn.acks_need:
            return
        # The state is installed only now: until every Inv-Ack has arrived the client may
        # use only the state it held before the Get.
        if not txn.failed and txn.grant in GRANT_STATE:
            ln = self._line(txn.line)
            ln.state = GRANT_STATE[txn.grant]
            if txn.data:
                ln.data = bytearray(txn.data)
                ln.poison = txn.poison
            ln.dirty_be = 0
            if txn.store is not None and ln.state in ("M", "V"):
                self._apply_store(ln, *txn.store)
                txn.store_done = True
        # a DATA for ATOMIC also frees its write-data slot (rule 5)
        self._release_slot(txn)
        txn.comp_queued = True
        self.drv.send_crsp(D.RSPC_COMP_ACK, txn.hid, token=txn)

    def _crsp_sent(self, token):
        if isinstance(token, CcpClientTxn):
            self._finish(token)

    # -- snoops (doc/protocol.rst, Client behaviour on snoops) ---------------------------
    def _outstanding_kind(self, line):
        txn = self.busy.get(line)
        if txn is None:
            return "none"
        if txn.opcode in PUTS or txn.opcode == D.REQ_PUTV:
            return "put"
        return "get"

    def _on_snoop(self, msg):
        line = msg.addr & LINE_MASK
        if msg.addr & ~LINE_MASK:
            self._err(f"snoop address {msg.addr:#x} not line aligned at cycle {msg.cycle}")
        ln = self.lines.get(line)
        st = ln.state if ln is not None else "I"
        kind = {D.SNP_FWD_GETS: "FGS", D.SNP_FWD_GETM: "FGM", D.SNP_INV: "INV"}.get(
            msg.opcode)
        pending = self._outstanding_kind(line)
        self.snoop_cover[(kind, st, pending)] += 1
        if self.rc:
            self._err(f"snoop opcode {msg.opcode} to an RC client at cycle {msg.cycle} "
                      f"(line {line:#x}): RC lines are not tracked")
            self._answer_unexpected(kind, msg.hid)
            return
        if kind == "FGS":
            self._fwd_gets(msg, line, ln, st)
        elif kind == "FGM":
            self._fwd_getm(msg, line, ln, st)
        elif kind == "INV":
            self._inv(msg, line, ln, st)
        else:
            self._err(f"illegal snoop opcode {msg.opcode} at cycle {msg.cycle}")

    def _answer_unexpected(self, kind, hid):
        """Answer a snoop the table does not allow, after the error, so the run goes on."""
        if kind == "INV":
            self.drv.send_crsp(D.RSPC_INV_ACK, hid)
        elif kind is not None:
            self.drv.send_crsp(D.RSPC_SNP_ACK, hid)

    def _send_snp_data(self, hid, ln, dirty):
        self.drv.send_line(D.DATC_SNP_DIRTY if dirty else D.DATC_SNP_CLEAN, hid,
                           bytes(ln.data), poison=ln.poison)

    def _fwd_gets(self, msg, line, ln, st):
        """M, E: MESI and MESIF to S, MOESI to O; O stays O; F to S. Data always sent."""
        moesi = self.proto == D.PROTO_MOESI
        if st in ("M", "E"):
            dirty = st == "M"
            ln.state = "O" if moesi else "S"
        elif st == "O":
            dirty = True
        elif st == "F":
            dirty = False
            ln.state = "S"
        else:
            self._err(f"Fwd-GetS to a client in {st} for line {line:#x} at cycle "
                      f"{msg.cycle}: only E, M, O and F answer it")
            self._answer_unexpected("FGS", msg.hid)
            return
        self._send_snp_data(msg.hid, ln, dirty)

    def _fwd_getm(self, msg, line, ln, st):
        """M, O: to I with dirty data; E: to I with clean data."""
        if st in ("M", "O", "E"):
            ln.state = "I"
            self._send_snp_data(msg.hid, ln, st != "E")
        else:
            # S, F or I: the client table's row for the recovery of a directory error, which
            # recalls the line from every MESI-class port in turn (doc/protocol.rst, Directory
            # errors, Recovery recall; Client behaviour on snoops): SNP_ACK, no data, to I (a
            # clean shared copy is dropped). The client cannot tell that recall from another
            # Fwd-GetM (a snoop carries no requester), and an error injection (HN_ERRINJ
            # SF_DBL) recovers a line no test names, so the agent answers by the table; whether
            # the home may send the snoop is the reference model's check (the row or the
            # recovery that explains it)
            if ln is not None:
                ln.state = "I"
            self.drv.send_crsp(D.RSPC_SNP_ACK, msg.hid)

    def _inv(self, msg, line, ln, st):
        """S, F, I: to I, INV_ACK. A GetM outstanding from S or F continues as from I."""
        if st in ("M", "O") or (st == "E" and line not in self.lost_lines):
            self._err(f"Inv to an owner in {st} for line {line:#x} at cycle {msg.cycle}")
        txn = self.busy.get(line)
        if txn is not None and txn.opcode == D.REQ_GETM and st in ("S", "F"):
            txn.lost_line = True
        if ln is not None:
            ln.state = "I"
        self.drv.send_crsp(D.RSPC_INV_ACK, msg.hid)
