"""Memory agent: an AXI4 slave on one memory port, with the freedoms a real slave has.

Built on cocotbext-axi's channel classes (AR, AW and W sinks, R and B sources) with its own
latency queues, because AxiRam serves one burst at a time and has no latency setting.

Reads. AR is accepted every cycle (many reads outstanding). The read data is taken from the
store at the AR handshake. A read becomes due ``read_latency`` cycles after its AR handshake
(plus a random 0..``read_spread`` cycles when a spread is set): with RREADY high its first R
beat can transfer in that cycle, not earlier. Among the due reads the agent picks which one
sends next, once per cycle, one beat ahead of the R channel:

- default: the oldest read, whole bursts in AR order (the benchmarks' 100-cycle memory);
- ``read_reorder``: a random due read, whole bursts (bursts of different IDs out of order);
- ``read_interleave``: for every beat a random due read other than the last beat's (when
  another is due), so beats of different IDs interleave beat by beat (AMBA AXI4
  specification, section A5.3 "Read data interleaving").

Whatever the mode, reads with the same ARID return in AR order and each burst's beats are in
order with RLAST on its last beat.

Writes. W data is paired with AWs in order (AXI4 has no WID). A write is due
``write_latency`` cycles (plus 0..``write_spread``) after its last W beat. At its B the write
becomes visible: the store is written in the cycle the B is offered, never earlier, so a read
accepted before the B returns the old contents and the home must take a written line's data
from its own write-back buffer until it has seen the B. ``write_reorder`` picks a random due
write for each B (same AWID in order), else B follows write order.

Options: random backpressure on all five channels (ready low on AR, AW, W; valid gaps on R, B)
injected SLVERR or DECERR for chosen address ranges (inject_error()), a longer read
latency for chosen address ranges (slow_reads()) and chosen B latencies for the next writes of
an address range (hold_b(): a B held past the home's write timeout; B order is unchanged).
Checks (test errors): bursts are two beats of 32 bytes, INCR, line aligned
(doc/integration.rst, requirements on the memory slaves); WLAST on the last beat only.

It publishes one MemMsg per burst on ``ap``: a read at its AR handshake (with the data and
response it will return), a write when it becomes visible (with AWUSER[0] as poison).
Counters for tests: ``reads``, ``writes``, ``ar_cycles`` / ``aw_cycles`` (cycle, ID, address),
``write_log`` (address, poison) of each write as it becomes visible,
``r_order`` ((seq, ARID) in the order last beats were offered; seq counts requests of both
directions in arrival order), ``interleaved`` (beats offered while another burst was half
sent), ``b_order`` ((seq, AWID) in B order), ``read_lat`` / ``write_lat`` (latencies drawn).
"""

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource, AxiBTransaction,
                                        AxiRSource, AxiRTransaction, AxiWSink)
from pyuvm import uvm_analysis_port, uvm_component

from dv.env.ehn_defs import D
from dv.env.ehn_txn import MemMsg

BEAT_BYTES = D.EHN_BEAT_W // 8
LINE_BYTES = D.EHN_LINE_BYTES


@dataclass
class _Read:
    seq: int
    arid: int
    addr: int
    data: bytes
    resp: int
    length: int          # ARLEN
    due_ps: int
    beat: int = 0        # next beat to offer


@dataclass
class _Write:
    seq: int
    awid: int
    addr: int
    data: bytes
    strb: int
    resp: int
    poison: bool
    aw_cycle: int
    due_ps: int


async def wait_quiet(mems, clk, quiet=100, limit=200000):
    """Wait until no agent has a response pending and no new burst has arrived for ``quiet``
    cycles (a write the home holds back behind an older write's B arrives a few cycles after
    that B). True when reached within ``limit`` cycles."""
    def activity():
        return sum(len(m.ar_cycles) + len(m.aw_cycles) for m in mems)
    waited = 0
    still = 0
    last = activity()
    while waited < limit:
        await ClockCycles(clk, 10)
        waited += 10
        now = activity()
        if now == last and all(m.idle() for m in mems):
            still += 10
            if still >= quiet:
                return True
        else:
            still = 0
        last = now
    return False


class MemAgent(uvm_component):
    def __init__(self, name, parent, port=0):
        super().__init__(name, parent)
        self.port = port
        self.read_latency = 100
        self.read_spread = 0
        self.read_reorder = False
        self.read_interleave = False
        self.write_latency = 20
        self.write_spread = 0
        self.write_reorder = False
        self.errors_ranges = []        # [lo, hi, resp, kinds, count]: resp for lo <= addr < hi
        self.slow_ranges = []          # (lo, hi, latency): read latency for lo <= addr < hi
        self.b_holds = []              # (lo, hi, [latency, ...]): B latency of the next writes
        self.bp_prob = 0.0             # backpressure: probability that a run pauses
        self.bp_run_max = 4
        self.errors = None
        self.progress = None
        self.cycle = None
        self.reads = 0
        self.writes = 0
        self.ar_cycles = []            # (cycle of the AR handshake, ARID, address)
        self.aw_cycles = []            # (cycle of the AW handshake, AWID, address)
        self.write_log = []            # (address, AWUSER[0] poison) of each visible write
        self.r_order = []              # (seq, ARID) in the order last R beats were offered
        self.interleaved = 0           # beats offered while another burst was half sent
        self.b_order = []              # (seq, AWID) in the order B responses were offered
        self.read_lat = []             # latency drawn for each read, in cycles
        self.write_lat = []            # latency drawn for each write, in cycles
        self.r_pending = []
        self.b_pending = []
        self._last_rd = None
        self._seq = 0
        self._tasks = []

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def bind(self, scope, clk, period_ps, store, seed, errors, progress, cycle):
        self.clk = clk
        self.period_ps = period_ps
        self.store = store
        self.rng = random.Random(seed)
        self.timing_rng = random.Random(seed ^ 0x5A5A5A5A)
        self.errors = errors
        self.progress = progress
        self.cycle = cycle
        bus = AxiBus.from_prefix(scope, "mem")
        self.ar = AxiARSink(bus.read.ar, clk)
        self.r = AxiRSource(bus.read.r, clk)
        self.aw = AxiAWSink(bus.write.aw, clk)
        self.w = AxiWSink(bus.write.w, clk)
        self.b = AxiBSource(bus.write.b, clk)
        self.channels = (self.ar, self.r, self.aw, self.w, self.b)
        for ch in self.channels:
            ch.log.setLevel("WARNING")

    # -- options ----------------------------------------------------------------------
    def inject_error(self, lo, hi, resp, kinds=("read", "write"), count=None):
        """Answer bursts at lo <= addr < hi with resp; kinds: 'read', 'write' or both;
        count: only the next `count` such bursts (None: every one)."""
        self.errors_ranges.append([lo, hi, resp, tuple(kinds), count])

    def slow_reads(self, lo, hi, latency):
        """Reads of lo <= addr < hi become due `latency` cycles after AR (memory-timeout
        tests: a memory that answers later than HN_TMO_MEM)."""
        self.slow_ranges.append((lo, hi, latency))

    def hold_b(self, lo, hi, latencies):
        """The next len(latencies) writes at lo <= addr < hi become due that many cycles
        after their last W beat, one latency per write in arrival order (no spread); the B
        order rule is unchanged, so a held B also holds every B behind it that it orders
        (all of them without write_reorder)."""
        self.b_holds.append((lo, hi, list(latencies)))

    def _write_due(self, addr):
        for lo, hi, lats in self.b_holds:
            if lo <= addr < hi and lats:
                return self._due(lats.pop(0), 0, self.write_lat)
        return self._due(self.write_latency, self.write_spread, self.write_lat)

    def _read_latency(self, addr):
        for lo, hi, lat in self.slow_ranges:
            if lo <= addr < hi:
                return lat
        return self.read_latency

    def set_backpressure(self, prob, run_max=4):
        self.bp_prob = prob
        self.bp_run_max = run_max

    def set_read_timing(self, latency=100, spread=0, reorder=False, interleave=False):
        """Read latency (minimum) and spread in cycles; out-of-order bursts; interleaving."""
        self.read_latency = latency
        self.read_spread = spread
        self.read_reorder = reorder
        self.read_interleave = interleave

    def set_write_timing(self, latency=20, spread=0, reorder=False):
        """B latency (minimum) and spread in cycles after the last W beat; B out of order."""
        self.write_latency = latency
        self.write_spread = spread
        self.write_reorder = reorder

    def max_write_latency(self):
        """Cycles after its last W beat by which a write has its B (without stalls)."""
        return self.write_latency + self.write_spread

    def idle(self):
        """No response pending here (the home may still hold writes back: see wait_quiet)."""
        return not self.r_pending and not self.b_pending

    def _resp(self, addr, kind):
        for rng in self.errors_ranges:
            lo, hi, resp, kinds, count = rng
            if lo <= addr < hi and kind in kinds and count != 0:
                if count is not None:
                    rng[4] = count - 1
                return resp
        return D.AXI_RESP_OKAY

    def _err(self, text):
        self.errors(f"memory port {self.port}: {text}")

    def _due(self, latency, spread, drawn):
        # Offered at the falling edge 1.5 cycles before the target edge: the source drives
        # valid after the next rising edge, and the design samples it one cycle later.
        lat = latency + (self.timing_rng.randint(0, spread) if spread else 0)
        drawn.append(lat)
        return get_sim_time("ps") + int((lat - 1.5) * self.period_ps)

    # -- reset ------------------------------------------------------------------------
    def hold_reset(self):
        """Stop, drop everything in flight (contents are kept), drive ready/valid low."""
        for t in self._tasks:
            t.cancel()
        self._tasks = []
        for ch in self.channels:
            ch.assert_reset(True)
            ch.clear()
        self.r_pending = []
        self._last_rd = None
        self.r_event = Event()
        self.aw_pending = []
        self.aw_event = Event()
        self.b_pending = []
        self.b_event = Event()

    def release_reset(self):
        for ch in self.channels:
            ch.assert_reset(False)
        for coro in (self._ar_loop(), self._r_loop(), self._aw_loop(), self._w_loop(),
                     self._b_loop()):
            self._tasks.append(cocotb.start_soon(coro))
        if self.bp_prob > 0:
            self._tasks.append(cocotb.start_soon(self._bp_loop()))

    # -- scheduling shared by R and B -----------------------------------------------------
    @staticmethod
    def _heads(pending, key):
        """The oldest pending item of each ID (AXI4: one ID's responses stay in order)."""
        heads = {}
        for item in pending:
            heads.setdefault(key(item), item)
        return list(heads.values())

    async def _wait_due(self, pending, event, candidates):
        """Sleep until the earliest candidate is due or a new request arrives."""
        if not candidates:
            event.clear()
            await event.wait()
            return
        wait = min(c.due_ps for c in candidates) - get_sim_time("ps")
        event.clear()
        await First(Timer(max(wait, 1), "ps"), event.wait())

    # -- read path ----------------------------------------------------------------------
    def _check_burst(self, kind, addr, length, size, burst):
        if length != 1 or size != 5 or burst != D.AXI_BURST_INCR or addr % LINE_BYTES:
            self._err(f"{kind} burst addr {addr:#x} len {length} size {size} burst {burst}: "
                      f"expected two 32-byte INCR beats, line aligned")

    async def _ar_loop(self):
        while True:
            ar = await self.ar.recv()
            cyc = self.cycle()
            addr = int(ar.araddr)
            arid = int(ar.arid)
            length = int(ar.arlen)
            self._check_burst("read", addr, length, int(ar.arsize), int(ar.arburst))
            data = self.store.read(addr, (length + 1) * BEAT_BYTES)
            resp = self._resp(addr, "read")
            self.ar_cycles.append((cyc, arid, addr))
            self.reads += 1
            self.ap.write(MemMsg(self.port, "read", cyc, arid, addr, data=data, resp=resp))
            self._seq += 1
            self.r_pending.append(_Read(self._seq, arid, addr, data, resp, length,
                                        self._due(self._read_latency(addr), self.read_spread,
                                                  self.read_lat)))
            self.r_event.set()

    def _read_candidates(self):
        if self.read_reorder or self.read_interleave:
            return self._heads(self.r_pending, lambda rd: rd.arid)
        return self.r_pending[:1]

    async def _r_loop(self):
        while True:
            now = get_sim_time("ps")
            cands = self._read_candidates()
            due = [rd for rd in cands if rd.due_ps <= now]
            if not due:
                await self._wait_due(self.r_pending, self.r_event, cands)
                continue
            if self.r.count():
                await FallingEdge(self.clk)        # R stalled: the queued beat waits
                continue
            started = [rd for rd in self.r_pending if rd.beat]
            if self.read_interleave:
                # another burst than the last beat's whenever one is due: interleave as much
                # as the due reads allow
                others = [rd for rd in due if rd is not self._last_rd]
                rd = self.rng.choice(others or due)
                if any(s is not rd for s in started):
                    self.interleaved += 1
                self._last_rd = rd
                self._send_beat(rd)
            else:
                rd = started[0] if started else (self.rng.choice(due) if self.read_reorder
                                                 else due[0])
                while rd.beat <= rd.length:
                    self._send_beat(rd)
            await FallingEdge(self.clk)

    def _send_beat(self, rd):
        beat = rd.beat
        chunk = rd.data[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
        last = beat == rd.length
        self.r.send_nowait(AxiRTransaction(rid=rd.arid, rdata=int.from_bytes(chunk, "little"),
                                           rresp=rd.resp, rlast=int(last)))
        rd.beat += 1
        if last:
            self.r_pending.remove(rd)
            self.r_order.append((rd.seq, rd.arid))
            self.progress()

    # -- write path ---------------------------------------------------------------------
    async def _aw_loop(self):
        while True:
            aw = await self.aw.recv()
            self.aw_pending.append((self.cycle(), aw))
            self.aw_event.set()

    async def _w_loop(self):
        while True:
            beats = []
            while True:
                w = await self.w.recv()
                beats.append(w)
                if int(w.wlast):
                    break
            while not self.aw_pending:
                self.aw_event.clear()
                await self.aw_event.wait()
            cyc, aw = self.aw_pending.pop(0)
            addr = int(aw.awaddr)
            self.aw_cycles.append((cyc, int(aw.awid), addr))
            length = int(aw.awlen)
            self._check_burst("write", addr, length, int(aw.awsize), int(aw.awburst))
            if len(beats) != length + 1:
                self._err(f"write burst addr {addr:#x}: {len(beats)} W beats for AWLEN "
                          f"{length} (WLAST misplaced)")
            data = b""
            strb = 0
            for k, w in enumerate(beats):
                data += int(w.wdata).to_bytes(BEAT_BYTES, "little")
                strb |= int(w.wstrb) << (BEAT_BYTES * k)
            poison = bool(int(aw.awuser) & 1) if hasattr(aw, "awuser") else False
            self._seq += 1
            self.b_pending.append(_Write(self._seq, int(aw.awid), addr, data, strb,
                                         self._resp(addr, "write"), poison, cyc,
                                         self._write_due(addr)))
            self.b_event.set()

    def _write_candidates(self):
        if self.write_reorder:
            return self._heads(self.b_pending, lambda wr: wr.awid)
        return self.b_pending[:1]

    async def _b_loop(self):
        while True:
            now = get_sim_time("ps")
            cands = self._write_candidates()
            due = [wr for wr in cands if wr.due_ps <= now]
            if not due:
                await self._wait_due(self.b_pending, self.b_event, cands)
                continue
            if self.b.count():
                await FallingEdge(self.clk)
                continue
            wr = self.rng.choice(due) if self.write_reorder else due[0]
            self.b_pending.remove(wr)
            # the write becomes visible with its B, not before
            self.store.write(wr.addr, wr.data, wr.strb)
            self.write_log.append((wr.addr, wr.poison))
            self.writes += 1
            self.b_order.append((wr.seq, wr.awid))
            self.ap.write(MemMsg(self.port, "write", wr.aw_cycle, wr.awid, wr.addr,
                                 data=wr.data, strb=wr.strb, resp=wr.resp, poison=wr.poison))
            self.b.send_nowait(AxiBTransaction(bid=wr.awid, bresp=wr.resp))
            self.progress()
            await FallingEdge(self.clk)

    # -- backpressure ----------------------------------------------------------------------
    async def _bp_loop(self):
        """Every few cycles, pause each channel at random (ready low or valid gaps)."""
        # align to a falling edge so that a change is seen at the next rising edge
        now = get_sim_time("ps")
        phase = now % self.period_ps
        await Timer(((self.period_ps // 2) - phase) % self.period_ps or self.period_ps, "ps")
        while True:
            for ch in self.channels:
                ch.pause = self.rng.random() < self.bp_prob
            await Timer(self.period_ps * self.rng.randint(1, self.bp_run_max), "ps")
