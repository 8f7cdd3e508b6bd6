"""Reference model of the tracker's externally visible behaviour, cycle by cycle.

Written from doc/units/tracker.rst (ports, T1/T2, entry flags, wait chains) and
doc/architecture.rst (interfaces, pipeline, ordering and serialization), never from the RTL.
The environment calls cycle() once per clock cycle with the inputs it drove and the outputs it
sampled before the rising edge that ends the cycle; the first deviation raises TrkError with
the cycle and what the specification asks for.

What the model holds for each entry (the page's flags, named after them):
- allocation (T1, cycle t1): in_valid & in_ready; the entry is the registered free choice,
  the lowest free request entry (below TRK_DEPTH - max(2, TRK_DEPTH/32): the top entries are
  victim entries), held while the new request's lookup waits for lk_ready;
- T2 (t1 + 1): hazard = a same-line entry allocated earlier that is still valid and not
  freeing in this cycle; with a hazard lk_kill_o is high and the entry is linked behind the
  youngest such entry (its line's tail); without one the entry is its line's head and a
  speculative request (GetS, GetM, GetV, ATOMIC) owes one memory read;
- action (one per lookup, from the engine): act_done, reads (act_mem_rd), write (act_mem_wr),
  COMP_ACK wait (act_expect_comp), response (GRANT, PUT_ACK, COMP; PUT_ACK and COMP after a
  write wait for mw_done), write-data release (act_wd_drop, wd_rel pulse in the next cycle);
  act_sf_full with act_wait_i = WAIT_NOW (the only wait the bench gives) records nothing and the
  entry looks up again at once, or, while its speculative read is still queued or outstanding,
  only after that read's rd_done (doc/units/tracker.rst, Victim entries and waits). The
  full-set action dropped the
  speculative data, so that re-lookup carries lk_spec_rd_o = 0 and its action asks for the
  read: the read count of an entry is one for spec_live (a memory-reading request that was its
  line's head in T2) plus one per act_mem_rd, and the engine gives act_mem_rd only to a lookup
  without lk_spec_rd_o;
- free: complete = action done, no read due or outstanding, no write due or outstanding, no
  COMP_ACK awaited, no response pending or selected. A condition cleared by an input event
  in cycle a frees the entry in a+1; a response loaded into rsp_* (first seen on rsp_valid_o
  in cycle r) frees it in r. The entry is valid up to and including its free cycle and is
  allocatable once its free event is reported (free in f: from f+2 at the earliest, one
  report per cycle, lowest entry first; doc/units/tracker.rst, Free event). A freed head wakes its successor, which may then (and only
  then) offer its re-lookup, with lk_spec_rd_o = 0, before any new request. A memory read on
  mr_* for an entry that owes none (a third read after a full-set re-lookup, for example)
  is an error, and no entry frees before every read it owes is issued and has returned.
"""

from dv.env.ehn_defs import D

SPEC_OPS = (D.REQ_GETS, D.REQ_GETM, D.REQ_GETV, D.REQ_ATOMIC)
RSP_OPC = {D.RSPK_GRANT: D.RSPH_GRANT, D.RSPK_PUT_ACK: D.RSPH_PUT_ACK,
           D.RSPK_COMP: D.RSPH_COMP, D.RSPK_ERR: D.RSPH_ERR}

# entry states
PARKED = "parked"      # behind its line's predecessor, which is still valid
WAIT_LK = "wait_lk"    # woken (predecessor freed) or act_sf_full: a re-lookup is due
LOOKUP = "lookup"      # lookup taken, action awaited
ACTIVE = "active"      # action received


class TrkError(AssertionError):
    pass


class Req:
    __slots__ = ("seq", "src", "cls", "opc", "txnid", "addr", "aop", "asize", "wslot", "line")

    def __init__(self, seq, src, cls, opc, txnid, addr, aop=0, asize=0, wslot=0):
        self.seq, self.src, self.cls, self.opc, self.txnid = seq, src, cls, opc, txnid
        self.addr, self.aop, self.asize, self.wslot = addr, aop, asize, wslot
        self.line = addr >> D.EHN_LINE_OFF_W

    def __repr__(self):
        return (f"req#{self.seq}(src={self.src} opc={self.opc} txn={self.txnid} "
                f"line={self.line:#x} slot={self.wslot})")


class Entry:
    def __init__(self, req, idx, t1):
        self.req = req
        self.idx = idx
        self.t1 = t1
        self.line = req.line
        self.spec = req.opc in SPEC_OPS
        self.state = LOOKUP
        self.pred = None
        self.succ = None
        self.woken_at = None      # free cycle of the predecessor
        self.retry = False        # the pending re-lookup follows act_sf_full
        self.spec_live = False    # its speculative read was issued or queued in T2
        self.n_full = 0           # act_sf_full actions received
        self.reads_owed = 0       # spec_live plus the actions' act_mem_rd
        self.lk_cycle = t1        # cycle of the latest lookup taken
        self.lk_spec = self.spec
        self.act_done = False
        self.act = None
        self.rd_need = 0
        self.rd_out = 0
        self.wr_need = False
        self.wr_out = False
        self.comp_wait = False
        self.rsp = None           # expected (opcode, grant, ack) while pending
        self.rsp_after_wr = False
        self.free = None
        # log, cycle numbers of what happened (directed tests read them)
        self.kill = None
        self.head_at = None
        self.lookups = [(t1, self.spec)]
        self.acts = []
        self.act_list = []        # every action received, in order
        self.full_rd = []         # per act_sf_full: "need", "out" or "done" (spec read), or None
        self.mr = []
        self.rd_done = []
        self.mw = None
        self.mw_done = None
        self.comp = None
        self.rsp_load = None
        self.rsp_hs = []
        self.wd_rel = None
        self.answers = 0
        self.data_src = None

    def flags(self):
        return (f"entry {self.idx} {self.req} t1={self.t1} state={self.state} "
                f"act_done={self.act_done} rd_need={self.rd_need} rd_out={self.rd_out} "
                f"wr_need={self.wr_need} wr_out={self.wr_out} comp_wait={self.comp_wait} "
                f"rsp={self.rsp} pred={self.pred.idx if self.pred else None} "
                f"woken_at={self.woken_at} spec_live={self.spec_live} "
                f"full_actions={self.n_full} reads_owed={self.reads_owed} "
                f"free={self.free} lookups(cycle, spec)="
                f"{self.lookups} actions={self.acts} {self.act} reads={self.mr} "
                f"read_done={self.rd_done}")


class Sample:
    """Outputs sampled in one cycle (payload fields only read when their valid is high)."""
    __slots__ = ("in_ready", "lk_valid", "lk", "lk_kill", "mr_valid", "mr", "mw_valid", "mw",
                 "wd_rel_valid", "wd_rel", "rsp_valid", "rsp", "idle")


class Drive:
    """Inputs driven in one cycle."""
    __slots__ = ("req", "lk_ready", "act", "rd_done", "mw_done", "comp", "mr_ready",
                 "mw_ready", "rsp_ready")


class TrkModel:
    def __init__(self, depth, n_ccp, n_mem, env=None):
        self.depth = depth
        # victim entries (doc/units/tracker.rst, Configuration): the top TRK_VIC_RES =
        # max(2, TRK_DEPTH/32) entries take only EVICT requests, never a request of the inputs
        self.req_entries = depth - max(2, depth // 32)
        self.n_ccp = n_ccp
        self.n_mem = n_mem
        self.env = env
        self.t = 0
        self.all_entries = []
        # coverage counters: cycles with a request held because every entry is valid, cycles
        # where a new lookup waited for lk_ready, longest wait chain, cycles with a kill
        self.cov = {"full_stall": 0, "max_chain": 0, "kills": 0,
                    "new_lookup_stalled": 0, "full_relk_spec1": 0, "full_relk_spec0": 0,
                    "full_rd_need": 0, "full_rd_out": 0, "full_rd_done": 0}
        self.reset(0)

    # ------------------------------------------------------------------ state
    def reset(self, t):
        self.finished = []      # entries freed since the last reset
        self.live = [None] * self.depth
        self.by_line = {}
        self.n_live = 0
        self.choice = 0
        self.free_rep = set()   # freed request entries whose free event is not yet reported
        self.new_wait = False
        self.alloc_prev = None
        self.alloc_now = None
        self.prev = {"lk": None, "mr": None, "mw": None, "rsp": None}
        self.rsp_cur = None
        self.rsp_stalled = False
        self.wd_exp = None
        self.wd_exp_next = None
        self.freeing = []
        self.warm_until = t + 2

    def fail(self, msg):
        raise TrkError(f"cycle {self.t}: {msg}")

    def live_entries(self):
        return [e for e in self.live if e is not None]

    # ------------------------------------------------------------------ per cycle
    def cycle(self, t, i, o):
        self.t = t
        self._stable(o)
        self._rsp_load(t, o)
        self._events(t, i)
        self._wd_rel(t, o)
        self._t2(t, o)
        self._lookup(t, i, o)
        self._mr(t, i, o)
        self._mw(t, i, o)
        self._rsp_hs(t, i, o)
        self._idle(t, o)
        self._end_of_cycle(t, i, o)

    def _stable(self, o):
        """valid held and payload stable while stalled (doc/architecture.rst, valid/ready)."""
        for name, valid, pay in (("lk", o.lk_valid, o.lk), ("mr", o.mr_valid, o.mr),
                                 ("mw", o.mw_valid, o.mw), ("rsp", o.rsp_valid, o.rsp)):
            held = self.prev[name]
            if held is None:
                continue
            if not valid:
                self.fail(f"{name}_valid_o dropped while stalled (payload {held}): valid must "
                          f"be held until ready")
            if pay != held:
                self.fail(f"{name}_* payload changed while stalled: {held} -> {pay}")

    def _rsp_load(self, t, o):
        if not o.rsp_valid or self.rsp_stalled:
            return
        port, opc, txnid, hid, grant, ack = o.rsp
        e = self.live[hid] if hid < self.depth else None
        if opc != D.RSPH_GRANT:
            # only GRANT carries the entry as hid (doc/coherent_port.rst, Links, RSP home to
            # client): any other response's entry is the one of that port and txnid with that
            # response due
            e = next((x for x in self.live if x is not None and x.rsp is not None
                      and x.rsp[0] == opc and x.req.txnid == txnid
                      and (x.req.src & 0xF) == port), None)
        if e is None or e.t1 >= t:
            self.fail(f"rsp_* loaded with hid {hid}, which is no valid entry: {o.rsp}")
        if e.rsp is None:
            self.fail(f"unexpected response {o.rsp} for {e.flags()}; its action "
                      f"{e.act} implies no (further) response")
        if e.rsp_after_wr:
            if e.mw_done is None or e.mw_done >= t:
                self.fail(f"{'PUT_ACK' if opc == D.RSPH_PUT_ACK else 'COMP'} for {e.req} "
                          f"(entry {e.idx}) on rsp_* before its write is in the write-back "
                          f"buffer (mw_done {e.mw_done}): it must follow mw_done_valid_i")
        elif e.acts[-1] >= t:
            self.fail(f"response for entry {e.idx} before its action")
        exp = (e.req.src & 0xF, e.rsp[0], e.req.txnid,
               e.idx if e.rsp[0] == D.RSPH_GRANT else 0, e.rsp[1], e.rsp[2])
        if o.rsp != exp:
            self.fail(f"response payload (port, opcode, txnid, hid, grant, ack_cnt) {o.rsp}, "
                      f"expected {exp} for {e.req} entry {e.idx} action {e.act}")
        e.rsp = None
        e.rsp_load = t
        self.rsp_cur = e
        self._try_free(e, t)

    def _events(self, t, i):
        a = i.act
        if a is not None:
            e = self.live[a.trk]
            if e is None or e.state != LOOKUP:
                raise TrkError(f"cycle {t}: testbench gave an action to entry {a.trk} that has "
                               f"no lookup in flight")
            e.acts.append(t)
            e.act_list.append(a)
            e.act = a
            if a.wd_drop:
                self.wd_exp_next = (e.req.src & 0xF, e.req.wslot, e)
            if a.sf_full:
                if a.mem_rd or a.mem_wr or a.rsp != D.RSPK_NONE or a.err:
                    raise TrkError(f"cycle {t}: testbench: full-set action with other fields "
                                   f"set: {a}")
                e.state = WAIT_LK
                e.retry = True
                e.n_full += 1
                where = None
                if e.spec_live:
                    # where the entry's speculative read is when the full-set action arrives
                    where = "need" if e.rd_need else "out" if e.rd_out else "done"
                    self.cov["full_rd_" + where] += 1
                e.full_rd.append(where)
            else:
                e.state = ACTIVE
                e.act_done = True
                e.data_src = a.data_src
                if a.mem_rd and e.lk_spec:
                    raise TrkError(f"cycle {t}: testbench: act_mem_rd for a lookup with "
                                   f"lk_spec_rd_o = 1 (entry {e.idx}): {a}")
                if a.err:
                    # doc/units/tracker.rst, Answers with the error response: RSPH_ERR with the
                    # entry's txnid (hid, grant, ack 0); no read, write, completion or wait
                    if a.rsp != D.RSPK_ERR:
                        raise TrkError(f"cycle {t}: testbench: act_err without RSPK_ERR: {a}")
                    e.rsp = (D.RSPH_ERR, 0, 0)
                    e.rsp_after_wr = False
                else:
                    e.rd_need += a.mem_rd
                    e.reads_owed += a.mem_rd
                    e.wr_need = bool(a.mem_wr)
                    e.comp_wait = bool(a.expect_comp)
                    if a.rsp in RSP_OPC:
                        grant, ack = (a.grant, a.ack) if a.rsp == D.RSPK_GRANT else (0, 0)
                        e.rsp = (RSP_OPC[a.rsp], grant, ack)
                        e.rsp_after_wr = bool(a.mem_wr)
                    if a.rsp == D.RSPK_DATA and self.env is not None:
                        self.env.on_data_action(e, t)
        for trk in i.rd_done:
            e = self.live[trk]
            if e is None or e.rd_out <= 0:
                raise TrkError(f"cycle {t}: testbench read done for entry {trk} with no read")
            e.rd_out -= 1
            e.rd_done.append(t)
        if i.mw_done is not None:
            e = self.live[i.mw_done]
            if e is None or not e.wr_out:
                raise TrkError(f"cycle {t}: testbench write done for entry {i.mw_done}")
            e.wr_out = False
            e.mw_done = t
        for trk in i.comp:
            e = self.live[trk]
            if e is None or not e.comp_wait:
                raise TrkError(f"cycle {t}: testbench COMP_ACK for entry {trk} not awaited")
            e.comp_wait = False
            e.comp = t
        touched = set()
        if a is not None:
            touched.add(a.trk)
        touched.update(i.rd_done)
        touched.update(i.comp)
        if i.mw_done is not None:
            touched.add(i.mw_done)
        for trk in touched:
            e = self.live[trk]
            self._try_free(e, t + 1)
            if self.env is not None:
                self.env.on_progress(e, t)

    def _try_free(self, e, fc):
        if e.free is not None or not e.act_done:
            return
        if e.rd_need or e.rd_out or e.wr_need or e.wr_out or e.comp_wait or e.rsp is not None:
            return
        e.free = fc
        self.freeing.append(e)
        if e.succ is not None:
            self._wake(e.succ, fc)
        if self.env is not None:
            self.env.on_free(e)

    def _wake(self, s, f):
        s.woken_at = f
        s.state = WAIT_LK

    def _wd_rel(self, t, o):
        exp = self.wd_exp
        if o.wd_rel_valid:
            if exp is None:
                self.fail(f"wd_rel_valid_o {o.wd_rel} without an act_wd_drop_i action in the "
                          f"previous cycle")
            if o.wd_rel != exp[:2]:
                self.fail(f"wd_rel (port, slot) {o.wd_rel}, expected {exp[:2]} for {exp[2].req}")
            exp[2].wd_rel = t
        elif exp is not None:
            self.fail(f"no wd_rel_valid_o pulse for the act_wd_drop_i of {exp[2].req} in the "
                      f"previous cycle (expected port/slot {exp[:2]}, in the cycle after the "
                      f"action)")

    def _older_live_same_line(self, e, t):
        """Same-line entries allocated before e that are valid in cycle t and not freeing in t."""
        return [p for p in self.by_line.get(e.line, ())
                if p.t1 < e.t1 and (p.free is None or p.free > t)]

    def _t2(self, t, o):
        e = self.alloc_prev
        if e is None:
            if o.lk_kill:
                self.fail("lk_kill_o high but no new request's lookup was taken in the "
                          "previous cycle")
            return
        older = self._older_live_same_line(e, t)
        hazard = bool(older)
        if o.lk_kill != hazard:
            if hazard:
                self.fail(f"no lk_kill_o in T2 of {e.req} (entry {e.idx}, T1 {e.t1}) though "
                          f"entry {older[-1].idx} ({older[-1].req}, T1 {older[-1].t1}) holds "
                          f"its line and is valid and not freeing in this cycle")
            self.fail(f"lk_kill_o in T2 of {e.req} (entry {e.idx}, T1 {e.t1}) but no earlier "
                      f"entry of line {e.line:#x} is valid and not freeing in this cycle")
        if hazard:
            self.cov["kills"] += 1
            self.cov["max_chain"] = max(self.cov["max_chain"], len(older) + 1)
            tail = older[-1]
            if tail.succ is not None:
                raise TrkError(f"cycle {t}: model: tail {tail.idx} already has a successor")
            tail.succ = e
            e.pred = tail
            e.state = PARKED
            e.kill = t
            if tail.free is not None:
                self._wake(e, tail.free)
        else:
            e.head_at = t
            if e.spec:
                e.rd_need += 1
                e.reads_owed += 1
                e.spec_live = True

    def _lookup(self, t, i, o):
        warm = t >= self.warm_until
        req = i.req
        woken = False
        if o.lk_valid:
            line, trk, src, cls, opc, txnid, spec = o.lk
            e = self.live[trk] if trk < self.depth else None
            if e is not None:
                woken = True
                if e.state == PARKED:
                    p = e.pred
                    self.fail(f"re-lookup of parked entry {trk} ({e.req}) while its "
                              f"predecessor entry {p.idx} ({p.req}) is still valid: a later "
                              f"same-line request is looked up only after the earlier frees")
                if e.state != WAIT_LK:
                    self.fail(f"lookup offered for entry {trk} ({e.req}, state {e.state}), "
                              f"which has no re-lookup due (as a new request's lookup: the "
                              f"entry is still valid, {e.flags()})")
                if e.retry and (e.rd_need or e.rd_out):
                    self.fail(f"re-lookup of entry {trk} ({e.req}) after act_sf_full while its "
                              f"read is still queued or outstanding: the entry waits for the "
                              f"read's rd_done_valid_i (doc/units/tracker.rst, Victim entries "
                              f"and waits; {e.flags()})")
                older = self._older_live_same_line(e, t)
                if older and not e.retry:
                    self.fail(f"re-lookup of entry {trk} while earlier same-line entry "
                              f"{older[0].idx} is valid")
                pay = (e.line, e.idx, e.req.src, e.req.cls, e.req.opc, e.req.txnid)
                if (line, trk, src, cls, opc, txnid) != pay:
                    self.fail(f"re-lookup payload {o.lk[:6]} differs from the entry's {pay}")
                exp_spec = 0
                if spec != exp_spec:
                    if e.retry:
                        self.fail(f"re-lookup of entry {trk} ({e.req}) after act_sf_full with "
                                  f"lk_spec_rd_o = {spec}, expected 0: the full-set action "
                                  f"dropped the speculative data, so the re-lookup's action "
                                  f"asks for the read (doc/units/tracker.rst, Waits)")
                    self.fail(f"woken re-lookup of entry {trk} ({e.req}) with lk_spec_rd_o = "
                              f"{spec}, expected 0 (a woken chain head had no read)")
                if o.in_ready:
                    self.fail("in_ready_o high while a woken lookup holds the lookup slot")
                if i.lk_ready:
                    e.state = LOOKUP
                    e.lk_cycle = t
                    e.lk_spec = bool(spec)
                    e.lookups.append((t, spec))
                    if e.retry:
                        self.cov["full_relk_spec1" if spec else "full_relk_spec0"] += 1
                    e.retry = False
                    if self.env is not None:
                        self.env.on_lookup(e, bool(spec), t)
            elif warm:
                if req is None:
                    self.fail(f"lk_valid_o for entry {trk} with no request offered and no "
                              f"re-lookup due for that entry")
                if self.choice is None:
                    self.fail(f"lookup for a new request in entry {trk} while every entry is "
                              f"valid")
                if trk != self.choice:
                    self.fail(f"new request's lookup names entry {trk}; the registered free "
                              f"choice is entry {self.choice} (lowest free index)")
                exp = (req.line, trk, req.src, req.cls, req.opc, req.txnid,
                       int(req.opc in SPEC_OPS))
                if o.lk != exp:
                    self.fail(f"lookup payload (line, trk, src, class, opcode, txnid, spec_rd) "
                              f"{o.lk}, expected {exp} for {req}")
        elif warm and req is not None and self.choice is not None:
            self.fail(f"lk_valid_o low with {req} offered, entry {self.choice} free and no "
                      f"woken lookup waiting")
        if req is not None and self.choice is None:
            self.cov["full_stall"] += 1
        if self.new_wait:
            self.cov["new_lookup_stalled"] += 1
        if warm:
            exp_ready = self.choice is not None and bool(i.lk_ready) and not woken
            if bool(o.in_ready) != exp_ready:
                self.fail(f"in_ready_o = {o.in_ready}, expected {int(exp_ready)} (free entry: "
                          f"{self.choice}, lk_ready_i {i.lk_ready}, woken lookup waiting "
                          f"{woken}; live entries {self.n_live})")
        if req is not None and o.in_ready:
            if not o.lk_valid or woken:
                self.fail(f"{req} taken without its lookup on lk_*")
            trk = o.lk[1]
            old = self.live[trk]
            if old is not None:
                self.fail(f"entry {trk} allocated to {req} while valid: {old.flags()}")
            e = Entry(req, trk, t)
            self.live[trk] = e
            self.by_line.setdefault(e.line, []).append(e)
            self.n_live += 1
            self.alloc_now = e
            self.all_entries.append(e)
            if self.env is not None:
                self.env.on_alloc(e, t)
                self.env.on_lookup(e, e.spec, t)
        self.new_wait = bool(o.lk_valid) and not woken and not i.lk_ready

    def _mr(self, t, i, o):
        if not (o.mr_valid and i.mr_ready):
            return
        trk, line = o.mr
        e = self.live[trk] if trk < self.depth else None
        if e is None or e.t1 >= t:
            self.fail(f"memory read for entry {trk}, which is not valid")
        if e.rd_need <= 0:
            if e.state == PARKED:
                why = f"it is parked behind entry {e.pred.idx} ({e.pred.req})"
            elif e.n_full:
                why = (f"read number {len(e.mr) + 1} of an entry that owes {e.reads_owed} "
                       f"after {e.n_full} full-set action(s): after act_sf_full a read is "
                       f"owed only by the re-lookup's act_mem_rd ({e.flags()})")
            else:
                why = f"it has no read due ({e.flags()})"
            self.fail(f"memory read issued for entry {trk} ({e.req}): {why}")
        if line != e.line:
            self.fail(f"mr_line_o {line:#x} for entry {trk}, expected {e.line:#x}")
        older = self._older_live_same_line(e, t)
        if older:
            self.fail(f"memory read for {e.req} while earlier same-line entry {older[0].idx} "
                      f"({older[0].req}) is live")
        e.rd_need -= 1
        e.rd_out += 1
        e.mr.append(t)
        if self.env is not None:
            self.env.on_mr(e, t)

    def _mw(self, t, i, o):
        if not (o.mw_valid and i.mw_ready):
            return
        trk, line, port, slot = o.mw
        e = self.live[trk] if trk < self.depth else None
        if e is None or e.t1 >= t:
            self.fail(f"memory write for entry {trk}, which is not valid")
        if not e.wr_need:
            self.fail(f"memory write issued for entry {trk} with no write due ({e.flags()})")
        exp = (trk, e.line, e.req.src & 0xF, e.req.wslot)
        if o.mw != exp:
            self.fail(f"mw_* (trk, line, port, slot) {o.mw}, expected {exp}")
        e.wr_need = False
        e.wr_out = True
        e.mw = t
        if self.env is not None:
            self.env.on_mw(e, t)

    def _rsp_hs(self, t, i, o):
        if o.rsp_valid and i.rsp_ready:
            e = self.rsp_cur
            e.rsp_hs.append(t)
            e.answers += 1
            if self.env is not None:
                self.env.on_rsp(e, t)

    def _idle(self, t, o):
        if t < self.warm_until:
            return
        valid = self.n_live - (1 if self.alloc_now is not None else 0)
        if bool(o.idle) != (valid == 0):
            self.fail(f"idle_o = {o.idle} with {valid} valid entries (idle_o: no valid entry)")

    def _end_of_cycle(self, t, i, o):
        for name, valid, pay, ready in (("lk", o.lk_valid, o.lk, i.lk_ready),
                                        ("mr", o.mr_valid, o.mr, i.mr_ready),
                                        ("mw", o.mw_valid, o.mw, i.mw_ready),
                                        ("rsp", o.rsp_valid, o.rsp, i.rsp_ready)):
            self.prev[name] = pay if (valid and not ready) else None
        self.rsp_stalled = bool(o.rsp_valid and not i.rsp_ready)
        self.wd_exp = self.wd_exp_next
        self.wd_exp_next = None
        keep = []
        freed = []
        for e in self.freeing:
            if e.free <= t:
                if len(e.mr) != e.reads_owed or len(e.rd_done) != e.reads_owed:
                    self.fail(f"entry {e.idx} freed with {len(e.mr)} reads issued and "
                              f"{len(e.rd_done)} returned; it owes {e.reads_owed}: "
                              f"{e.flags()}")
                self.live[e.idx] = None
                self.by_line[e.line].remove(e)
                if not self.by_line[e.line]:
                    del self.by_line[e.line]
                self.n_live -= 1
                self.finished.append(e)
                freed.append(e.idx)
            else:
                keep.append(e)
        self.freeing = keep
        # free event (doc/units/tracker.rst, Free event): the lowest entry waiting for its
        # report is selected in each cycle and is allocatable from the next one; an entry
        # freed in f is so selected in f+1 at the earliest and allocatable from f+2
        if self.free_rep:
            self.free_rep.discard(min(self.free_rep))
        self.free_rep.update(k for k in freed if k < self.req_entries)
        if not self.new_wait:
            self.choice = next((k for k in range(self.req_entries)
                                if self.live[k] is None and k not in self.free_rep), None)
        self.alloc_prev = self.alloc_now
        self.alloc_now = None
