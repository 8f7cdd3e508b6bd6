"""A channel-level AXI4 master for one I/O port, on cocotbext-axi's channel classes.

cocotbext-axi's AxiMaster makes INCR bursts from byte ranges (contiguous strobes) and
assembles read data as if every burst were linear. The I/O bridge's tests also need WRAP and
FIXED bursts, sparse and out-of-beat strobes, reserved burst types and sizes, a WLAST that
disagrees with AWLEN, and the raw R beats of each burst, so this master drives the five
channels with AxiAWSource, AxiWSource, AxiBSink, AxiARSource and AxiRSink (the package's
classes; the beats are the caller's).

- ``write(awid, addr, length, size, burst, beats, strbs, lock=0, wlast_at=None)`` queues the
  AW and its W beats in one step (so W follows AW order when several tasks write), returns
  BRESP once the B of that burst arrives; ``wlast_at`` puts WLAST on another beat.
- ``read(arid, addr, length, size, burst, lock=0)`` returns the burst's beats as a list of
  (RDATA, RRESP) once its last beat arrives.
Responses are matched per ID in request order (AXI4: same-ID responses in order). Checked
here: a B or R for an ID with nothing outstanding, RLAST on a beat other than the burst's
last, or missing on its last. ``order`` records (kind, ID, issue sequence) in completion
order, for the ordering tests. ``set_pauses(prob)`` pauses valid on AR, AW and W and ready
on R and B at random.
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import Event
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSource, AxiARTransaction, AxiAWSource,
                                        AxiAWTransaction, AxiBSink, AxiRSink, AxiWSource,
                                        AxiWTransaction)


class _Pending:
    def __init__(self, seq, length):
        self.seq = seq
        self.length = length
        self.beats = []
        self.resp = None
        self.done = Event()


class IopRaw:
    def __init__(self, scope, clk, port, errors, progress):
        bus = AxiBus.from_prefix(scope, "iop")
        self.port = port
        self.errors = errors
        self.progress = progress
        self.aw = AxiAWSource(bus.write.aw, clk)
        self.w = AxiWSource(bus.write.w, clk)
        self.b = AxiBSink(bus.write.b, clk)
        self.ar = AxiARSource(bus.read.ar, clk)
        self.r = AxiRSink(bus.read.r, clk)
        for ch in (self.aw, self.w, self.b, self.ar, self.r):
            ch.log.setLevel("WARNING")
        self.wr_q = {}
        self.rd_q = {}
        self.seq = 0
        self.order = []
        self.outstanding = 0
        cocotb.start_soon(self._b_loop())
        cocotb.start_soon(self._r_loop())

    def _err(self, text):
        self.errors(f"I/O port {self.port} master: {text}")

    def set_pauses(self, prob, seed=1):
        rng = random.Random(seed)

        def gen():
            while True:
                yield rng.random() < prob
        for ch in (self.aw, self.w, self.ar, self.b, self.r):
            ch.set_pause_generator(gen())

    async def write(self, awid, addr, length, size, burst, beats, strbs, lock=0,
                    wlast_at=None):
        self.seq += 1
        pend = _Pending(self.seq, length)
        self.wr_q.setdefault(awid, deque()).append(pend)
        self.outstanding += 1
        last = length - 1 if wlast_at is None else wlast_at
        self.aw.send_nowait(AxiAWTransaction(awid=awid, awaddr=addr, awlen=length - 1,
                                             awsize=size, awburst=burst, awlock=lock))
        for i, (data, strb) in enumerate(zip(beats, strbs)):
            self.w.send_nowait(AxiWTransaction(wdata=data, wstrb=strb, wlast=int(i == last)))
        await pend.done.wait()
        return pend.resp

    async def read(self, arid, addr, length, size, burst, lock=0):
        self.seq += 1
        pend = _Pending(self.seq, length)
        self.rd_q.setdefault(arid, deque()).append(pend)
        self.outstanding += 1
        self.ar.send_nowait(AxiARTransaction(arid=arid, araddr=addr, arlen=length - 1,
                                             arsize=size, arburst=burst, arlock=lock))
        await pend.done.wait()
        return pend.beats

    async def _b_loop(self):
        while True:
            b = await self.b.recv()
            bid = int(b.bid)
            q = self.wr_q.get(bid)
            if not q:
                self._err(f"B for ID {bid} with no write outstanding")
                continue
            pend = q.popleft()
            pend.resp = int(b.bresp)
            self.order.append(("B", bid, pend.seq))
            self.outstanding -= 1
            self.progress()
            pend.done.set()

    async def _r_loop(self):
        while True:
            r = await self.r.recv()
            rid = int(r.rid)
            q = self.rd_q.get(rid)
            if not q:
                self._err(f"R beat for ID {rid} with no read outstanding")
                continue
            pend = q[0]
            pend.beats.append((int(r.rdata), int(r.rresp)))
            last = len(pend.beats) == pend.length
            if bool(int(r.rlast)) != last:
                self._err(f"ID {rid} read {pend.seq}: RLAST {int(r.rlast)} on beat "
                          f"{len(pend.beats)} of {pend.length}")
            if last:
                q.popleft()
                self.order.append(("R", rid, pend.seq))
                self.outstanding -= 1
                self.progress()
                pend.done.set()
