"""Client side of Retry and credit (doc/coherent_port.rst, "Retry and credit").

One per client cache. The home answers RETRY (txnid, credit class in the grant field) for a
request it has no tracker entry for; the request stays outstanding at the client (its txnid
and line stay in use). Later the home sends CREDIT (txnid 0, class in the grant field); the
client then resends its oldest retried request of that class, unchanged and with crd = 1,
followed by its data when it has data. A request with data stops counting against the
CCP_WD_SLOTS limit (ordering rule 5) at its RETRY and counts again from its resend, so a
resend with data waits until a slot is free. Resends leave in the order their credits came.

Checks (test errors, naming the port): RETRY for a txnid with no outstanding request, for a
request already answered, already retried and not yet resent, or already resent with a
credit (a credited request is always admitted); RETRY whose class is not the request's;
CREDIT with a txnid or hid other than 0, of an unknown class, or with no retried request of
its class waiting.

Counters: ``retries``, ``credits``, ``resends``, ``max_waiting`` (most retried requests
waiting for a credit at once).

Tests: hold(True) keeps credited resends from being sent (the client holds its credits
unused) until hold(False). After client_reset() (the client reset while the home did not)
the client has forgotten its retried requests, so a CREDIT with none of its class waiting is
taken without an error and counted in ``stale_credits``.
"""

from collections import deque

import cocotb

from dv.env.ehn_defs import D

# Credit classes (doc/coherent_port.rst, RSP home to client: the grant field of RETRY and
# CREDIT), from ehn_defs.vh; the page's values where the include does not have them yet.
CRD_GET = D.names("CRD_").get("CRD_GET", 0)
CRD_PUT = D.names("CRD_").get("CRD_PUT", 1)
GET_CLASS = (D.REQ_GETS, D.REQ_GETM, D.REQ_GETV, D.REQ_ATOMIC)
PUT_CLASS = (D.REQ_PUTS, D.REQ_PUTE, D.REQ_PUTM, D.REQ_PUTO, D.REQ_PUTV)
WITH_DATA = (D.REQ_PUTM, D.REQ_PUTO, D.REQ_PUTV, D.REQ_ATOMIC)


def credit_class(opcode):
    if opcode in GET_CLASS:
        return CRD_GET
    if opcode in PUT_CLASS:
        return CRD_PUT
    return None


class CcpRetry:
    def __init__(self, cache, driver):
        self.cache = cache
        self.drv = driver
        self.retries = 0
        self.credits = 0
        self.resends = 0
        self.max_waiting = 0
        self.stale_credits = 0
        self.reset()

    def reset(self):
        self.waiting = {CRD_GET: deque(), CRD_PUT: deque()}   # retried, no credit yet
        self.resend_q = deque()                               # credited, not yet sent
        self.resender = None
        self.held = False
        self.stale_ok = False

    def client_reset(self):
        """Forget every retried request and unused credit; later CREDITs may be stale."""
        self.reset()
        self.stale_ok = True

    def hold(self, on):
        """Hold credited resends unsent (on) or send them in credit order (off)."""
        self.held = on
        if not on:
            self._pump()

    def held_credits(self):
        """Credits received and not yet used by a resend."""
        return sum(1 for t in self.resend_q if not self._closed(t))

    def _err(self, text):
        self.cache._err(text)

    def _closed(self, txn):
        """Answered, or closed by the cache (an error response) since it was retried."""
        return txn.answered or self.cache.txns.get(txn.txnid) is not txn

    def waiting_count(self):
        return sum(len(q) for q in self.waiting.values())

    def on_rsp(self, msg):
        if msg.opcode == D.RSPH_RETRY:
            self._on_retry(msg)
        else:
            self._on_credit(msg)

    def _on_retry(self, msg):
        cache = self.cache
        txn = cache.txns.get(msg.txnid)
        if txn is None:
            self._err(f"RETRY at cycle {msg.cycle} for txnid {msg.txnid}, which has no "
                      f"outstanding request")
            return
        if txn.answered or getattr(txn, "retried", False):
            self._err(f"RETRY at cycle {msg.cycle} for txnid {msg.txnid} line {txn.line:#x}, "
                      f"{'already answered' if txn.answered else 'already retried'}")
            return
        if getattr(txn, "credited", False):
            self._err(f"RETRY at cycle {msg.cycle} for txnid {msg.txnid} line {txn.line:#x}, "
                      f"sent with a credit (a credited request is always admitted)")
            return
        cls = credit_class(txn.opcode)
        if msg.grant != cls:
            self._err(f"RETRY at cycle {msg.cycle} for txnid {msg.txnid} (opcode "
                      f"{txn.opcode}) carries class {msg.grant}, expected {cls}")
        txn.retried = True
        if txn.with_data:
            # the retried request's data is discarded by the home; it leaves its slot
            cache.wd_out -= 1
            txn.with_data = False
            cache.changed.set()
        self.waiting[cls].append(txn)
        self.retries += 1
        self.max_waiting = max(self.max_waiting, self.waiting_count())

    def _on_credit(self, msg):
        self.credits += 1
        if msg.txnid or msg.hid or msg.ack_cnt:
            self._err(f"CREDIT at cycle {msg.cycle} with txnid {msg.txnid}, hid {msg.hid}, "
                      f"ack count {msg.ack_cnt} (all must be 0)")
        q = self.waiting.get(msg.grant)
        if q is None:
            self._err(f"CREDIT at cycle {msg.cycle} of unknown class {msg.grant}")
            return
        while q and self._closed(q[0]):
            q.popleft()              # closed meanwhile (an error response): not resent
        if not q:
            if self.stale_ok:
                self.stale_credits += 1
                return
            self._err(f"CREDIT of class {msg.grant} at cycle {msg.cycle} with no retried "
                      f"request of that class waiting")
            return
        txn = q.popleft()
        txn.retried = False
        txn.credited = True
        self.resend_q.append(txn)
        self._pump()

    def _pump(self):
        """Send the credited resends in credit order; wait for a data slot where needed."""
        cache = self.cache
        while self.resend_q and not self.held:
            txn = self.resend_q[0]
            if self._closed(txn):
                self.resend_q.popleft()
                continue
            data = txn.opcode in WITH_DATA
            if data and cache.wd_out >= D.CCP_WD_SLOTS:
                if self.resender is None or self.resender.done():
                    self.resender = cocotb.start_soon(self._wait_slot())
                return
            self.resend_q.popleft()
            self.drv.resend_req(txn.txnid, with_data=data)
            if data:
                cache.wd_out += 1
                txn.with_data = True
            self.resends += 1

    async def _wait_slot(self):
        cache = self.cache
        while cache.wd_out >= D.CCP_WD_SLOTS:
            cache.changed.clear()
            await cache.changed.wait()
        # This task ends after the pump: a resend that again finds no free slot must start
        # a new waiter, so the pump may not take this task for a live one.
        self.resender = None
        self._pump()
