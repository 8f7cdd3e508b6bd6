"""The reference model's expectations for messages the home must refuse at its ingress.

Written from doc/coherent_port.rst ("Retry and credit", "Error response", "Write data") and
doc/units/ingress.rst ("Parity and illegal messages", "Recovery"); it never reads the RTL. EhnModel
(dv/model/ehn_model.py) asks this class, per port, what becomes of each client message
before it applies its own rules:

- REQ: ``req_drop(msg, op)`` returns why the home drops the request at ingress and answers
  it RSPH_ERR with the received txnid (after its data when the received opcode carries data),
  or None. Reasons: ``parity`` (the client corrupted the REQ on purpose, ``msg.bad_par``),
  ``opcode`` (9 to 15), ``credit`` (``crd`` = 1 with no credit of the received opcode's class
  outstanding), ``align`` (an ATOMIC whose address is not aligned to its size: addr[1:0] not
  zero for ASIZE_32, addr[2:0] for ASIZE_64). It also keeps the credits: each RSPH_CREDIT
  (``credit_granted``) adds one of its class (the ``grant`` field), each credited REQ uses
  one. A credited REQ with bad parity
  uses a credit when one of the class its received opcode names is outstanding (the page's
  last paragraph of "Retry and credit"); a credited REQ with an illegal opcode names no
  class and uses none.
- client-to-home RSP: ``crsp_drop(msg)`` returns why the home takes and drops it, or None:
  ``parity`` (bad parity over {opcode, hid}), ``opcode`` (3 to 7), ``hid`` (hid >=
  TRK_DEPTH). A dropped crsp changes nothing: a dropped COMP_ACK leaves its entry waiting,
  a dropped Inv-Ack leaves its snoop unanswered.
- client-to-home DAT: ``cdat_take(msg)`` returns (line to apply or None, reason). A line with
  a deliberate parity error (dpar, cpar, or the poison bit flipped, which cpar covers) is
  kept and marked poisoned; cdat opcode 3 and a WR_DATA whose id has bit 6 set are dropped
  (``opcode``, ``id``). A deliberately corrupted line whose two beats carry different ids
  (the corrupt field was beat 0's id, ``msg.beat1_id``) never completes at the home: its
  beat 1 is dropped for the id mismatch and the open line is retired by its bound
  (``split``).

Recovery (doc/units/ingress.rst, "Recovery"; hooks EhnModel calls):

- ``pair_by_order(req)``: a request that failed its parity check has no trusted txnid and
  is paired with the port's oldest line whatever its id.
- ``head_bound(req, cycle)``: an RSPH_ERR at ``cycle`` for a request with data whose line
  never completed is the pairing bound's retirement of the queue head (its txnid, without
  its line), when it comes at least ``bound_min`` cycles after the request.
- ``orphan_bound(port, txnid, lines, cycle)``: an RSPH_ERR whose txnid names no outstanding
  request but a completed line waiting with no request is the bound's retirement of that
  line (ERR with its id; a line whose beat 0 had bad control parity is never answered), when
  it comes at least ``bound_min`` cycles after the line. Returns the line retired, or None.
- ``bound_min``: the shortest pairing bound, 2P cycles for P = HN_TMO_ING.PERIOD; a test
  that relies on the bound sets it (None, the default, accepts no retirement by the bound,
  so that an early or unexpected RSPH_ERR is reported as before).
- ``credits_cleared(port)``: the test has read the port's HN_CRD_STATUS bit at 0 (reclaimed
  by the window, or cleared): the port holds no credit.

Nothing here is an error of the home by itself: a dropped message that the home applied
anyway shows up in the model's other checks (an answer or a memory write it does not
expect, a line closed twice). The counts go to the model's stats as ``ingress.<link>.<why>``.
"""

import dataclasses

from dv.env.ehn_defs import D

GET_CLASS = frozenset(("GetS", "GetM", "GetV", "ATOMIC"))
PUT_CLASS = frozenset(("PutS", "PutE", "PutM", "PutO", "PutV"))
LEGAL_CRSP = frozenset((D.RSPC_INV_ACK, D.RSPC_SNP_ACK, D.RSPC_COMP_ACK))
LEGAL_CDAT = frozenset((D.DATC_WR_DATA, D.DATC_SNP_CLEAN, D.DATC_SNP_DIRTY))
ID_TXN_MASK = (1 << D.CCP_TXN_W) - 1
# address bits an ATOMIC of each size must have zero (doc/units/ingress.rst, Recovery, Atomics)
ALIGN_MASK = {D.ASIZE_32: 0x3, D.ASIZE_64: 0x7}


def credit_class(op):
    """CRD_GET or CRD_PUT of a request name; None for an illegal opcode (op None)."""
    if op in GET_CLASS:
        return D.CRD_GET
    if op in PUT_CLASS:
        return D.CRD_PUT
    return None


class IngressRules:
    def __init__(self, n_ccp, trk_depth, stats):
        self.trk_depth = trk_depth
        self.stats = stats
        self.bound_min = None
        self.credits = [{D.CRD_GET: 0, D.CRD_PUT: 0} for _ in range(n_ccp)]

    def _count(self, link, why):
        self.stats[f"ingress.{link}.{why}"] += 1
        return why

    # -- credits -------------------------------------------------------------------------
    def credit_granted(self, msg):
        """An RSPH_CREDIT seen on the port's hrsp link; False for an unknown class."""
        cls = msg.grant
        if cls not in self.credits[msg.port]:
            return False
        self.credits[msg.port][cls] += 1
        return True

    def credits_left(self, port):
        return dict(self.credits[port])

    def credits_cleared(self, port):
        self.credits[port] = {D.CRD_GET: 0, D.CRD_PUT: 0}

    # -- REQ -----------------------------------------------------------------------------
    def req_drop(self, msg, op):
        cls = credit_class(op)
        left = self.credits[msg.port]
        have = cls is not None and left[cls] > 0
        if msg.crd and have:
            left[cls] -= 1           # used, also by a credited REQ that is then dropped
        if msg.bad_par:
            return self._count("req", "parity")
        if op is None:
            return self._count("req", "opcode")
        if msg.crd and not have:
            return self._count("req", "credit")
        if op == "ATOMIC" and msg.addr & ALIGN_MASK[msg.asize]:
            return self._count("req", "align")
        return None

    # -- recovery ---------------------------------------------------------------------
    def pair_by_order(self, req):
        return req.drop_why == "parity"

    def _after_bound(self, since, cycle):
        return self.bound_min is not None and cycle - since >= self.bound_min

    def head_bound(self, req, cycle):
        if not self._after_bound(req.cycle, cycle):
            return False
        self._count("req", "head_bound")
        return True

    def orphan_bound(self, port, txnid, lines, cycle):
        for dat in lines:
            if dat.txnid == txnid and not dat.bad_par and self._after_bound(dat.cycle, cycle):
                lines.remove(dat)
                self._count("cdat", "orphan_bound")
                return dat
        return None

    # -- client-to-home RSP -----------------------------------------------------------
    def crsp_drop(self, msg):
        if msg.bad_par:
            return self._count("crsp", "parity")
        if msg.opcode not in LEGAL_CRSP:
            return self._count("crsp", "opcode")
        if self.trk_depth is not None and msg.hid >= self.trk_depth:
            return self._count("crsp", "hid")
        return None

    # -- client-to-home DAT -----------------------------------------------------------
    def cdat_take(self, msg):
        if msg.bad_par:
            if msg.beat1_id is not None and msg.beat1_id != msg.raw_id:
                return None, self._count("cdat", "split")
            self._count("cdat", "parity")
            return dataclasses.replace(msg, poison=True), "parity"
        if msg.opcode not in LEGAL_CDAT:
            return None, self._count("cdat", "opcode")
        if msg.opcode == D.DATC_WR_DATA and msg.raw_id is not None \
                and msg.raw_id & ~ID_TXN_MASK:
            return None, self._count("cdat", "id")
        return msg, None
