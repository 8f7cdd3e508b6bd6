"""Cycle-driven environment of the tracker's unit testbench.

The test plays the rest of the block around ehn_trk: the ingress (in_*, a held register until
in_ready_o), the snoop filter (lk_ready_i; a lookup taken in cycle c and not killed in c+1 gives
an action SF_LAT + 1 cycles after c), the protocol engine (trk_pe.PeModel), the memory
interface (mr_ready_i and mw_ready_i with random backpressure, mw_done some cycles after a
write handshake), direct transfer (rd_done on the line's memory port some cycles after a read
handshake, DATA delivered once the action says DATA and the entry's reads are done, or after a
delay for owner data), the clients (COMP_ACK after DATA or GRANT) and the response output
(rsp_ready_i with backpressure per addressed port).

One step per clock cycle: at the falling edge the inputs of the cycle are written, in ReadOnly
the outputs are sampled and trk_model.TrkModel checks the cycle. Only channels that are active
are read. A cycle watchdog fails a test that stops making progress.
"""

import heapq
import json
import os
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from dv.env.ehn_defs import D
from trk_model import Drive, Req, Sample, TrkError, TrkModel
from trk_pe import DATA_OPS, PeModel

CLK_PS = 2000

IN_FIELDS = ("src", "cls", "opc", "txnid", "addr", "aop", "asize", "wslot")
IN_PORTS = ("in_src_i", "in_class_i", "in_opcode_i", "in_txnid_i", "in_addr_i", "in_aop_i",
            "in_asize_i", "in_wslot_i")


def params():
    """Parameters of the build under test (set by test_tracker_unit.py)."""
    p = json.loads(os.environ.get("TRK_PARAMS", "{}"))
    if not p:
        raise RuntimeError("TRK_PARAMS is not set: run through test_tracker_unit.py")
    return p


class TrkEnv:
    DEFAULTS = dict(sf_lat=2, p_lk=1.0, p_mr=1.0, p_mw=1.0, p_rsp=1.0, p_burst=0.0,
                    burst_len=(5, 60), rd_lat=(4, 30), wr_lat=(2, 12), comp_lat=(1, 8),
                    owner_lat=(4, 20), p_sf_full=0.0, wd_limit=3000)

    def __init__(self, dut, seed, name, **knobs):
        self.dut = dut
        self.seed = seed
        self.name = name
        p = params()
        self.depth = p["TRK_DEPTH"]
        self.n_ccp = p["N_CCP"]
        self.n_mem = p["N_MEM"]
        self.pa_w = p["PA_W"]
        self.trk_w = (self.depth - 1).bit_length()
        self.line_w = self.pa_w - D.EHN_LINE_OFF_W
        for k, v in self.DEFAULTS.items():
            setattr(self, k, knobs.pop(k, v))
        if knobs:
            raise ValueError(f"unknown knobs {sorted(knobs)}")
        self.rng = random.Random(seed)
        self.log = dut._log
        self.model = TrkModel(self.depth, self.n_ccp, self.n_mem, env=self)
        self.pe = PeModel(self.rng, self.p_sf_full)
        self.t = 0
        self.source = None
        self.cur = None
        self.seq = 0
        self.n_alloc = 0
        self.n_gen = 0
        self.hold_comp = set()
        self.comp_with_act = set()
        self.held = {}
        self._clear_queues()
        self.stall_until = {}
        self.last_progress = 0
        self.in_reset = True
        self.reset_count = 0
        self._w = {}
        h = dut
        self.h_in_valid = h.in_valid_i
        self.h_in = [getattr(h, n) for n in IN_PORTS]
        self.o_in_ready = h.in_ready_o
        self.o_lk_valid = h.lk_valid_o
        self.o_lk = [h.lk_line_o, h.lk_trk_o, h.lk_src_o, h.lk_class_o, h.lk_opcode_o,
                     h.lk_txnid_o, h.lk_spec_rd_o]
        self.o_kill = h.lk_kill_o
        self.o_mr_valid = h.mr_valid_o
        self.o_mr = [h.mr_trk_o, h.mr_line_o]
        self.o_mw_valid = h.mw_valid_o
        self.o_mw = [h.mw_trk_o, h.mw_line_o, h.mw_port_o, h.mw_slot_o]
        self.o_wd_valid = h.wd_rel_valid_o
        self.o_wd = [h.wd_rel_port_o, h.wd_rel_slot_o]
        self.o_rsp_valid = h.rsp_valid_o
        self.o_rsp = [h.rsp_port_o, h.rsp_opcode_o, h.rsp_txnid_o, h.rsp_hid_o, h.rsp_grant_o,
                      h.rsp_ack_cnt_o]
        self.o_idle = h.idle_o
        self.act_ports = [h.act_valid_i, h.act_trk_i, h.act_data_src_i, h.act_mem_rd_i,
                          h.act_mem_wr_i, h.act_wd_drop_i, h.act_rsp_i, h.act_grant_i,
                          h.act_ack_cnt_i, h.act_expect_comp_i, h.act_err_i, h.act_sf_full_i]

    # ------------------------------------------------------------------ set-up
    def _clear_queues(self):
        self.act_q = {}
        self.ev = []          # heap of (cycle, order, kind, port, entry)
        # Response credits (doc/architecture.rst, tracker to response output): the bench's
        # response output drains every response it takes, so the credit of a response taken
        # in cycle t returns in t+1 (rsp_crd_ret_i, one bit per port).
        self.crd_due = {}
        self.ev_n = 0
        self.await_mem = set()
        self.held = {}
        self.txn_busy = [set() for _ in range(self.n_ccp)]
        self.slot_busy = [[False] * D.CCP_WD_SLOTS for _ in range(self.n_ccp)]

    def _wr(self, handle, value):
        if self._w.get(handle) != value:
            handle.value = value
            self._w[handle] = value

    def _idle_inputs(self):
        # The stand-in engine sends no snoops: the snoop fields of the action and the snoop
        # unit's done vector stay 0 (the snoop wait is tested at the top level).
        for hd in (self.dut.act_fwd_i, self.dut.act_inv_mask_i, self.dut.snp_done_i):
            self._wr(hd, 0)
        # Nor does it evict (doc/units/tracker.rst, victim entries and waits): no victim line
        # is reported (ev_valid_i 0), no action claims a victim entry or empties a way, and a
        # full-set action looks up again at once (act_wait_i = WAIT_NOW), as act_sf_full did.
        for hd in (self.dut.act_evict_i, self.dut.act_set_free_i, self.dut.act_set_i,
                   self.dut.ev_valid_i, self.dut.ev_line_i, self.dut.act_again_i):
            self._wr(hd, 0)
        self._wr(self.dut.act_wait_i, D.WAIT_NOW)
        # Inputs of the safety manager, the atomic unit, direct transfer's read mask and the
        # I/O bridge, held where the tracker behaves as without them (doc/units/tracker.rst):
        # no timeout error, no isolated port, every port's memory reads allowed, no atomic
        # done (the bench sends no ATOMIC), no I/O COMP_ACK.
        for hd in (self.dut.sm_tmo_err_valid_i, self.dut.sm_tmo_err_kind_i,
                   self.dut.sm_tmo_err_trk_i, self.dut.sm_iso_i,
                   self.dut.at_done_valid_i, self.dut.at_done_trk_i,
                   self.dut.iob_cack_valid_i, self.dut.iob_cack_trk_i):
            self._wr(hd, 0)
        self._wr(self.dut.dtx_rd_ok_i, (1 << len(self.dut.dtx_rd_ok_i)) - 1)
        self._wr(self.h_in_valid, 0)
        for hd in self.h_in:
            self._wr(hd, 0)
        for hd in self.act_ports:
            self._wr(hd, 0)
        for n in ("lk_ready_i", "mr_ready_i", "mw_ready_i", "rsp_ready_i", "mw_done_valid_i",
                  "mw_done_trk_i", "rd_done_valid_i", "rd_done_trk_i", "comp_valid_i",
                  "comp_trk_i", "rsp_crd_ret_i", "mw_blk_i"):
            self._wr(getattr(self.dut, n), 0)

    async def start(self):
        """Clock, inputs idle, reset for 5 cycles."""
        self.dut.rst_n.value = 0
        self._idle_inputs()
        Clock(self.dut.clk, CLK_PS, unit="ps").start(start_high=False)
        await self.reset(5)

    async def reset(self, cycles=5):
        """Assert rst_n for some cycles (also in the middle of traffic) and restart the model:
        the rest of the block is reset with the tracker, so nothing in flight survives."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.in_reset = True
        self._idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.t += 1
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.reset_count += 1
        self.cur = None
        self.crd_due = {}
        self._clear_queues()
        self.stall_until = {}
        self.pe.reset()
        self.model.reset(self.t)
        self.last_progress = self.t

    # ------------------------------------------------------------------ requests
    def new_req(self, port, opc, line, cls=None, offset=None, txnid=None, aop=None,
                asize=None):
        """A request with a free txnid of its port and, when it carries data, a free write-data
        slot; None when the port has neither free."""
        busy = self.txn_busy[port]
        if txnid is None:
            if len(busy) >= 64:
                return None
            txnid = self.rng.randrange(64)
            while txnid in busy:
                txnid = (txnid + 1) & 63
        slot = 0
        if opc in DATA_OPS:
            free = [s for s in range(D.CCP_WD_SLOTS) if not self.slot_busy[port][s]]
            if not free:
                return None
            slot = free[0]
            self.slot_busy[port][slot] = True
        busy.add(txnid)
        if cls is None:
            cls = self.port_class(port)
        off = self.rng.randrange(64) if offset is None else offset
        aop = self.rng.randrange(10) if aop is None else aop
        asize = self.rng.randrange(2) if asize is None else asize
        self.seq += 1
        self.n_gen += 1
        return Req(self.seq, port, cls, opc, txnid, (line << 6) | off, aop, asize, slot)

    def port_class(self, port):
        """The last port is release-consistency class (as port 1 of edge-pair)."""
        return D.CLASS_RC if (self.n_ccp > 1 and port == self.n_ccp - 1) else D.CLASS_MESI

    def queue_source(self, reqs):
        """Source that offers the given requests in order, one whenever the last was taken."""
        pending = list(reqs)

        def src(t):
            return pending.pop(0) if pending else None
        self.source = src
        return pending

    # ------------------------------------------------------------------ model callbacks
    def _push(self, cycle, kind, port, e):
        self.ev_n += 1
        heapq.heappush(self.ev, (cycle, self.ev_n, kind, port, e))

    def on_alloc(self, e, t):
        self.cur = None
        self.n_alloc += 1
        self.last_progress = t

    def on_lookup(self, e, spec, t):
        self.act_q[t + self.sf_lat + 1] = (e, t, spec)
        self.last_progress = t

    def on_mr(self, e, t):
        port = e.line % self.n_mem
        self._push(t + self.rng.randint(*self.rd_lat), "rd", port, e)
        self.last_progress = t

    def on_mw(self, e, t):
        self._push(t + self.rng.randint(*self.wr_lat), "mw", 0, e)
        self.last_progress = t

    def on_rsp(self, e, t):
        if e.comp_wait:
            self._schedule_comp(e, t)
        self.last_progress = t

    def on_data_action(self, e, t):
        if e.act.data_src == D.DSRC_OWNER:
            self._push(t + self.rng.randint(*self.owner_lat), "data", 0, e)
        else:
            self.await_mem.add(e)

    def on_progress(self, e, t):
        self.last_progress = t
        if e in self.await_mem and e.rd_need == 0 and e.rd_out == 0:
            self.await_mem.discard(e)
            self._deliver(e, t)

    def on_free(self, e):
        port = e.req.src & 0xF
        self.txn_busy[port].discard(e.req.txnid)
        if e.req.opc in DATA_OPS:
            self.slot_busy[port][e.req.wslot] = False
        self.last_progress = self.t

    def _deliver(self, e, t):
        """DATA reaches the requester (direct transfer); it answers with COMP_ACK."""
        e.answers += 1
        if e.comp_wait and e.comp is None:
            self._schedule_comp(e, t)

    def _schedule_comp(self, e, t):
        if e.req.seq in self.comp_with_act:
            return
        if e.req.seq in self.hold_comp:
            self.held[e.req.seq] = e
            return
        self._push(t + self.rng.randint(*self.comp_lat), "comp", e.req.src & 0xF, e)

    def release_comp(self, seq, delay=1):
        self.hold_comp.discard(seq)
        e = self.held.pop(seq, None)
        if e is not None:
            self._push(self.t + delay, "comp", e.req.src & 0xF, e)

    # ------------------------------------------------------------------ one cycle
    def _ready(self, key, p, t):
        if t < self.stall_until.get(key, 0):
            return 0
        if self.p_burst and self.rng.random() < self.p_burst:
            self.stall_until[key] = t + self.rng.randint(*self.burst_len)
            return 0
        return 1 if p >= 1.0 else int(self.rng.random() < p)

    def _drive(self, t):
        dut = self.dut
        i = Drive()
        # ingress: a held register
        if self.cur is None and self.source is not None and t >= self.model.warm_until:
            self.cur = self.source(t)
        i.req = req = self.cur
        if req is not None:
            self._wr(self.h_in_valid, 1)
            for hd, f in zip(self.h_in, IN_FIELDS):
                self._wr(hd, getattr(req, f))
        else:
            self._wr(self.h_in_valid, 0)
        i.lk_ready = self._ready("lk", self.p_lk, t)
        self._wr(dut.lk_ready_i, i.lk_ready)
        # engine action for the lookup taken sf_lat + 1 cycles ago, unless it was killed
        i.act = None
        at_done = None
        comp = []
        job = self.act_q.pop(t, None)
        if job is not None:
            e, c, spec = job
            if e.state == "lookup" and e.lk_cycle == c:
                a = self.pe.decide(e, spec)
                i.act = a
                vals = (1, a.trk, a.data_src, a.mem_rd, a.mem_wr, a.wd_drop, a.rsp, a.grant,
                        a.ack, a.expect_comp, a.err, a.sf_full)
                for hd, v in zip(self.act_ports, vals):
                    self._wr(hd, v)
                # The atomic unit's stand-in: an ATOMIC's result is written in the cycle of
                # its action, so the entry never waits for the done (doc/units/tracker.rst:
                # the wait set by the action and the done in one cycle cancel).
                if e.req.opc == D.REQ_ATOMIC:
                    at_done = a.trk
                if e.req.seq in self.comp_with_act and a.expect_comp and not a.err:
                    comp.append((e.req.src & 0xF, e.idx))
                    self.comp_with_act.discard(e.req.seq)
        if i.act is None:
            self._wr(self.act_ports[0], 0)
        self._wr(dut.at_done_valid_i, int(at_done is not None))
        self._wr(dut.at_done_trk_i, at_done or 0)
        # scheduled events: one per memory port, one write done, one COMP_ACK per port
        rd = []
        mw = None
        later = []
        while self.ev and self.ev[0][0] <= t:
            ev = heapq.heappop(self.ev)
            _, _, kind, port, e = ev
            if kind == "rd":
                if any(p == port for p, _ in rd):
                    later.append(ev)
                else:
                    rd.append((port, e.idx))
            elif kind == "mw":
                if mw is not None:
                    later.append(ev)
                else:
                    mw = e.idx
            elif kind == "comp":
                if any(p == port for p, _ in comp):
                    later.append(ev)
                else:
                    comp.append((port, e.idx))
            else:   # owner data reaches the requester
                self._deliver(e, t)
        for ev in later:
            heapq.heappush(self.ev, (t + 1,) + ev[1:])
        i.rd_done = [trk for _, trk in rd]
        i.mw_done = mw
        i.comp = [trk for _, trk in comp]
        v = tr = 0
        for port, trk in rd:
            v |= 1 << port
            tr |= trk << (port * self.trk_w)
        self._wr(dut.rd_done_valid_i, v)
        if v:
            self._wr(dut.rd_done_trk_i, tr)
        self._wr(dut.mw_done_valid_i, int(mw is not None))
        if mw is not None:
            self._wr(dut.mw_done_trk_i, mw)
        v = tr = 0
        for port, trk in comp:
            v |= 1 << port
            tr |= trk << (port * self.trk_w)
        self._wr(dut.comp_valid_i, v)
        if v:
            self._wr(dut.comp_trk_i, tr)
        i.mr_ready = self._ready("mr", self.p_mr, t)
        i.mw_ready = self._ready("mw", self.p_mw, t)
        self._wr(dut.mr_ready_i, i.mr_ready)
        self._wr(dut.mw_ready_i, i.mw_ready)
        # rsp_ready may depend on rsp_port_o (a register output, stable here)
        rr = 0
        if int(self.o_rsp_valid.value):
            port = int(self.o_rsp[0].value)
            rr = self._ready(("rsp", port), self.p_rsp, t)
        i.rsp_ready = rr
        self._wr(dut.rsp_ready_i, rr)
        self._wr(dut.rsp_crd_ret_i, self.crd_due.pop(t, 0))
        return i

    def _sample(self):
        o = Sample()
        o.in_ready = int(self.o_in_ready.value)
        o.lk_valid = int(self.o_lk_valid.value)
        o.lk = tuple(int(hd.value) for hd in self.o_lk) if o.lk_valid else None
        o.lk_kill = int(self.o_kill.value)
        o.mr_valid = int(self.o_mr_valid.value)
        o.mr = tuple(int(hd.value) for hd in self.o_mr) if o.mr_valid else None
        o.mw_valid = int(self.o_mw_valid.value)
        o.mw = tuple(int(hd.value) for hd in self.o_mw) if o.mw_valid else None
        o.wd_rel_valid = int(self.o_wd_valid.value)
        o.wd_rel = tuple(int(hd.value) for hd in self.o_wd) if o.wd_rel_valid else None
        o.rsp_valid = int(self.o_rsp_valid.value)
        o.rsp = tuple(int(hd.value) for hd in self.o_rsp) if o.rsp_valid else None
        o.idle = int(self.o_idle.value)
        return o

    async def step(self):
        await FallingEdge(self.dut.clk)
        t = self.t
        i = self._drive(t)
        await ReadOnly()
        o = self._sample()
        self.last = o
        if o.rsp_valid and i.rsp_ready:
            self.crd_due[t + 1] = self.crd_due.get(t + 1, 0) | (1 << o.rsp[0])
        try:
            self.model.cycle(t, i, o)
        except TrkError as exc:
            raise TrkError(f"[{self.name} seed {self.seed} depth {self.depth}] {exc}") from None
        self.t += 1
        busy = self.model.n_live or self.cur is not None or self.ev or self.act_q
        if busy and self.t - self.last_progress > self.wd_limit:
            raise TrkError(f"[{self.name} seed {self.seed} depth {self.depth}] cycle {self.t}: "
                           f"watchdog: no progress for {self.wd_limit} cycles; offered "
                           f"{self.cur}; free choice {self.model.choice}; in_ready_o "
                           f"{self.last.in_ready}, lk_valid_o {self.last.lk_valid} {self.last.lk}"
                           f"; {len(self.ev)} events, actions due {sorted(self.act_q)[:4]}, "
                           f"stalls {self.stall_until}; live entries:\n  " + "\n  ".join(
                               e.flags() for e in self.model.live_entries()[:40]))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, cond, max_cycles=200000):
        start = self.t
        while not cond():
            if self.t - start > max_cycles:
                raise TrkError(f"[{self.name} seed {self.seed}] condition not reached in "
                               f"{max_cycles} cycles")
            await self.step()

    def quiet(self):
        return (self.cur is None and not self.model.n_live and not self.ev and not self.act_q
                and not self.held)

    async def drain(self, max_cycles=100000):
        """Stop offering requests, run until every entry has freed and nothing is scheduled,
        then check that idle_o is high and every request was answered."""
        self.source = None
        await self.run_until(self.quiet, max_cycles)
        await self.run(4)
        if not self.last.idle:
            raise TrkError(f"[{self.name}] idle_o low after every entry freed")
        self.final_check()

    def final_check(self):
        """Every allocated request freed, answered exactly as its action implies."""
        m = self.model
        bad = []
        for e in m.finished:
            a = e.act
            if a is None:
                bad.append(f"{e.req}: freed without an action")
                continue
            # one answer per request: DATA, GRANT, PUT_ACK, COMP or, for an illegal one, the
            # error response (doc/units/tracker.rst, Answers with the error response)
            want = 0 if a.rsp == D.RSPK_NONE else 1
            if e.answers != want:
                bad.append(f"{e.req} entry {e.idx}: {e.answers} answers, expected {want} "
                           f"({a})")
            if a.rsp in (D.RSPK_GRANT, D.RSPK_PUT_ACK, D.RSPK_COMP) and not a.err:
                if len(e.rsp_hs) != 1:
                    bad.append(f"{e.req}: {len(e.rsp_hs)} responses taken on rsp_*")
            if a.wd_drop and e.wd_rel is None:
                bad.append(f"{e.req}: write-data slot not released")
        if bad:
            raise TrkError(f"[{self.name}] " + "; ".join(bad[:10]))

    def stats(self):
        m = self.model
        fin = [e for e in m.all_entries if e.free is not None]
        kinds = {}
        for e in fin:
            if e.act is not None:
                k = e.act.row or "?"
                kinds[k] = kinds.get(k, 0) + 1
        return (f"{self.name}: depth {self.depth}, {len(m.all_entries)} requests allocated, "
                f"{len(fin)} freed, {self.t} cycles, {sum(1 for e in fin if e.kill)} parked, "
                f"{sum(len(e.lookups) - 1 for e in fin)} re-lookups, "
                f"{sum(len(e.mr) for e in fin)} reads, "
                f"{sum(1 for e in fin if e.mw is not None)} writes, "
                f"{sum(len(e.rsp_hs) for e in fin)} responses, resets {self.reset_count}; "
                f"coverage {m.cov}; "
                f"rows {dict(sorted(kinds.items()))}")


def seed_of(default):
    return int(os.environ.get("TRK_SEED", default))


async def new_env(dut, default_seed, name, **knobs):
    env = TrkEnv(dut, seed_of(default_seed), name, **knobs)
    await env.start()
    return env

