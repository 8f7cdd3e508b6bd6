"""Pin driver of one coherent port (client side of doc/coherent_port.rst).

It drives valid and payload of REQ, client-to-home RSP (crsp) and client-to-home DAT (cdat),
and ready of SNP, home-to-client RSP (hrsp) and home-to-client DAT (hdat). It does no waiting
of its own: the environment's CcpLinkEngine calls step() once per clock while the driver has
work, right after the rising edge, with the transfer flags sampled at that edge. Values
written then are seen by the design at the next edge, so valid and payload stay unchanged
until the transfer, as the handshake rules require.

Stimulus options (per driver): valid gaps on REQ, crsp and cdat (a random number of idle
cycles after a transfer) and random ready on SNP, hrsp and hdat (runs of ready low are
bounded, as ordering rule 3 allows the client only a bounded stall).
cdat carries whole lines (two contiguous beats); snoop answers go before queued WR_DATA
lines (ordering rule 2: answers never wait for requests) but never split a line.

Retry and credit: resend_req() sends a retried request again with crd = 1 and its data
(ccp_retry.py decides when); the REQ fields and WR_DATA line last sent for each txnid are
kept for it. A wrapper without the req_crd signal is accepted (crd reads as 0), but then a
resend raises.

Deliberate errors (ingress-error tests): send_raw_req / send_raw_crsp / send_raw_line queue
transfers the client cache does not know of, and corrupt() flips a field of the cache's next
crsp or cdat transfer of an opcode; a flipped field keeps the parity of the original, so the
home sees a parity error. sent_bad(link) tells the monitor that the transfer on a link was
corrupted on purpose.

Link errors and client reset (ingress recovery tests): corrupt_resend(field) flips a field
of the next credited resend (a corrupt credit bit, for example); client_reset() drops what the
client had not started sending, as a client that resets while the home does not loses it.

Directed timing (race tests): hold_ready(link, True) keeps ready low on snp, hrsp or hdat
until hold_ready(link, False); hold_wr_data(True) keeps WR_DATA lines not yet started
from starting (snoop answers still go). A test releases a hold after a bounded number of
cycles: the client may stall the home's links only for a bounded time (ordering rule 3).
hold_comp_ack(True) keeps COMP_ACKs not yet started from starting (INV_ACK and SNP_ACK still
go, in their order) until hold_comp_ack(False).
"""

import random
from collections import deque

from pyuvm import uvm_component

from dv.agents.ccp import ccp_codec as codec
from dv.env.ehn_defs import D


class CcpDriver(uvm_component):
    def __init__(self, name, parent, port=0):
        super().__init__(name, parent)
        self.port = port
        self.engine = None          # CcpLinkEngine, set by the environment
        self.rng = random.Random()
        self.sig = {}
        self.gap_max = 0            # valid gaps: 0..gap_max idle cycles, with gap_prob
        self.gap_prob = 0.0
        self.ready_prob = 1.0       # probability that a ready run is high
        self.ready_run_max = 1      # length of a ready run, 1..ready_run_max cycles
        self.on_sent = {}           # link -> callback(token) after a transfer
        self._reset_state()

    # -- configuration --------------------------------------------------------
    def bind(self, scope, engine, seed):
        """Attach to g_ccp[port] of the wrapper and to the engine."""
        self.engine = engine
        self.rng = random.Random(seed)
        for link, names in codec.FIELDS.items():
            for nm in names:
                self.sig[nm] = getattr(scope, nm, None) if nm in codec.OPTIONAL else \
                    getattr(scope, nm)
            self.sig[f"{link}_valid"] = getattr(scope, f"{link}_valid")
            self.sig[f"{link}_ready"] = getattr(scope, f"{link}_ready")

    def set_backpressure(self, gap_prob=0.0, gap_max=0, ready_prob=1.0, ready_run_max=1):
        self.gap_prob = gap_prob
        self.gap_max = gap_max
        self.ready_prob = ready_prob
        self.ready_run_max = max(1, ready_run_max)

    def _reset_state(self):
        self.ready_hold = set()     # links whose ready a test holds low
        self.wr_hold = False        # WR_DATA lines held back by a test
        self.comp_hold = False      # COMP_ACKs held back by a test
        self.queue = {"req": deque(), "crsp": deque()}
        self.cdat_snp = deque()     # lines answering snoops (two beats each)
        self.cdat_wr = deque()      # WR_DATA lines, in request order
        self.cur = {"req": None, "crsp": None, "cdat": None}
        self.cdat_line = None       # beats of the line being sent
        self.bad_items = set()      # id() of payloads corrupted on purpose (tests)
        self.corrupt_next = {}      # (link, opcode) -> (beat, field) to flip once
        self.resend_flip = None     # field to flip in the next credited resend (tests)
        self.req_info = {}          # txnid -> (opcode, addr, aop, asize) of its last REQ
        self.wr_info = {}           # txnid -> (data, be, poison) of its last WR_DATA line
        self.hold_until = {"req": 0, "crsp": 0, "cdat": 0}
        self.valid = {"req": 0, "crsp": 0, "cdat": 0}
        self.ready = {"snp": 0, "hrsp": 0, "hdat": 0}

    # -- pins at reset ----------------------------------------------------------
    def drive_idle(self):
        """Valid low and payload zero on every link the client drives; ready low."""
        self._reset_state()
        for link in codec.LINKS_OUT:
            self.sig[f"{link}_valid"].value = 0
            for nm in codec.FIELDS[link]:
                if self.sig[nm] is not None:
                    self.sig[nm].value = 0
        for link in codec.LINKS_IN:
            self.sig[f"{link}_ready"].value = 0

    def start_ready(self):
        """After reset: ready high, or random runs when backpressure is set."""
        for link in codec.LINKS_IN:
            self._ready_run(link)

    def _ready_value(self, link):
        if link in self.ready_hold:
            return 0
        if self.ready_prob >= 1.0:
            return 1
        return 1 if self.rng.random() < self.ready_prob else 0

    def hold_ready(self, link, on):
        """Hold ready of snp, hrsp or hdat low (on) or let it follow its setting again."""
        if link not in codec.LINKS_IN:
            raise ValueError(f"{link} is not a link whose ready the client drives")
        if on:
            self.ready_hold.add(link)
        else:
            self.ready_hold.discard(link)
        val = self._ready_value(link)
        if val != self.ready[link]:
            self.sig[f"{link}_ready"].value = val
            self.ready[link] = val

    def hold_wr_data(self, on):
        """Keep WR_DATA lines not yet started from starting (on), or let them go."""
        self.wr_hold = on
        if not on and self.engine is not None and self.cdat_wr:
            self.engine.activate(self)

    def hold_comp_ack(self, on):
        """Keep COMP_ACKs not yet started from starting (on), or let them go; the other
        crsp answers pass the held ones."""
        self.comp_hold = on
        if not on and self.engine is not None and self.queue["crsp"]:
            self.engine.activate(self)

    def _ready_run(self, link):
        if self.engine is None:
            return
        val = self._ready_value(link)
        if val != self.ready[link]:
            self.sig[f"{link}_ready"].value = val
            self.ready[link] = val
        if self.ready_prob < 1.0:
            run = self.rng.randint(1, self.ready_run_max)
            self.engine.at(self.engine.cycle + run, self._ready_run, link)

    # -- queueing (called by the client cache) --------------------------------
    # Each queued item is (fields, token); on_sent[link](token) runs after its transfer
    # (for a line: after its last beat).
    def send_req(self, opcode, txnid, addr, aop=0, asize=0, token=None, crd=0, flip=None):
        self.req_info[txnid] = (opcode, addr, aop, asize)
        fields = codec.enc_req(opcode, txnid, addr, aop, asize, crd)
        if flip is not None:
            fields = self._flip(fields, flip)
        self.queue["req"].append((fields, token))
        self.engine.activate(self)

    def resend_req(self, txnid, with_data=False):
        """Resend a retried request unchanged with crd = 1 (doc/coherent_port.rst, Retry and
        credit), then its WR_DATA line again when it has data."""
        if self.sig["req_crd"] is None:
            raise RuntimeError(f"port {self.port}: a credited resend needs the REQ crd "
                               f"signal, which the wrapper does not have")
        opcode, addr, aop, asize = self.req_info[txnid]
        flip, self.resend_flip = self.resend_flip, None
        self.send_req(opcode, txnid, addr, aop, asize, crd=1, flip=flip)
        if with_data:
            data, be, poison = self.wr_info[txnid]
            self.send_line(D.DATC_WR_DATA, txnid, data, be=be, poison=poison)

    def send_crsp(self, opcode, hid, token=None):
        fields = codec.enc_crsp(opcode, hid)
        bad = self.corrupt_next.pop(("crsp", opcode), None)
        if bad is not None:
            fields = self._flip(fields, bad[1])
        self.queue["crsp"].append((fields, token))
        self.engine.activate(self)

    def send_line(self, opcode, ident, data, be=codec.LINE_BE_ALL, poison=False, token=None):
        if opcode == D.DATC_WR_DATA:
            self.wr_info[ident] = (bytes(data), be, poison)
        self._queue_line(opcode, ident, data, be, poison, token,
                         self.corrupt_next.pop(("cdat", opcode), None))

    def _queue_line(self, opcode, ident, data, be, poison, token, flip):
        beats = codec.line_to_beats(data)
        bes = codec.line_be_to_beats(be)
        last = D.EHN_BEATS - 1
        line = deque()
        for b in range(D.EHN_BEATS):
            fields = codec.enc_cdat(opcode, ident, b, beats[b], bes[b], poison)
            if flip is not None and flip[0] == b:
                fields = self._flip(fields, flip[1])
            line.append((fields, token if b == last else None))
        if opcode == D.DATC_WR_DATA:
            self.cdat_wr.append(line)
        else:
            self.cdat_snp.append(line)
        self.engine.activate(self)

    # -- deliberate errors (test-only, never a design switch) ---------------------------
    # A field named for corruption has its bit 0 flipped after the parity was computed, so
    # the transfer carries a parity error (or, for a parity field, just a wrong parity bit).
    # The payload is remembered as deliberate: the monitor then reports no error for it and
    # marks its message bad_par.
    def _flip(self, fields, name):
        fields = dict(fields)
        fields[name] ^= 1
        self.bad_items.add(id(fields))
        return fields

    def sent_bad(self, link):
        """The payload now on ``link`` was corrupted on purpose."""
        cur = self.cur.get(link)
        return cur is not None and id(cur[0]) in self.bad_items

    def send_raw_req(self, opcode, txnid, addr, aop=0, asize=0, crd=0, flip=None):
        """A REQ the client cache does not know of, optionally with one field flipped."""
        fields = codec.enc_req(opcode, txnid, addr, aop, asize, crd)
        if flip is not None:
            fields = self._flip(fields, flip)
        self.queue["req"].append((fields, None))
        self.engine.activate(self)

    def send_raw_crsp(self, opcode, hid, flip=None):
        fields = codec.enc_crsp(opcode, hid)
        if flip is not None:
            fields = self._flip(fields, flip)
        self.queue["crsp"].append((fields, None))
        self.engine.activate(self)

    def send_raw_line(self, opcode, ident, data, be=codec.LINE_BE_ALL, flip=None):
        """Two cdat beats the cache does not know of; flip = (beat, field) or None."""
        self._queue_line(opcode, ident, data, be, False, None, flip)

    def corrupt_resend(self, field):
        """Flip ``field`` (bit 0, e.g. req_crd) of the next credited resend (resend_req)."""
        self.resend_flip = field

    def client_reset(self):
        """The client resets while the home does not: every REQ, crsp and cdat line it has not
        started sending is lost. A transfer already offered completes (valid and payload stay
        until the handshake, a line's second beat follows its first), so the handshake rules
        hold across the client's reset. Returns the links still offering a transfer."""
        self.queue = {"req": deque(), "crsp": deque()}
        self.cdat_snp.clear()
        self.cdat_wr.clear()
        self.corrupt_next.clear()
        self.resend_flip = None
        self.req_info.clear()
        self.wr_info.clear()
        return [link for link, cur in self.cur.items() if cur is not None]

    def corrupt(self, link, opcode, field, beat=0):
        """Flip ``field`` (bit 0) of the next transfer the cache queues on ``link`` (crsp or
        cdat) with ``opcode``; on cdat in beat ``beat``."""
        self.corrupt_next[(link, opcode)] = (beat, field)

    # -- per-cycle work -----------------------------------------------------------
    def busy(self):
        return (any(self.cur.values()) or self.queue["req"] or self.queue["crsp"]
                or self.cdat_snp or self.cdat_wr or self.cdat_line)

    def _gap(self, cycle):
        if self.gap_max and self.rng.random() < self.gap_prob:
            return cycle + 1 + self.rng.randint(0, self.gap_max)
        return cycle

    def _next_item(self, link):
        if link == "crsp" and self.comp_hold:
            q = self.queue[link]
            for k, item in enumerate(q):
                if item[0]["crsp_opcode"] != D.RSPC_COMP_ACK:
                    del q[k]
                    return item
            return None
        if link != "cdat":
            q = self.queue[link]
            return q.popleft() if q else None
        if not self.cdat_line:
            if self.cdat_snp:
                self.cdat_line = self.cdat_snp.popleft()
            elif self.cdat_wr and not self.wr_hold:
                self.cdat_line = self.cdat_wr.popleft()
            else:
                return None
        return self.cdat_line.popleft()

    def step(self, cycle, fire):
        """fire: this port's transfer flags sampled at this edge (codec.FIRE_BIT)."""
        for link in codec.LINKS_OUT:
            cur = self.cur[link]
            if cur is not None and (fire >> codec.FIRE_BIT[link]) & 1:
                self.cur[link] = None
                self.bad_items.discard(id(cur[0]))   # the monitor has seen it
                cb = self.on_sent.get(link)
                if cb is not None and cur[1] is not None:
                    cb(cur[1])
                # no gap inside a line: the second beat follows the first
                if link == "cdat" and self.cdat_line:
                    self.hold_until[link] = cycle
                else:
                    self.hold_until[link] = self._gap(cycle)
            if self.cur[link] is None:
                item = self._next_item(link) if cycle >= self.hold_until[link] else None
                if item is not None:
                    for nm, val in item[0].items():
                        if self.sig[nm] is not None:
                            self.sig[nm].value = val
                    if not self.valid[link]:
                        self.sig[f"{link}_valid"].value = 1
                        self.valid[link] = 1
                    self.cur[link] = item
                elif self.valid[link]:
                    self.sig[f"{link}_valid"].value = 0
                    self.valid[link] = 0
        return self.busy() or any(self.valid.values())
