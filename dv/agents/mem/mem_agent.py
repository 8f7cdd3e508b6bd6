"""Memory agent: an AXI4 slave with a fixed read latency on one memory port.

Built on cocotbext-axi's channel classes (AR, AW and W sinks, R and B sources) with its own
latency queue, because AxiRam serves one burst at a time and has no latency setting:

- AR is accepted every cycle (many reads outstanding). The read data is taken from the store
  at the AR handshake and its first R beat is offered so that, with RREADY high, it
  transfers ``read_latency`` (100) cycles after the AR handshake; bursts follow in AR order
  and their beats are never interleaved with another burst's.
- W data is stored when the burst's last beat arrives (paired with AWs in order); B follows
  ``write_latency`` cycles later.
- Options: random backpressure on all five channels (ready low on AR, AW, W; valid gaps on
  R, B) and injected SLVERR or DECERR for chosen address ranges (inject_error()).
- Checks (test errors): bursts are two beats of 32 bytes, INCR, line aligned
  (doc/integration.rst, requirements on the memory slaves); WLAST on the second beat only.

It publishes one MemMsg per burst on ``ap``: a read at its AR handshake (with the data and
response it will return), a write when its data is stored (with AWUSER[0] as poison).
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import Event, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource, AxiBTransaction,
                                        AxiRSource, AxiRTransaction, AxiWSink)
from pyuvm import uvm_analysis_port, uvm_component

from dv.env.ehn_defs import D
from dv.env.ehn_txn import MemMsg

BEAT_BYTES = D.EHN_BEAT_W // 8
LINE_BYTES = D.EHN_LINE_BYTES


class MemAgent(uvm_component):
    def __init__(self, name, parent, port=0):
        super().__init__(name, parent)
        self.port = port
        self.read_latency = 100
        self.write_latency = 20
        self.errors_ranges = []        # (lo, hi, resp): inject resp for lo <= addr < hi
        self.bp_prob = 0.0             # backpressure: probability that a run pauses
        self.bp_run_max = 4
        self.errors = None
        self.progress = None
        self.cycle = None
        self.reads = 0
        self.writes = 0
        self.ar_cycles = []            # (cycle of the AR handshake, ARID, address)
        self._tasks = []

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def bind(self, scope, clk, period_ps, store, seed, errors, progress, cycle):
        self.clk = clk
        self.period_ps = period_ps
        self.store = store
        self.rng = random.Random(seed)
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

    def inject_error(self, lo, hi, resp):
        self.errors_ranges.append((lo, hi, resp))

    def set_backpressure(self, prob, run_max=4):
        self.bp_prob = prob
        self.bp_run_max = run_max

    def _resp(self, addr):
        for lo, hi, resp in self.errors_ranges:
            if lo <= addr < hi:
                return resp
        return D.AXI_RESP_OKAY

    def _err(self, text):
        self.errors(f"memory port {self.port}: {text}")

    # -- reset ------------------------------------------------------------------------
    def hold_reset(self):
        """Stop, drop everything in flight (contents are kept), drive ready/valid low."""
        for t in self._tasks:
            t.cancel()
        self._tasks = []
        for ch in self.channels:
            ch.assert_reset(True)
            ch.clear()
        self.r_pending = deque()
        self.r_event = Event()
        self.aw_pending = deque()
        self.aw_event = Event()
        self.b_pending = deque()
        self.b_event = Event()

    def release_reset(self):
        for ch in self.channels:
            ch.assert_reset(False)
        for coro in (self._ar_loop(), self._r_loop(), self._aw_loop(), self._w_loop(),
                     self._b_loop()):
            self._tasks.append(cocotb.start_soon(coro))
        if self.bp_prob > 0:
            self._tasks.append(cocotb.start_soon(self._bp_loop()))

    # -- read path ----------------------------------------------------------------------
    def _check_burst(self, kind, addr, length, size, burst):
        if length != 1 or size != 5 or burst != D.AXI_BURST_INCR or addr % LINE_BYTES:
            self._err(f"{kind} burst addr {addr:#x} len {length} size {size} burst {burst}: "
                      f"expected two 32-byte INCR beats, line aligned")

    async def _ar_loop(self):
        while True:
            ar = await self.ar.recv()
            now = get_sim_time("ps")
            cyc = self.cycle()
            addr = int(ar.araddr)
            arid = int(ar.arid)
            length = int(ar.arlen)
            self._check_burst("read", addr, length, int(ar.arsize), int(ar.arburst))
            nbytes = (length + 1) * BEAT_BYTES
            data = self.store.read(addr, nbytes)
            resp = self._resp(addr)
            self.ar_cycles.append((cyc, arid, addr))
            self.reads += 1
            self.ap.write(MemMsg(self.port, "read", cyc, arid, addr, data=data, resp=resp))
            # offered at the falling edge 1.5 cycles before the target edge: the source
            # drives RVALID after the next rising edge, sampled one cycle later
            due = now + int((self.read_latency - 1.5) * self.period_ps)
            self.r_pending.append((due, arid, data, resp, length))
            self.r_event.set()

    async def _r_loop(self):
        while True:
            while not self.r_pending:
                self.r_event.clear()
                await self.r_event.wait()
            due, arid, data, resp, length = self.r_pending.popleft()
            now = get_sim_time("ps")
            if due > now:
                await Timer(due - now, "ps")
            for beat in range(length + 1):
                chunk = data[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
                self.r.send_nowait(AxiRTransaction(
                    rid=arid, rdata=int.from_bytes(chunk, "little"), rresp=resp,
                    rlast=int(beat == length)))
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
            cyc, aw = self.aw_pending.popleft()
            addr = int(aw.awaddr)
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
            self.store.write(addr, data, strb)
            resp = self._resp(addr)
            poison = bool(int(aw.awuser) & 1) if hasattr(aw, "awuser") else False
            self.writes += 1
            self.ap.write(MemMsg(self.port, "write", cyc, int(aw.awid), addr, data=data,
                                 strb=strb, resp=resp, poison=poison))
            due = get_sim_time("ps") + int((self.write_latency - 1.5) * self.period_ps)
            self.b_pending.append((due, int(aw.awid), resp))
            self.b_event.set()

    async def _b_loop(self):
        while True:
            while not self.b_pending:
                self.b_event.clear()
                await self.b_event.wait()
            due, bid, resp = self.b_pending.popleft()
            now = get_sim_time("ps")
            if due > now:
                await Timer(due - now, "ps")
            self.b.send_nowait(AxiBTransaction(bid=bid, bresp=resp))
            self.progress()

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
