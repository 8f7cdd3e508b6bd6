"""Transaction-level reference model of Ermine-HN: directory, memory image and line data.

Written from doc/protocol.rst (rule table, client behaviour on snoops) and
doc/coherent_port.rst (messages, flows, ordering rules); it never reads the RTL.

API
---
::

    m = EhnModel(n_ccp, proto, port_classes, seed, client_views=None, allow_err=False)
    m.ccp(msg)     # dv.env.ehn_txn.CcpMsg: one per handshake on req/snp/hrsp/crsp and one per
                   # completed line on hdat/cdat, in the order the monitors publish them
    m.mem(msg)     # dv.env.ehn_txn.MemMsg: one per memory-port burst once it has completed
    m.finish()     # end-of-test checks; returns m.errors
    m2 = m.after_reset(mem_line=None)   # the model for the traffic after a reset of the home
    m.errors       # failure messages: port, txnid, line, row, expected and observed values
    m.notes        # information that is not a failure (e.g. illegal requests left unanswered)
    m.stats        # collections.Counter: grants, grant_checks, data_checks, swmr_checks,
                   # coherence_checks, mem_write_checks, poison_checks, row.<name> ...

``proto`` is an HN_MODE.PROTO value, ``port_classes`` a list of HN_PORTCFGn.CLASS values,
``seed`` the seed of dv.env.ehn_mem_pattern.line_pattern (the initial memory contents).
``client_views`` (optional): objects with ``.port``, ``.line_state(line_addr)`` returning one
of 'I', 'S', 'E', 'M', 'O', 'F', 'V' and ``.line_data(line_addr)`` returning 64 bytes or None,
``line_addr`` being the line's byte address. line_state must report the state the client
may use: a line whose Get waits for data or Inv-Acks reports the state held before the Get.

Serialization order
-------------------
The home blocks a line from a request's serialization until its transaction completes
(doc/coherent_port.rst, ordering rule 7), so the model applies the rule of a request when its
answer is seen at the port: DATA or GRANT for GetS, GetM, GetV and ATOMIC; PUT_ACK or COMP for
the Puts and PutV. A Put's or PutV's answer may reach its port after a later transaction on
the same line has been serialized, and answers to different ports may arrive in either order
(the line is released when the write reaches the write-back buffer). So at any answer the
model also tries the Puts and PutVs of that line that are seen (with their WR_DATA where they
carry data) but not yet answered, as serialized before it (at most three, in REQ order,
fewest first), and takes the first order that explains everything seen:

- a request placed before must have a legal row, and every snoop that row sends must have
  been seen and answered (its transaction released the line only then);
- at a Get's answer: the grant, ack count and the forwards and Invs seen with the answer's
  hid are those of the Get's row;
- at a Put's answer: the answer kind is the row's; a PutV's forwards and Invs were seen and
  answered (its COMP waits for them); and every snoop seen on the line that no transaction
  has claimed is sent by a row of a request still waiting, taken in REQ order after it (a
  Fwd-GetM to a Put's requester seen before its PUT_ACK is so evidence that a PutV was
  serialized first, and the Put then meets ST3).

When no order explains the answer, the REQ order (nothing placed) applies and the checks
report it. A request so placed is checked again when its answer arrives. A Get is never
placed before another request's answer: its transaction holds the line until its COMP_ACK,
which the requester sends only after its DATA or GRANT.

Reset
-----
``after_reset`` returns a fresh model (same parameters, seed and client views) and keeps the
errors, notes and counts found so far. Everything in flight is dropped: requests, WR_DATA,
snoops, memory reads, the directory (all lines I) and the predicted client states. A line's
memory image after the reset: where every write the model made or saw on it had been seen
and paired, and no request that may write it was open, the old image (memory holds it);
where a write may have been in flight (an open request on the line that carries data or
whose row writes memory, forwarded dirty data included; a write expected or seen but not
paired), memory may or may not hold it, so the image comes from ``mem_line(line_addr)`` (the
memory agent's contents at the reset, 64 bytes; no poison, as memory keeps none) when given;
without it the line is unknown, and a request or memory write on it after the reset is an
error (the traffic after the reset has to keep off such lines). With ``mem_line`` given, a
settled line whose contents differ from the old image is an error too.

Checks
------
At every answer: the row's answer kind, grant and ack count; the data delivered equals the
model's value (memory image, or the data the owner forwarded for this transaction); poison
(a memory read with SLVERR or DECERR, or poisoned source data, arrives poisoned); a Put or
PutV is answered only after its WR_DATA arrived; the forwards and Invs seen are those of the
row; SWMR across the client views. At COMP_ACK: all Inv-Acks relayed, every expected snoop
seen and answered, directory, the model's client states and the client views agree. Memory
writes seen on the AXI ports match the model's writes per line in order (data under the
strobes, the bytes the row writes covered, poison on AWUSER). A PutV whose forward is
answered SNP_DIRTY expects two writes, the owner's line (all strobes, the forwarded poison)
and then the PutV's bytes; with SNP_CLEAN only the PutV's bytes (doc/architecture.rst,
"Direct transfer of forwarded data"). A write that the memory interface merged over a
buffered entry of its line carries that entry's strobes too and its poison by the merge rule
of doc/units/memory_interface.rst. At finish: every request answered exactly once, every
snoop explained and answered, every write seen.

Ingress errors (dv/model/ehn_model_ingress.py): a REQ with a deliberate parity error, an
illegal opcode or a credit it does not have is expected to be answered RSPH_ERR with the
received txnid, after its data when the received opcode carries data, with no row applied
and nothing written; a crsp with bad parity, an undefined opcode or a hid >= TRK_DEPTH
changes nothing; a cdat line with a deliberate parity error is taken poisoned, one with
opcode 3 or a WR_DATA id with bit 6 set is discarded. Recovery (doc/units/ingress.rst): a
misaligned ATOMIC is dropped like an illegal aop; a request that failed parity pairs with
the port's oldest line by order; an RSPH_ERR for a request with data whose line never came
is the pairing bound's (no row applied); an RSPH_ERR naming a line that waits with no
request retires that line.
"""

import itertools
from collections import Counter, deque

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.model.ehn_atomic import aop_legal, atomic_op
from dv.model.ehn_model_ingress import IngressRules
from dv.model.ehn_model_line import ModelLine
from dv.model.ehn_model_req import ModelReq
from dv.model.ehn_model_snoop import ModelSnoop
from dv.model import ehn_rules as R

LINE_BYTES = D.EHN_LINE_BYTES
FULL_BE = (1 << D.EHN_LINE_BE_W) - 1
GET_OPS = frozenset(("GetS", "GetM", "GetV", "ATOMIC"))
PUT_OPS = frozenset(("PutS", "PutE", "PutM", "PutO", "PutV"))
MAX_PUT_REORDER = 3
IO_SLOT_MASK = 0x1F     # an I/O line request's slot: txnid[4:0] (doc/units/iobridge.rst)


def _merge(base, data, be):
    out = bytearray(base)
    for i in range(LINE_BYTES):
        if (be >> i) & 1:
            out[i] = data[i]
    return bytes(out)


def _hx(b):
    return b.hex() if b is not None else "None"


def _fmt_dir(st):
    state, owner, sharers = st
    return f"{state} owner {owner} sharers {sorted(sharers)}"


def _diff(exp, obs):
    """Expected and observed lines, with the first byte that differs."""
    if exp is None or obs is None or len(exp) != len(obs):
        return _hx(exp), _hx(obs)
    i = next((k for k in range(len(exp)) if exp[k] != obs[k]), None)
    if i is None:
        return _hx(exp), _hx(obs)
    return f"byte {i} = 0x{exp[i]:02x} (line {_hx(exp)})", f"0x{obs[i]:02x} (line {_hx(obs)})"


def _next_dir(st, rule, r):
    """Directory entry after a row's next state, owner and sharers actions."""
    state, owner, sharers = st
    if rule.illegal:
        return st
    ns = state if rule.nxt == "keep" else rule.nxt
    no = {"keep": owner, "r": r, "none": None}[rule.owner]
    sh = set(sharers)
    if rule.sharers == "+r":
        sh.add(r)
    elif rule.sharers == "-r":
        sh.discard(r)
    elif rule.sharers == "=r":
        sh = {r}
    elif rule.sharers == "clr":
        sh = set()
    if ns == "I":
        no, sh = None, set()
    elif ns == "S":
        no = None
    return ns, no, frozenset(sh)


def _dir_ok(st):
    state, owner, sharers = st
    if state == "I":
        return not sharers and owner is None
    if state == "S":
        return bool(sharers) and owner is None
    if state == "EM":
        return owner is not None and sharers == frozenset((owner,))
    return owner is not None and owner in sharers


def _allowed(st, p):
    """Client states consistent with the directory entry for port p."""
    state, owner, sharers = st
    if p not in sharers:
        return frozenset("I")
    if state == "EM":
        return frozenset("EM")
    if state in ("O", "F") and p == owner:
        return frozenset(state)
    return frozenset("S")


class EhnModel:
    def __init__(self, n_ccp, proto, port_classes, seed, client_views=None, allow_err=False,
                 trk_depth=None, n_iop=0):
        self.n_ccp = n_ccp
        # I/O ports are requesters n_ccp .. n_ccp + n_iop - 1 of class RC (io() below)
        self.n_iop = n_iop
        self.n_ports = n_ccp + n_iop
        self.trk_depth = trk_depth
        # victim entries: the top TRK_VIC_RES = max(2, TRK_DEPTH/32) tracker entries
        # (doc/units/tracker.rst); a snoop with such a hid is a back-invalidation
        self.vic_base = (trk_depth - max(2, trk_depth // 32)) if trk_depth else None
        self.dir_err_lines = set()    # lines a test gave an uncorrectable directory error
        self.dir_fence_lines = set()  # of those, lines of a fenced set (no recall comes)
        self.fault_lines = set()      # lines a fault test made lost (expect_fault_line)
        self.silent = set()           # (port, line) of a silent Inv target (expect_snp_tmo)
        self.tmo_snoops = [dict() for _ in range(n_ccp + n_iop)]  # hid -> Inv timed out
        self.sf_dbl = None            # (sets, set) of an injected SF_DBL (expect_sf_dbl)
        self.fault_notes = []         # what the checks found on those lines (not errors)
        self.drop_next = [0] * (n_ccp + n_iop)  # REQs to drop by an injection (per port)
        self.proto = proto
        self.port_classes = list(port_classes)
        self.mode = R.mode_of(proto)
        self.classes = [R.class_of(c) for c in port_classes]
        if len(self.classes) != n_ccp:
            raise ValueError("port_classes needs one class per coherent port")
        self.classes += ["RC"] * n_iop
        self.seed = seed
        self.views = {v.port: v for v in (client_views or [])}
        self.allow_err = allow_err
        self.errors = []
        self.notes = []
        self.stats = Counter()
        self.ingress = IngressRules(n_ccp, trk_depth, self.stats)
        self.lines = {}
        self.cst = {}                                   # (port, line) -> predicted state
        n = self.n_ports
        self.active = [dict() for _ in range(n)]    # txnid -> ModelReq until closed
        self.wd_reqs = [deque() for _ in range(n)]  # requests waiting for WR_DATA
        self.wd_lines = [deque() for _ in range(n)]  # WR_DATA waiting for its request
        self.snp_q = [list() for _ in range(n)]     # snoops not yet answered
        self.reads = {}                                 # (arid, line) -> [MemMsg]
        self.poison_wait = {}                           # (hid, line) -> (req, observed)
        # line -> [MemMsg]: writes answered SLVERR or DECERR whose one retry is still to come
        # (doc/units/memory_interface.rst, B responses: the first attempt's error issues the
        # write once more with the same row; the retry's error abandons it)
        self.retry_writes = {}
        self.seq = 0
        self.mem_image = {}     # line -> (bytes, poison): image left by a reset
        self.mem_unknown = set()  # lines whose contents a reset left unknown

    # ------------------------------------------------------------------ helpers
    def _err(self, what, port=None, txnid=None, line=None, row=None, exp=None, obs=None,
             hang=False):
        """Record a failed check. On a line of expect_fault_line the finding is a note
        (fault_notes), unless it is a request never answered (hang)."""
        loc = []
        if port is not None:
            loc.append(f"port {port}")
        if txnid is not None:
            loc.append(f"txnid {txnid}")
        if line is not None:
            loc.append(f"line 0x{line << 6:x}")
        if row is not None:
            loc.append(f"row {row}")
        msg = f"{' '.join(loc)}: {what}"
        if exp is not None or obs is not None:
            msg += f": expected {exp}, observed {obs}"
        if line in self.fault_lines and not hang:
            self.fault_notes.append(msg)
            return
        self.errors.append(msg)

    def _err_hang(self, req, what, row=None, exp=None, obs=None):
        self._err(what, req.port, req.txnid, req.line, row, exp, obs, hang=True)

    def _rerr(self, req, what, row=None, exp=None, obs=None):
        self._err(what, req.port, req.txnid, req.line,
                  row if row is not None else (req.rule.name if req.rule else None), exp, obs)

    def _line(self, index):
        ln = self.lines.get(index)
        if ln is None:
            if index in self.mem_unknown:
                self._err("line used after a reset with a write to it in flight: its memory "
                          "contents are unknown to the model (the reset gave no memory "
                          "contents)", line=index)
            mem, poison = self.mem_image.get(index, (None, False))
            ln = ModelLine(index=index, mem=mem if mem is not None
                           else line_pattern(self.seed, index << 6), mem_poison=poison)
            ln.latest = ln.mem
            self.lines[index] = ln
        return ln

    def expect_dir_error(self, line_addr, recall=True):
        """A test has damaged the directory way of this line (doc/protocol.rst, Directory
        errors): a request of the line may be answered RSPH_ERR.

        recall=True, a recoverable way (its tag word good, its state lost or corrupt): the
        data of a PutM, PutO or PutV so answered is released unwritten (the sender keeps
        the line), and the recovery's victim entry recalls the line from every MESI-class
        port (Fwd-GetM or Inv, any of them), a SNP_DIRTY answer written to memory.
        recall=False, a line of a fenced set (a tag-lost way in it): the data of a PutM,
        PutO or PutV so answered is written to memory poisoned, and no recall comes."""
        self.dir_err_lines.add(line_addr >> 6)
        if recall:
            self.dir_fence_lines.discard(line_addr >> 6)
        else:
            self.dir_fence_lines.add(line_addr >> 6)

    def expect_sf_dbl(self, sf_sets, set_idx=None):
        """HN_ERRINJ.SEL = SF_DBL was armed: the next lookup (of set set_idx, any set when
        None) reads way 0's state word uncorrectable (doc/units/snoop_filter.rst, Error
        injection). Which line way 0 holds is the filter's allocation, which the model does
        not follow, so the model takes as that way's recovery (doc/protocol.rst, Directory
        errors) the first back-invalidation of a line of that set that no EVICT row explains
        and whose snoops are all Fwd-GetM or Inv to MESI-class ports: from then on the line
        is recalled as expect_dir_error says (until clear_dir_error). One recovery per call;
        a later call replaces one not yet taken (a way 0 without a line recalls nothing)."""
        self.sf_dbl = (sf_sets, set_idx)

    def _take_sf_dbl(self, ev, ln):
        """Is ev the recovery recall of the injected SF_DBL (expect_sf_dbl)? Takes it."""
        if self.sf_dbl is None or self._recalled(ln.index):
            return False
        sets, set_idx = self.sf_dbl
        if set_idx is not None and (ln.index & (sets - 1)) != set_idx:
            return False
        got = [(s.port, s.kind) for s in ev.snoops]
        if not got or not all(k in ("INV", "FGM") and self.classes[p] == "MESI"
                              for p, k in got):
            return False
        self.sf_dbl = None
        self.dir_err_lines.add(ln.index)
        self.dir_fence_lines.discard(ln.index)
        self.notes.append(f"line {ln.index << 6:#x}: back-invalidation {ev.txnid} taken as "
                          "the recovery of the injected SF_DBL")
        return True

    def clear_dir_error(self, line_addr):
        """The line's directory error is over (recovered, or its set's fence cleared): its
        requests are checked by their rows again."""
        self.dir_err_lines.discard(line_addr >> 6)
        self.dir_fence_lines.discard(line_addr >> 6)

    def _recalled(self, index):
        """A line whose directory way is recovered by a recall of every MESI-class port."""
        return index in self.dir_err_lines and index not in self.dir_fence_lines

    def expect_fault_line(self, line_addr):
        """A fault test made this line lost (a silent snoop target, a memory timeout, an
        isolated owner: doc/units/safety.rst, Timeouts and Port isolation): from now on any
        answer of its requests is accepted (RSPH_ERR included) and the data, poison,
        directory and snoop checks of the line are notes, not errors (so is a COMP_ACK of
        an answer that no row of the model's entry explains: the model does not follow
        what the fault did to the directory, e.g. the error completion's repair). A
        request of the line never answered is still an error (a hang)."""
        self.fault_lines.add(line_addr >> 6)

    def expect_snp_tmo(self, port, line_addr):
        """The port's client never answers an Inv of this line (a test silenced it): the
        home's snoop timeout completes the Inv as if the port had answered INV_ACK, relays
        that Inv-Ack to the requester and keeps the requester's answer where its line
        comes from memory or needs none (doc/units/safety.rst, Timeouts; doc/units/
        tracker.rst, Error completion, SNP kind). So a transaction's Inv to the port that is
        unanswered at its COMP_ACK counts as answered by the timeout (the ack count is
        still checked against the Inv-Acks relayed), and the port is then no holder of the
        line. The client itself still holds its copy (the fault), so its view of the line
        is left out of the SWMR and agreement checks until release_port. A later INV_ACK
        of the port for that Inv is the late answer, which the home drops (a note here).
        A forward to a silent port is not covered: its line is lost (expect_fault_line)."""
        self.silent.add((port, line_addr >> 6))

    def _inv_timed_out(self, sn):
        """A silent port's unanswered Inv counted as answered by the snoop timeout."""
        if sn.answer or sn.kind != "INV" or (sn.port, sn.line) not in self.silent:
            return False
        if sn in self.snp_q[sn.port]:
            self.snp_q[sn.port].remove(sn)
        sn.answer = "TMO"
        self.tmo_snoops[sn.port][sn.hid] = sn
        self.cst[(sn.port, sn.line)] = "I"
        self.stats["snp_tmo_invs"] += 1
        self.notes.append(f"port {sn.port} line 0x{sn.line << 6:x}: Inv hid {sn.hid} counted "
                          f"as answered by the snoop timeout")
        return True

    def expect_drop_next(self, port, why="inject"):
        """The next REQ on the port is dropped by the home (HN_ERRINJ CCP_PAR: a parity
        error forced on that port's next message) and answered RSPH_ERR."""
        self.drop_next[port] += 1

    def release_port(self, port, line_addrs):
        """The port's client was reset and the port released after its isolation sweep
        (doc/units/safety.rst, Port isolation, Leaving isolation): no way names the port. For
        each given line the directory holds with the port as a sharer or MESIF forwarder
        (states S and F; a line the port owned is the sweep's recall and is not changed
        here), the port is taken out: F with the port as forwarder becomes S with no owner,
        and a line left with no sharer becomes I. The port's predicted state is I."""
        for addr in line_addrs:
            ln = self._line(addr >> 6)
            self.cst[(port, ln.index)] = "I"
            self.silent.discard((port, ln.index))
            if port not in ln.sharers or ln.state not in ("S", "F"):
                continue
            sharers = ln.sharers - {port}
            state, owner = ln.state, ln.owner
            if state == "F" and owner == port:
                state, owner = "S", None
            if not sharers:
                state, owner = "I", None
            ln.state, ln.owner, ln.sharers = state, owner, frozenset(sharers)

    def _is_victim(self, hid):
        return self.vic_base is not None and hid >= self.vic_base

    def _rule(self, req, st):
        state, owner, sharers = st
        h, w, x = R.relations(state, owner, sharers, req.port)
        return R.match(self.mode, self.classes[req.port], state, req.op, h, w, x)

    def _pending_put_ports(self, ln):
        return {q.port for q in ln.pending if q.op in PUT_OPS}

    # ------------------------------------------------------------------ inputs
    def ccp(self, msg):
        handler = {"req": self._on_req, "snp": self._on_snp, "hrsp": self._on_hrsp,
                   "crsp": self._on_crsp, "hdat": self._on_hdat, "cdat": self._on_cdat}
        if msg.link not in handler:
            self._err(f"unknown link {msg.link!r}", msg.port)
            return
        if not 0 <= msg.port < self.n_ccp:
            self._err(f"message on port {msg.port} outside 0..{self.n_ccp - 1}")
            return
        handler[msg.link](msg)

    def io(self, iop, msg):
        """A line request of I/O port ``iop`` as the home sees it (doc/units/iobridge.rst),
        given as a CcpMsg of requester n_ccp + iop (msg.port is overwritten): ``req`` at the
        bridge's request handshake toward the ingress (GetV or PutV, txnid, line address);
        ``hdat`` per GetV line delivered on the port's data stream (both beats; grant
        GRANT_V, ack count 0, poison, err); ``hrsp`` per COMP or ERR for the source;
        ``crsp`` per COMP_ACK event (opcode RSPC_COMP_ACK, hid the entry); ``cdat`` WR_DATA
        per read of a PutV's slot by the memory interface (txnid, data, byte enables),
        paired with its request by the slot index (txnid[4:0]), not by order."""
        if not 0 <= iop < self.n_iop:
            self._err(f"I/O message on I/O port {iop} outside 0..{self.n_iop - 1}")
            return
        msg.port = self.n_ccp + iop
        if msg.link == "cdat":
            self._io_wr_data(msg)
            return
        handler = {"req": self._on_req, "hrsp": self._on_hrsp, "crsp": self._on_crsp,
                   "hdat": self._on_hdat}
        if msg.link not in handler:
            self._err(f"I/O port {iop}: no {msg.link!r} messages on an I/O port")
            return
        handler[msg.link](msg)

    def _io_wr_data(self, msg):
        # the bridge names the write slot by txnid[4:0] (doc/units/iobridge.rst: bit 5 of a
        # line request's txnid is 1 for PutV, bits [4:0] the slot); the read port's txnid is
        # matched on those bits
        slot = msg.txnid & IO_SLOT_MASK
        q = self.wd_reqs[msg.port]
        req = next((r for r in q if r.txnid & IO_SLOT_MASK == slot), None)
        if req is None:
            if any(r.txnid & IO_SLOT_MASK == slot and r.data is not None
                   for r in self.active[msg.port].values()):
                return          # the slot read again for the same request (a second write)
            self._err("I/O write data read for no PutV waiting for it", msg.port, msg.txnid)
            return
        q.remove(req)
        req.data, req.be, req.dpoison, req.data_cycle = msg.data, msg.be, msg.poison, msg.cycle

    def port_name(self, port):
        if port >= self.n_ccp:
            return f"I/O port {port - self.n_ccp}"
        return f"port {port}"

    def mem(self, msg):
        index = msg.addr >> 6
        if msg.kind == "read":
            key = (msg.axi_id, index)
            wait = self.poison_wait.pop(key, None)
            if wait is not None:
                self._resolve_poison(wait, msg)
            else:
                self.reads.setdefault(key, []).append(msg)
        elif msg.kind == "write":
            ln = self._line(index)
            pending = self.retry_writes.get(index)
            if pending:
                self._retried(pending.pop(0), msg, ln)
                if not pending:
                    del self.retry_writes[index]
                return
            if msg.resp in (D.AXI_RESP_SLVERR, D.AXI_RESP_DECERR):
                self.retry_writes.setdefault(index, []).append(msg)
            ln.obs_writes.append(msg)
            self._pair_writes(ln)
        else:
            self._err(f"memory port {msg.port}: unknown burst kind {msg.kind!r}")

    # ------------------------------------------------------------------ REQ and WR_DATA
    def _on_req(self, msg):
        op = R.REQ_NAMES.get(msg.opcode)
        req = ModelReq(port=msg.port, txnid=msg.txnid, op=op, opcode=msg.opcode, addr=msg.addr,
                       line=msg.addr >> 6, aop=msg.aop, asize=msg.asize, cycle=msg.cycle,
                       seq=self.seq)
        self.seq += 1
        self.stats["requests"] += 1
        if msg.txnid in self.active[msg.port]:
            self._err("REQ reuses a txnid that is still outstanding", msg.port, msg.txnid,
                      req.line)
        # The ingress rules (parity, credits) are the coherent ports' only: an I/O request
        # has no parity bit and no credit.
        why = self.ingress.req_drop(msg, op) if msg.port < self.n_ccp else None
        if self.drop_next[msg.port]:
            self.drop_next[msg.port] -= 1
            why = "inject"
        if why is None and self.classes[msg.port] == "RC" and op in R.RC_ILLEGAL:
            why = "class"
        if why is None and op == "ATOMIC" and not aop_legal(msg.aop):
            # doc/units/atomic.rst: an illegal aop (10 to 15) is answered RSPH_ERR like an
            # illegal opcode (its data released unwritten)
            why = "aop"
        if why is not None:
            req.expect_drop, req.drop_why = True, why
        self.active[msg.port][msg.txnid] = req
        self._line(req.line).pending.append(req)
        if op in R.DATA_MSGS:
            self.wd_reqs[msg.port].append(req)
            self._pair_wr_data(msg.port)

    def _pair_wr_data(self, port):
        while self.wd_reqs[port] and self.wd_lines[port]:
            req = self.wd_reqs[port].popleft()
            dat = self.wd_lines[port].popleft()
            if dat.txnid != req.txnid and not self.ingress.pair_by_order(req):
                self._err("WR_DATA out of request order (doc/coherent_port.rst rule 5)",
                          port, req.txnid, req.line, exp=f"id {req.txnid}", obs=f"id {dat.txnid}")
            req.data, req.be, req.dpoison, req.data_cycle = dat.data, dat.be, dat.poison, dat.cycle
            if req.op in ("PutM", "PutO") and dat.be != FULL_BE:
                self._rerr(req, "WR_DATA byte enables of a PutM or PutO are not all ones",
                           exp=f"0x{FULL_BE:x}", obs=f"0x{dat.be:x}")

    def _on_cdat(self, msg):
        msg, why = self.ingress.cdat_take(msg)
        if msg is None:
            return          # dropped at ingress (doc/units/ingress.rst)
        kind = R.CDAT_NAMES.get(msg.opcode)
        if kind == "WR_DATA":
            self.wd_lines[msg.port].append(msg)
            self._pair_wr_data(msg.port)
        elif kind in ("SNP_CLEAN", "SNP_DIRTY"):
            self._snoop_answer(msg.port, msg.hid, kind, msg)
        else:
            self._err(f"cdat opcode {msg.opcode} is not defined", msg.port)

    # ------------------------------------------------------------------ snoops
    def _on_snp(self, msg):
        kind = R.SNP_NAMES.get(msg.opcode)
        index = msg.addr >> 6
        if kind is None:
            self._err(f"SNP opcode {msg.opcode} is not defined", msg.port, line=index)
            return
        if msg.addr & (LINE_BYTES - 1):
            self._err("SNP address is not line aligned", msg.port, line=index,
                      exp="addr[5:0] = 0", obs=f"0x{msg.addr:x}")
        sn = ModelSnoop(port=msg.port, kind=kind, hid=msg.hid, line=index, cycle=msg.cycle)
        self.snp_q[msg.port].append(sn)
        self.stats["snoops"] += 1
        ln = self._line(index)
        if self._is_victim(msg.hid):
            self._evict_snoop(ln, sn)
            return
        for txn in ln.open:
            if txn.hid == msg.hid and txn.answer in ("DATA", "GRANT"):
                self._attach(txn, sn)
                return
        for txn in ln.open:
            if txn.op == "PutV" and self._wanted(txn, sn):
                self._attach(txn, sn)
                return
        ln.snoops.append(sn)

    def _evict_snoop(self, ln, sn):
        """A snoop of a victim entry: part of the back-invalidation of the line by that
        entry (doc/protocol.rst, Back-invalidation: Inv to holders, a recall Fwd-GetM to a
        BE or BO owner). Applied once all its snoops are answered (_try_evicts)."""
        self.stats["evict_snoops"] += 1
        ev = next((e for e in ln.evicts if e.txnid == sn.hid), None)
        if ev is None:
            ev = ModelReq(port=-1, txnid=sn.hid, op="EVICT", opcode=-1, addr=ln.addr(),
                          line=ln.index, aop=0, asize=0, cycle=sn.cycle, seq=self.seq)
            self.seq += 1
            ln.evicts.append(ev)
        if sn.kind == "FGS":
            self._err(f"Fwd-GetS from victim entry {sn.hid}: a back-invalidation sends only "
                      "Inv and recall Fwd-GetM", sn.port, line=ln.index)
        if any(s.port == sn.port for s in ev.snoops):
            self._err(f"victim entry {sn.hid} snoops port {sn.port} twice for one line",
                      sn.port, line=ln.index)
        sn.txn = ev
        ev.snoops.append(sn)

    def _evict_explains(self, ev, st, ln):
        """Do the snoops seen of ev equal those of its EVICT row on entry st?"""
        got = [(s.port, s.kind) for s in ev.snoops]
        if self._recalled(ln.index):
            return all(k in ("INV", "FGM") and self.classes[p] == "MESI" for p, k in got)
        rule = self._evict_rule(st)
        fwd, inv = self._exp_snoops(rule, st, -1)
        want = ({fwd} if fwd else set()) | {(p, "INV") for p in inv}
        return want == set(got) and len(got) == len(want)

    def _evict_rule(self, st):
        state, owner, sharers = st
        h, w, x = R.relations(state, owner, sharers, -1)
        return R.match(self.mode, "MESI", state, "EVICT", h, w, x)

    def _try_evicts(self, ln, final=False):
        """Apply every back-invalidation of the line whose snoops are all answered, on the
        entry left by the Puts seen and not yet answered that must come first: a Put ahead
        of the EVICT in the line's chain may be answered after the EVICT's snoops. The first
        order (fewest Puts, REQ order) whose EVICT row sends exactly the snoops seen is
        taken; with final set, an EVICT no order explains is reported."""
        for ev in list(ln.evicts):
            if not all(s.answer for s in ev.snoops):
                if final:
                    self._rerr(ev, "back-invalidation with snoops never answered")
                    ln.evicts.remove(ev)
                continue
            cands = [q for q in ln.pending if q.rule is None and q.op in PUT_OPS
                     and not q.expect_drop and (q.op not in R.DATA_MSGS or q.data is not None)]
            done = False
            for n in range(0, min(len(cands), MAX_PUT_REORDER) + 1):
                for subset in itertools.combinations(cands, n):
                    placed = self._try_order(subset, ln)
                    if placed is not None and self._evict_explains(ev, placed[0], ln):
                        self._place(ln, subset)
                        self._apply_evict(ev, ln)
                        done = True
                        break
                if done:
                    break
            if not done and self._take_sf_dbl(ev, ln):
                self._apply_evict(ev, ln)
                continue
            if not done and final:
                self._rerr(ev, "back-invalidation snoops explained by no directory entry",
                           exp=f"the EVICT row's snoops on {_fmt_dir(ln.dir())}",
                           obs=sorted((s.port, s.kind) for s in ev.snoops))
                ln.evicts.remove(ev)

    def _apply_evict(self, ev, ln):
        st = ln.dir()
        lost = self._recalled(ln.index)
        rule = R.Rule("EVICT-DIRERR", frozenset(), R.ANY_MODE, R.ALL_STATES, nxt="I",
                      wb=True) if lost else self._evict_rule(st)
        ev.rule, ev.dir_before = rule, st
        ln.evicts.remove(ev)
        self.stats["evicts"] += 1
        self.stats[f"row.{rule.name}"] += 1
        self.stats[f"evict.{st[0]}"] += 1
        for sn in ev.snoops:
            if sn.kind != "FGM":
                continue
            what = f"EVICT victim entry {ev.txnid} row {rule.name}"
            if sn.answer == "SNP_DIRTY":
                self._mem_write(ln, sn.data, FULL_BE, sn.poison, f"{what} recalled dirty data")
            elif sn.answer == "SNP_CLEAN" and not sn.poison and not ln.mem_poison \
                    and sn.data != ln.mem:
                self._rerr(ev, f"recalled clean data from port {sn.port} differs from the "
                           "memory image", exp=_hx(ln.mem), obs=_hx(sn.data))
        ln.state, ln.owner, ln.sharers = "I", None, frozenset()
        ln.latest = ln.mem

    def _wanted(self, txn, sn):
        """Is sn a snoop the transaction's row asks for and has not been seen yet?"""
        have = [s for s in txn.snoops if s.port == sn.port and s.kind == sn.kind]
        if have:
            return False
        if sn.kind == "INV":
            return sn.port in txn.exp_inv
        return txn.exp_fwd == (sn.port, sn.kind)

    def _attach(self, txn, sn):
        sn.txn = txn
        if not self._wanted(txn, sn):
            self._rerr(txn, f"snoop {sn.kind} to port {sn.port} hid {sn.hid} is not one the row "
                       "sends", exp=f"fwd {txn.exp_fwd}, Inv to {sorted(txn.exp_inv)}",
                       obs=f"{sn.kind} to port {sn.port}")
        txn.snoops.append(sn)

    def _snoop_answer(self, port, hid, kind, msg):
        sn = self._snoop_answer_to(port, hid, kind, msg)
        if sn is not None and sn.txn is not None and sn.txn.op == "EVICT":
            self._try_evicts(self._line(sn.line))

    def _snoop_answer_to(self, port, hid, kind, msg):
        """Record a client's answer to a snoop; returns the snoop (None if it answers none)."""
        q = self.snp_q[port]
        sn = next((s for s in q if s.hid == hid), None)
        if sn is None and kind == "INV_ACK" and hid in self.tmo_snoops[port]:
            late = self.tmo_snoops[port].pop(hid)
            self.stats["late_inv_acks"] += 1
            self.notes.append(f"port {port} line 0x{late.line << 6:x}: late INV_ACK hid {hid} "
                              f"of an Inv the snoop timeout answered (dropped by the home)")
            return None
        if sn is None:
            self._err(f"{kind} for hid {hid} answers no snoop sent to this port", port)
            return None
        q.remove(sn)
        sn.answer, sn.ans_cycle = kind, msg.cycle
        if kind in ("SNP_CLEAN", "SNP_DIRTY"):
            sn.data, sn.poison = msg.data, msg.poison
        if self.classes[port] == "RC":
            self._err(f"snoop {sn.kind} sent to a release-consistency port", port, line=sn.line)
            return sn
        pre = self.cst.get((port, sn.line), "I")
        beh = R.client_on_snoop(self.mode, pre, sn.kind)
        if kind == "SNP_ACK":
            if sn.kind == "INV":
                self._err("SNP_ACK answers an Inv (expected INV_ACK)", port, line=sn.line)
            self.cst[(port, sn.line)] = "I"
            return sn
        if beh is None and self._recalled(sn.line) and sn.txn is not None \
                and sn.txn.op == "EVICT":
            # the recovery of a directory error snoops every port that may hold the line
            self.cst[(port, sn.line)] = "I"
            return sn
        if beh is None:
            self._err(f"{sn.kind} sent to a client the model holds in {pre}: the client "
                      "behaviour table has no entry", port, line=sn.line)
            return sn
        nxt, answers = beh
        if kind not in answers:
            self._err(f"answer to {sn.kind} from a client in {pre}", port, line=sn.line,
                      exp=" or ".join(answers), obs=kind)
        self.cst[(port, sn.line)] = nxt
        return sn

    # ------------------------------------------------------------------ responses
    def _on_crsp(self, msg):
        if self.ingress.crsp_drop(msg) is not None:
            return          # taken and dropped at ingress: changes no entry
        kind = R.CRSP_NAMES.get(msg.opcode)
        if kind in ("INV_ACK", "SNP_ACK"):
            self._snoop_answer(msg.port, msg.hid, kind, msg)
        elif kind == "COMP_ACK":
            self._comp_ack(msg)
        else:
            self._err(f"crsp opcode {msg.opcode} is not defined", msg.port)

    def _on_hdat(self, msg):
        if msg.opcode != D.DATH_DATA:
            self._err(f"hdat opcode {msg.opcode} is not DATA", msg.port, msg.txnid)
            return
        self._answer(msg, "DATA")

    def _on_hrsp(self, msg):
        kind = R.HRSP_NAMES.get(msg.opcode)
        if kind == "INV_ACK":
            req = self.active[msg.port].get(msg.txnid)
            if req is None or req.op not in ("GetM",):
                self._err("relayed INV_ACK for no outstanding GetM", msg.port, msg.txnid)
                return
            req.relayed += 1
            self.stats["inv_acks_relayed"] += 1
        elif kind in ("PUT_ACK", "COMP", "GRANT", "ERR"):
            self._answer(msg, kind)
        elif kind == "RETRY":
            self._retry(msg)
        elif kind == "CREDIT":
            self.stats["credits"] += 1
            if not self.ingress.credit_granted(msg):
                self._err(f"CREDIT of unknown class {msg.grant}", msg.port, msg.txnid)
        else:
            self._err(f"hrsp opcode {msg.opcode} is not defined", msg.port, msg.txnid)

    def _retry(self, msg):
        """RETRY (doc/coherent_port.rst, Retry and credit): the request was not admitted and
        will be sent again, unchanged, with a credit; its data, sent after it in any case, is
        discarded. The model forgets it (a WR_DATA line still due pairs with it and is
        dropped); the resend is a new REQ."""
        req = self.active[msg.port].get(msg.txnid)
        if req is None or req.answered:
            self._err("RETRY for no outstanding request", msg.port, msg.txnid)
            return
        self.stats["retries"] += 1
        self._close(req)
        ln = self._line(req.line)
        if req in ln.pending:
            ln.pending.remove(req)

    def _answer(self, msg, kind):
        req = self.active[msg.port].get(msg.txnid)
        if req is None and kind == "ERR" and msg.port < self.n_ccp and \
                self.ingress.orphan_bound(msg.port, msg.txnid, self.wd_lines[msg.port],
                                          msg.cycle):
            self.stats["err_answers"] += 1
            return          # a line with no request, retired by the pairing bound
        if req is None or req.answered:
            self._err(f"{kind} answers no outstanding request (unknown or answered twice)",
                      msg.port, msg.txnid)
            return
        req.answered, req.answer = True, kind
        self.stats["grants"] += 1
        ln = self._line(req.line)
        self._try_evicts(ln)
        ln.pending.remove(req)
        if kind == "ERR":
            self._err_answer(req, ln, msg)
            return
        if req.expect_drop:
            self._rerr(req, f"answered a request the home must drop ({req.drop_why})",
                       row="CLASS/OPCODE", exp="RSPH_ERR", obs=kind)
            self._close(req)
            return
        if kind == "DATA" and msg.err:
            if not self.allow_err:
                self._rerr(req, "DATA with err set (request failed)", exp="err 0", obs="err 1")
            self._close(req)
            return
        if req.rule is not None:       # a Put placed before a later Get's answer
            self._check_kind(req, req.rule, kind, msg)
            self._put_done(req, msg)
            return
        if req.op in GET_OPS:
            self._serialize_get(req, ln, kind, msg)
        else:
            self._serialize_put(req, ln, kind, msg)
            self._put_done(req, msg)
        self._swmr(ln)

    def _err_answer(self, req, ln, msg):
        """RSPH_ERR: the request failed and is closed (no COMP_ACK; a Put's data released).

        Expected for a request illegal by class or opcode or by its row (in an order of the
        line's Puts that explains it, as for any answer), and for any request of a line the
        test gave an uncorrectable directory error; there the data of a PutM, PutO or PutV
        is written to memory poisoned (doc/protocol.rst, Directory errors)."""
        self.stats["err_answers"] += 1
        if msg.hid or msg.grant or msg.ack_cnt:
            self._rerr(req, "RSPH_ERR fields", exp="hid 0, grant 0, ack count 0",
                       obs=f"hid {msg.hid} grant {msg.grant} ack {msg.ack_cnt}")
        if req.expect_drop:
            row = "CLASS/OPCODE" if req.drop_why in ("opcode", "class", "aop") else \
                f"INGRESS/{req.drop_why.upper()}"
            self.stats[f"row.{row}"] += 1
            if req.op in R.DATA_MSGS and (req.data_cycle is None or
                                          req.data_cycle >= msg.cycle):
                self._rerr(req, "RSPH_ERR for a request with data before its data was "
                           "taken (doc/coherent_port.rst, Error response)", row=row,
                           exp="WR_DATA first", obs=f"ERR at cycle {msg.cycle}")
        elif req.op in R.DATA_MSGS and req.data_cycle is None and req.port < self.n_ccp \
                and self.ingress.head_bound(req, msg.cycle):
            # the queue head waited past the pairing bound for its line
            # (doc/units/ingress.rst, Recovery): ERR with its txnid, no row applied
            self.stats["row.INGRESS/BOUND"] += 1
            if req in self.wd_reqs[req.port]:
                self.wd_reqs[req.port].remove(req)
        elif ln.index in self.fault_lines:
            self.stats["row.FAULT"] += 1
        elif ln.index in self.dir_err_lines:
            self.stats["row.DIRERR"] += 1
            # a fenced set's request data is written poisoned; a recoverable way's is
            # released unwritten (its recall takes the line from the sender)
            if req.op in ("PutM", "PutO", "PutV") and req.data is not None \
                    and ln.index in self.dir_fence_lines:
                new = _merge(ln.mem, req.data, req.be)
                self._mem_write(ln, new, req.be, True,
                                f"{req.desc()} data written poisoned after a directory error")
        else:
            def check(rule, st, pool, placed):
                return [] if rule.illegal else [
                    f"RSPH_ERR for a request its row {rule.name} serves"]
            chosen, rule, probs = self._search_order(req, ln, check)
            for p in probs:
                self._rerr(req, p, row=rule.name, exp=rule.rsp, obs="ERR")
            self._place(ln, chosen)
            req.rule = rule
            self.stats[f"row.{rule.name}"] += 1
        # the client keeps what it held: the directory keeps it as a holder (illegal rows),
        # or the recovery of a directory error snoops it like every port
        self._close(req)

    def _put_done(self, req, msg):
        """A Put or PutV answered: data taken first; the client has given up the line."""
        if req.op in R.DATA_MSGS:
            if req.data_cycle is None:
                self._rerr(req, "answered before its WR_DATA arrived", exp="WR_DATA first",
                           obs=f"answer at cycle {msg.cycle}, no data")
            elif req.data_cycle >= msg.cycle:
                self._rerr(req, "answered before its data was taken",
                           exp=f"cycle > {req.data_cycle}", obs=f"cycle {msg.cycle}")
        if self.classes[req.port] == "MESI" and req.op != "PutV":
            self.cst[(req.port, req.line)] = "I"
        self._close(req)

    def _close(self, req):
        self.active[req.port].pop(req.txnid, None)

    # ------------------------------------------------------------------ serialization
    def _serialize_get(self, req, ln, kind, msg):
        def check(rule, st, pool, placed):
            return self._structural(req, rule, st, kind, msg, pool)
        chosen, rule, probs = self._search_order(req, ln, check)
        for p in probs:
            self._rerr(req, p, row=rule.name)
        self.stats["grant_checks"] += 1
        self._place(ln, chosen)
        rule = self._rule(req, ln.dir())
        self._apply(req, ln, rule, kind, msg)

    def _serialize_put(self, req, ln, kind, msg):
        """A Put or PutV answered: place the line's Puts answered later before it if the
        snoops seen say so (a forward or Inv that only an earlier Put's row explains)."""
        def check(rule, st, pool, placed):
            probs = []
            if rule.illegal:
                probs.append("the row makes the request illegal")
            elif rule.rsp != kind:
                probs.append(f"answer kind: expected {rule.rsp}, observed {kind}")
            # a PutV's COMP waits for its forward's data and its Inv-Acks
            fwd, inv = self._exp_snoops(rule, st, req.port)
            if not self._take_snoops(pool, fwd, inv):
                probs.append("snoops of the row not all seen and answered")
            rest = [q for q in ln.pending
                    if q is not req and q.rule is None and q not in placed]
            left = self._unexplained(pool, rest, _next_dir(st, rule, req.port))
            if left:
                probs.append("snoops explained by no request: "
                             f"{[(s.kind, s.port, s.hid) for s in left]}")
            return probs
        chosen, rule, probs = self._search_order(req, ln, check)
        if probs:
            chosen = ()     # nothing explains it better: REQ order, and the checks report
        self._place(ln, chosen)
        rule = self._rule(req, ln.dir())
        self._check_kind(req, rule, kind, msg)
        self._apply(req, ln, rule, kind, msg)

    def _search_order(self, req, ln, check):
        """The first order that explains the answer of req: (placed, rule, problems).

        Candidates are the line's Puts and PutVs seen (with their WR_DATA where they carry
        data) but not yet answered; subsets of up to MAX_PUT_REORDER of them, in REQ order,
        fewest first, are placed before req. A placed request's row must be legal and every
        snoop it sends must have been seen and answered (its transaction released the line
        before req was serialized). check(rule, state, pool, placed) gives the problems of
        explaining the answer by req's row on the entry left by the placed ones, `pool`
        being the snoops seen and not yet attributed that the placed ones did not take.
        With no consistent order the problems of the REQ order (nothing placed) are returned.
        """
        cands = [q for q in ln.pending if q is not req and q.rule is None and q.op in PUT_OPS
                 and not q.expect_drop and (q.op not in R.DATA_MSGS or q.data is not None)]
        first = None
        for n in range(0, min(len(cands), MAX_PUT_REORDER) + 1):
            for subset in itertools.combinations(cands, n):
                placed = self._try_order(subset, ln)
                if placed is None:
                    continue
                st, pool = placed
                rule = self._rule(req, st)
                probs = check(rule, st, pool, subset)
                if first is None:
                    first = (rule, probs)
                if not probs:
                    return subset, rule, []
        return (), first[0], first[1]

    def _try_order(self, subset, ln):
        """Entry and snoop pool after placing subset in order, or None if it cannot be."""
        st = ln.dir()
        pool = list(ln.snoops)
        for q in subset:
            qr = self._rule(q, st)
            if qr.illegal:
                return None
            fwd, inv = self._exp_snoops(qr, st, q.port)
            if not self._take_snoops(pool, fwd, inv):
                return None
            st = _next_dir(st, qr, q.port)
        return st, pool

    @staticmethod
    def _take_snoops(pool, fwd, inv):
        """Take from pool the earliest seen snoop of each (port, kind) a row sends; False if
        one is missing or not yet answered."""
        for key in ([fwd] if fwd else []) + [(p, "INV") for p in sorted(inv)]:
            s = next((s for s in pool if (s.port, s.kind) == key), None)
            if s is None or not s.answer:
                return False
            pool.remove(s)
        return True

    def _unexplained(self, pool, rest, st):
        """Snoops of pool that none of the requests `rest` (serialized later, taken in REQ
        order from entry st) sends."""
        left = list(pool)
        for q in rest:
            if q.op is None or q.expect_drop:
                continue
            qr = self._rule(q, st)
            if qr.illegal:
                continue
            fwd, inv = self._exp_snoops(qr, st, q.port)
            for key in ([fwd] if fwd else []) + [(p, "INV") for p in sorted(inv)]:
                s = next((s for s in left if (s.port, s.kind) == key), None)
                if s is not None:
                    left.remove(s)
            st = _next_dir(st, qr, q.port)
        return left

    def _place(self, ln, chosen):
        for q in chosen:
            self.stats["puts_placed_early"] += 1
            self._apply(q, ln, self._rule(q, ln.dir()), None, None)

    def _exp_snoops(self, rule, st, r):
        state, owner, sharers = st
        fwd = (owner, rule.fwd) if rule.fwd else None
        inv = set()
        if rule.inv:
            inv = {p for p in sharers if p != r and not (fwd and p == owner)}
            if rule.inv == "others_r" and r in sharers:
                inv.add(r)
        return fwd, frozenset(inv)

    def _exp_ack(self, req, rule, inv):
        if rule.rsp == "COMP" or req.op == "ATOMIC":
            return 0
        return len(inv)

    def _structural(self, req, rule, st, kind, msg, pool):
        """Problems with explaining the answer by `rule` on entry `st` (empty: consistent)."""
        probs = []
        if rule.illegal:
            return [f"the row makes the request illegal (no answer), but it was answered {kind}"]
        if rule.rsp != kind:
            probs.append(f"answer kind: expected {rule.rsp}, observed {kind}")
        fwd, inv = self._exp_snoops(rule, st, req.port)
        if kind in ("DATA", "GRANT"):
            exp_g = R.GRANT_CODES[rule.grant] if rule.grant else None
            if exp_g is not None and msg.grant != exp_g:
                probs.append(f"grant: expected {rule.grant}, observed "
                             f"{R.GRANT_NAMES.get(msg.grant, msg.grant)}")
            exp_a = self._exp_ack(req, rule, inv)
            if msg.ack_cnt != exp_a:
                probs.append(f"ack count: expected {exp_a}, observed {msg.ack_cnt}")
            seen = [s for s in pool if s.hid == msg.hid]
            fw_seen = [s for s in seen if s.kind in ("FGS", "FGM")]
            if fwd and not any((s.port, s.kind) == fwd for s in fw_seen):
                probs.append(f"forward: expected {fwd[1]} to port {fwd[0]} before the answer, "
                             f"observed {[(s.kind, s.port) for s in fw_seen] or 'none'}")
            for s in fw_seen:
                if fwd != (s.port, s.kind):
                    probs.append(f"forward: expected {fwd}, observed {s.kind} to port {s.port}")
            for s in seen:
                if s.kind == "INV" and s.port not in inv:
                    probs.append(f"Inv: expected to {sorted(inv)}, observed to port {s.port}")
        return probs

    def _check_kind(self, req, rule, kind, msg):
        self.stats["grant_checks"] += 1
        if rule.illegal:
            self._rerr(req, "the row makes the request illegal (no answer)", row=rule.name,
                       exp="no answer", obs=kind)
        elif rule.rsp != kind:
            self._rerr(req, "answer kind", row=rule.name, exp=rule.rsp, obs=kind)

    def _claim_snoops(self, req, ln, msg, kind):
        """Attach the snoops already seen that belong to this transaction."""
        if kind in ("DATA", "GRANT"):
            mine = [s for s in ln.snoops if s.hid == msg.hid]
        elif req.op == "PutV":
            mine = []
            for s in list(ln.snoops):
                if self._wanted_exp(req, s, mine):
                    mine.append(s)
        else:
            mine = []
        for s in mine:
            ln.snoops.remove(s)
            self._attach(req, s)

    def _wanted_exp(self, req, s, already):
        if any(a.port == s.port and a.kind == s.kind for a in already):
            return False
        if s.kind == "INV":
            return s.port in req.exp_inv
        return req.exp_fwd == (s.port, s.kind)

    def _apply(self, req, ln, rule, kind, msg):
        """Serialize req with `rule` on the line's current entry and check its answer."""
        st = ln.dir()
        req.rule, req.dir_before = rule, st
        self.stats[f"row.{rule.name}"] += 1
        if kind is not None:
            req.hid = msg.hid if kind in ("DATA", "GRANT") else None
        if rule.illegal:
            return
        r = req.port
        req.exp_fwd, req.exp_inv = self._exp_snoops(rule, st, r)
        self._claim_snoops(req, ln, msg, kind)
        if kind in ("DATA", "GRANT"):
            req.ack_cnt = msg.ack_cnt
        fwd = next((s for s in req.snoops if req.exp_fwd == (s.port, s.kind)), None)

        # value the row starts from
        base, base_poison, base_dirty = None, False, False
        if rule.data == "mem":
            base, base_poison = ln.mem, ln.mem_poison
        elif rule.data == "owner":
            if fwd is None or fwd.answer not in ("SNP_CLEAN", "SNP_DIRTY"):
                self._rerr(req, "no forwarded data from the owner before the answer",
                           exp=f"SNP_CLEAN or SNP_DIRTY from port {st[1]}",
                           obs=fwd.answer if fwd and fwd.answer else "none")
            else:
                base, base_poison = fwd.data, fwd.poison
                base_dirty = fwd.answer == "SNP_DIRTY"
                if not base_dirty and not base_poison and not ln.mem_poison and base != ln.mem:
                    self._rerr(req, f"forwarded clean data from port {fwd.port} differs from the "
                               "memory image", exp=_hx(ln.mem), obs=_hx(base))
        if kind == "DATA" and rule.rsp == "DATA":
            opd_poison = req.op == "ATOMIC" and req.data is not None and req.dpoison
            base_poison = self._check_data(req, ln, rule, msg, base, base_poison, opd_poison)

        # memory writes and the line's value
        if rule.wr:
            self._write_request_data(req, ln, rule, base, base_poison, base_dirty)
        elif req.op == "ATOMIC" and base is not None:
            if req.data is None:
                self._rerr(req, "ATOMIC without WR_DATA")
            else:
                # doc/units/atomic.rst: the whole line is written back, unchanged and
                # poisoned when the line or the operand was poisoned
                res = atomic_op(base, req.data, req.addr, req.aop, req.asize,
                                line_poison=base_poison, opd_poison=req.dpoison)
                self._mem_write(ln, res.new_line, FULL_BE, res.write_poison,
                                f"{req.desc()} row {rule.name} atomic result")
                self.stats["atomic_results"] += 1
        if rule.wb and fwd is not None and fwd.answer == "SNP_DIRTY":
            self._mem_write(ln, fwd.data, FULL_BE, fwd.poison,
                            f"{req.desc()} row {rule.name} forwarded dirty data")

        new_st = _next_dir(st, rule, r)
        if not _dir_ok(new_st):
            self._rerr(req, "directory entry inconsistent after the row (table hole)",
                       exp="I empty, S without owner, EM one owner, O/F owner a holder",
                       obs=_fmt_dir(new_st))
        ln.state, ln.owner, ln.sharers = new_st
        self._update_latest(req, ln, rule, base)
        if rule.cmp and kind is not None:
            ln.open.append(req)
        elif rule.fwd or rule.inv:
            ln.open.append(req)
        if self.classes[r] == "MESI" and kind in ("DATA", "GRANT") and rule.grant in "ESMF":
            self.cst[(r, req.line)] = rule.grant

    def _update_latest(self, req, ln, rule, base):
        if ln.state == "EM":
            ln.latest = None
            return
        if rule.data == "owner" and base is not None and not rule.wr and req.op != "ATOMIC":
            ln.latest = base
        elif rule.wr or req.op == "ATOMIC":
            ln.latest = ln.mem
        elif ln.latest is None:
            ln.latest = ln.mem       # a clean E owner gave the line up (PutE)
        if ln.state in ("I", "S", "F") and ln.latest != ln.mem and not ln.mem_poison:
            self._rerr(req, f"memory image stale in directory state {ln.state} (table hole)",
                       exp=_hx(ln.latest), obs=_hx(ln.mem))
            ln.latest = ln.mem

    def _write_request_data(self, req, ln, rule, base, base_poison, base_dirty):
        if req.data is None:
            self._rerr(req, "the row writes the request's data, but no WR_DATA arrived")
            return
        what = f"{req.desc()} row {rule.name}"
        if req.op == "PutV":
            # doc/architecture.rst, "Direct transfer of forwarded data": the requester of a
            # PutV gets no DATA, so a SNP_DIRTY answer to its forward is written to memory
            # first (all strobes, the forwarded poison) and the PutV's bytes after it as a
            # second write; with SNP_CLEAN memory already holds the owner's line and only
            # the PutV's bytes are written. Memory ends with the merged line either way.
            # doc/units/iobridge.rst (Connection in ehn_top, full-line lookup): a full-line
            # PutV of an I/O port (all 64 byte enables) skips the merge: the owner's
            # SNP_DIRTY line is dropped like a SNP_CLEAN one, one memory write.
            full_io = req.port >= self.n_ccp and req.be == FULL_BE
            if base_dirty and full_io:
                self.stats["iob_full_line_skips"] += 1
            elif base_dirty:
                self._mem_write(ln, base, FULL_BE, base_poison, f"{what} forwarded dirty data")
            else:
                base = ln.mem
            new, strb, poison = _merge(base, req.data, req.be), req.be, req.dpoison
        else:
            if ln.state == "O" and ln.latest is not None and req.data != ln.latest:
                self._rerr(req, "PutM/PutO data from the O owner differs from its last value",
                           exp=_hx(ln.latest), obs=_hx(req.data))
            new, strb, poison = req.data, FULL_BE, req.dpoison
        self._mem_write(ln, new, strb, poison, what)

    def _mem_write(self, ln, data, strb, poison, what):
        """Expect one memory write of the line (data under strb, AWUSER poison).

        The memory interface merges a write over the newest buffered entry of its line
        (doc/units/memory_interface.rst, "Two writes to one line"): the burst then has the
        older entry's strobes too and is poisoned when the new write is, or when the older
        entry was and the new write leaves bytes uncovered. So a burst with strobes beyond
        strb is checked against the merged poison, one without them against `poison`.
        """
        merged = bool(poison) or (ln.mem_poison and strb != FULL_BE)
        ln.mem, ln.mem_poison = data, merged
        ln.exp_writes.append((data, strb, bool(poison), merged, what))
        self._pair_writes(ln)

    def _retried(self, first, msg, ln):
        """The retry of a write whose first attempt got an error B: the same line bytes,
        strobes and poison, not a new write of the line."""
        self.stats["mem_write_retries"] += 1
        same = (msg.strb == first.strb and bool(msg.poison) == bool(first.poison) and all(
            msg.data[i] == first.data[i] for i in range(min(len(msg.data), len(first.data)))
            if (msg.strb >> i) & 1))
        if not same:
            self._err(f"memory port {msg.port} AWID {msg.axi_id}: the retry of a write "
                      f"answered BRESP {first.resp} differs from it", line=ln.index,
                      exp=_hx(first.data), obs=_hx(msg.data))

    def _pair_writes(self, ln):
        while ln.exp_writes and ln.obs_writes:
            data, strb, poison, merged, what = ln.exp_writes.popleft()
            obs = ln.obs_writes.popleft()
            self.stats["mem_write_checks"] += 1
            where = f"memory port {obs.port} AWID {obs.axi_id} ({what})"
            if len(obs.data) != LINE_BYTES:
                self._err(f"{where}: write burst is not one line", line=ln.index,
                          exp=f"{LINE_BYTES} bytes", obs=f"{len(obs.data)} bytes")
                continue
            if strb & ~obs.strb:
                self._err(f"{where}: write strobes miss bytes the row writes", line=ln.index,
                          exp=f"0x{strb:x} covered", obs=f"0x{obs.strb:x}")
            exp_poison = merged if obs.strb & ~strb else poison
            if bool(obs.poison) != exp_poison:
                self._err(f"{where}: AWUSER poison", line=ln.index, exp=exp_poison,
                          obs=obs.poison)
            if not exp_poison:
                bad = [i for i in range(LINE_BYTES)
                       if (obs.strb >> i) & 1 and obs.data[i] != data[i]]
                if bad:
                    self._err(f"{where}: written data differs at bytes {bad[:8]}",
                              line=ln.index, exp=_hx(data), obs=_hx(obs.data))

    def _check_data(self, req, ln, rule, msg, base, base_poison, opd_poison=False):
        """Check a DATA line; returns the poison of its source (the memory read's error
        included, when the read has been seen)."""
        self.stats["data_checks"] += 1
        exp_poison = base_poison
        if rule.data == "mem":
            rds = self.reads.pop((msg.hid, ln.index), None)
            if rds:
                exp_poison = exp_poison or rds[-1].resp in (D.AXI_RESP_SLVERR, D.AXI_RESP_DECERR)
            else:
                # the read may be published after the line it fed; a poisoned delivery
                # without a poisoned source is decided when the read arrives or at finish
                self.poison_wait[(msg.hid, ln.index)] = (req, msg.poison,
                                                         exp_poison or opd_poison)
                exp_poison = exp_poison or bool(msg.poison)
        else:
            self.reads.pop((msg.hid, ln.index), None)   # speculative read, dropped
        self.stats["poison_checks"] += 1
        src_poison = exp_poison
        exp_poison = exp_poison or opd_poison   # an ATOMIC's old line poisoned by its operand
        if bool(msg.poison) != bool(exp_poison):
            self._rerr(req, "poison of the delivered line", exp=exp_poison, obs=msg.poison)
        if base is not None and not exp_poison and msg.data != base:
            src = "memory image" if rule.data == "mem" else "owner's forwarded data"
            exp, obs = _diff(base, msg.data)
            self._rerr(req, f"data delivered differs from the {src}", exp=exp, obs=obs)
        return src_poison

    def _resolve_poison(self, wait, rd):
        req, observed, base = wait
        exp = base or rd.resp in (D.AXI_RESP_SLVERR, D.AXI_RESP_DECERR)
        if bool(observed) != bool(exp):
            self._rerr(req, "poison of the delivered line (memory read RRESP "
                       f"{rd.resp})", exp=exp, obs=observed)

    # ------------------------------------------------------------------ completion
    def _comp_ack(self, msg):
        req = next((q for q in self.active[msg.port].values()
                    if q.answered and q.hid == msg.hid and q.rule is not None and q.rule.cmp),
                   None)
        if req is None:
            # a lost line's DATA or GRANT whose row the model's entry (which a fault left
            # stale) does not explain: its COMP_ACK closes it, a note (expect_fault_line)
            lost = next((q for q in self.active[msg.port].values()
                         if q.answered and q.answer in ("DATA", "GRANT") and q.hid == msg.hid
                         and q.line in self.fault_lines), None)
            if lost is not None:
                self._close(lost)
                self.stats["comp_acks"] += 1
                self.fault_notes.append(f"port {msg.port} txnid {lost.txnid} line "
                                        f"0x{lost.line << 6:x}: COMP_ACK hid {msg.hid} of an "
                                        f"answer no row of the model's entry explains")
                return
            self._err(f"COMP_ACK hid {msg.hid} matches no DATA or GRANT awaiting it", msg.port)
            return
        self._close(req)
        self.stats["comp_acks"] += 1
        ln = self._line(req.line)
        if req.op != "ATOMIC":
            if req.relayed != req.ack_cnt:
                self._rerr(req, "INV_ACKs relayed before COMP_ACK", exp=req.ack_cnt,
                           obs=req.relayed)
            self._snoops_complete(req)
            if req in ln.open:
                ln.open.remove(req)
        elif req in ln.open and self._snoops_answered(req):
            # an ATOMIC's DATA follows the recall of the line (doc/units/atomic.rst: the
            # line after every holder was invalidated), so its snoops are answered by its
            # COMP_ACK; once they are, a later snoop with the same hid (the entry reused)
            # belongs to another transaction
            ln.open.remove(req)
        self._swmr(ln)
        self._coherence(ln)

    def _snoops_answered(self, req):
        """Every snoop the row sends was seen and answered (no error if not)."""
        want = ({req.exp_fwd} if req.exp_fwd else set()) | {(p, "INV") for p in req.exp_inv}
        for s in req.snoops:
            self._inv_timed_out(s)
        got = {(s.port, s.kind) for s in req.snoops if s.answer}
        return want <= got

    def _snoops_complete(self, req):
        want = set()
        if req.exp_fwd:
            want.add(req.exp_fwd)
        want |= {(p, "INV") for p in req.exp_inv}
        got = {(s.port, s.kind) for s in req.snoops}
        if want - got:
            self._rerr(req, "snoops the row sends were not seen", exp=sorted(want),
                       obs=sorted(got))
            return False
        for s in req.snoops:
            if not s.answer and not self._inv_timed_out(s):
                self._rerr(req, f"{s.kind} to port {s.port} not answered", exp="an answer",
                           obs="none")
                return False
        return True

    # ------------------------------------------------------------------ client views
    def _view(self, p, ln):
        v = self.views.get(p)
        return v.line_state(ln.addr()) if v is not None else None

    def _swmr(self, ln):
        if not self.views:
            return
        self.stats["swmr_checks"] += 1
        skip = self._pending_put_ports(ln)
        held = {}
        for p in self.views:
            if p in skip or (p, ln.index) in self.silent:
                continue
            s = self._view(p, ln)
            if s not in ("I", "V", None):
                held[p] = s
        writers = [p for p, s in held.items() if s in ("E", "M")]
        bad = None
        if writers and len(held) > 1:
            bad = "a client with write permission while another holds the line"
        elif sum(1 for s in held.values() if s == "O") > 1:
            bad = "more than one O"
        elif sum(1 for s in held.values() if s == "F") > 1:
            bad = "more than one F"
        if bad:
            self._err(f"SWMR: {bad}", line=ln.index,
                      exp="one writer and no other holder, or readers only", obs=held)

    def _coherence(self, ln, at_end=False):
        """Directory, the model's client states and the client views agree on the line."""
        self.stats["coherence_checks"] += 1
        skip = self._pending_put_ports(ln)
        skip |= {s.port for q in self.snp_q for s in q if s.line == ln.index}
        st = ln.dir()
        for p in range(self.n_ccp):
            if p in skip:
                continue
            if self.classes[p] == "RC":
                s = self._view(p, ln)
                if s not in (None, "I", "V"):
                    self._err("release-consistency client holds a tracked state", p,
                              line=ln.index, exp="I or V", obs=s)
                continue
            allowed = _allowed(st, p)
            pred = self.cst.get((p, ln.index), "I")
            pred_n = "E" if pred == "M" else pred
            if pred not in allowed and pred_n not in allowed:
                self._err("directory and the model's client state disagree", p, line=ln.index,
                          exp=f"{sorted(allowed)} for directory {_fmt_dir(st)}", obs=pred)
            s = self._view(p, ln)
            if s is None or (p, ln.index) in self.silent:
                continue        # a silent Inv target's client keeps its copy (the fault)
            if s == "V":
                s = "I"
            if s not in allowed:
                self._err("client view disagrees with the directory", p, line=ln.index,
                          exp=f"{sorted(allowed)} for directory {_fmt_dir(st)}", obs=s)
            elif at_end and s in ("S", "F", "O") and ln.latest is not None \
                    and not ln.mem_poison:
                data = self.views[p].line_data(ln.addr())
                self.stats["data_checks"] += 1
                if data is not None and data != ln.latest:
                    self._err(f"client's {s} copy differs from the line's value", p,
                              line=ln.index, exp=_hx(ln.latest), obs=_hx(data))

    # ------------------------------------------------------------------ reset
    def after_reset(self, mem_line=None, proto=None):
        """The model for the traffic after a reset of the home (see Reset above).

        Call it when the resets are asserted, before the simulation moves on: the memory
        agents must have dropped their in-flight bursts (they keep their contents), the
        clients their lines and requests. ``mem_line(line_addr)``, when given, returns the
        memory agent's 64 bytes of a line as they are at the reset.
        """
        new = EhnModel(self.n_ccp, self.proto if proto is None else proto,
                       self.port_classes, self.seed,
                       client_views=list(self.views.values()), allow_err=self.allow_err,
                       trk_depth=self.trk_depth, n_iop=self.n_iop)
        new.dir_err_lines = set(self.dir_err_lines)
        new.dir_fence_lines = set(self.dir_fence_lines)
        new.sf_dbl = self.sf_dbl
        new.errors, new.notes, new.stats = self.errors, self.notes, self.stats
        new.ingress.stats = self.stats
        new.ingress.bound_min = self.ingress.bound_min
        new.fault_notes = self.fault_notes
        new.seq = self.seq
        # lines a request in flight may write: its own data, or a row that writes
        # (forwarded dirty data included), applied or matched on the entry at the reset
        open_lines = {q.line for act in self.active for q in act.values()
                      if self._may_write(q)}
        cut_writes = 0
        unknown = set(self.mem_unknown - set(self.lines))
        image = {k: v for k, v in self.mem_image.items() if k not in self.lines}
        for index, ln in self.lines.items():
            settled = not (index in open_lines or ln.exp_writes or ln.obs_writes)
            cut_writes += len(ln.exp_writes) + len(ln.obs_writes)
            if settled:
                image[index] = (ln.mem, ln.mem_poison)
                if mem_line is not None and not ln.mem_poison:
                    got = bytes(mem_line(index << 6))
                    if got != ln.mem:
                        exp, obs = _diff(ln.mem, got)
                        self._err("memory contents at the reset differ from the model's "
                                  "image of a line with no write in flight", line=index,
                                  exp=exp, obs=obs)
            elif mem_line is not None:
                image[index] = (bytes(mem_line(index << 6)), False)
            else:
                unknown.add(index)
        new.mem_image, new.mem_unknown = image, unknown
        self.stats["resets"] += 1
        reqs = sum(len(act) for act in self.active)
        snoops = sum(len(q) for q in self.snp_q)
        self.notes.append(f"reset: dropped {reqs} requests, {snoops} snoops and {cut_writes} "
                          f"memory writes in flight; {len(unknown)} lines left with unknown "
                          "contents")
        return new

    def _may_write(self, req):
        if req.op in R.DATA_MSGS:
            return True
        if req.op is None or req.expect_drop:
            return False
        rule = req.rule if req.rule is not None else self._rule(req, self._line(req.line).dir())
        return rule.wr or rule.wb

    # ------------------------------------------------------------------ end of test
    def finish(self):
        for ln in list(self.lines.values()):
            self._try_evicts(ln, final=True)
        for port in range(self.n_ports):
            for req in list(self.active[port].values()):
                if req.answered:
                    self._rerr(req, "COMP_ACK never seen", exp="COMP_ACK", obs="none")
                    continue
                ln = self._line(req.line)
                rule = R.RULE_OPCODE if req.op is None else self._rule(req, ln.dir())
                if req.expect_drop or rule.illegal:
                    self.stats["illegal_unanswered"] += 1
                    self._err_hang(req, "illegal request never answered" + (
                               f" (dropped at ingress: {req.drop_why})"
                               if req.expect_drop else ""),
                               row="CLASS/OPCODE" if req.expect_drop else rule.name,
                               exp="RSPH_ERR", obs="none")
                else:
                    self._err_hang(req, "request never answered", row=rule.name,
                                   exp=rule.rsp, obs="none")
            for dat in self.wd_lines[port]:
                self._err("WR_DATA with no request", port, dat.txnid)
            for sn in self.snp_q[port]:
                self._err(f"{sn.kind} hid {sn.hid} never answered", port, line=sn.line)
        for (hid, index), (req, observed, base) in self.poison_wait.items():
            if observed and not base:
                self._rerr(req, "delivered poisoned, but no memory error or poisoned source",
                           exp=False, obs=True)
        for ln in self.lines.values():
            for sn in ln.snoops:
                self._err(f"{sn.kind} to port {sn.port} hid {sn.hid} belongs to no "
                          "transaction on the line", sn.port, line=ln.index)
            for req in ln.open:
                self._snoops_complete(req)
            for data, strb, poison, merged, what in ln.exp_writes:
                self._err(f"memory write never seen ({what})", line=ln.index, exp=_hx(data),
                          obs="none")
            for obs in ln.obs_writes:
                self._err(f"memory write the model does not make (port {obs.port} AWID "
                          f"{obs.axi_id})", line=ln.index, exp="none", obs=_hx(obs.data))
        for index, pending in self.retry_writes.items():
            for first in pending:
                self._err(f"memory port {first.port} AWID {first.axi_id}: a write answered "
                          f"BRESP {first.resp} was never retried", line=index,
                          exp="one retry", obs="none")
            self._swmr(ln)
            self._coherence(ln, at_end=True)
        return self.errors

