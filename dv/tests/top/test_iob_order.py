"""iob_order: AXI4 ordering on the I/O ports (doc/units/iobridge.rst, Ordering): responses of
one ID in request order, different IDs out of order, many bursts outstanding.

Memory: read latency spread (100 to 400 cycles per burst) and reordered R of different
ARIDs, so line requests complete out of order. Per I/O port, rounds of reads issued at once,
without waiting: IDS IDs x PER_ID bursts each, every burst to its own lines (1 to 3 lines,
INCR, full bus width), each line written first with bytes that name it, so that a burst's
data names the burst it belongs to. Then the same for writes (their data checked by
reading back).

Checks: every read's beats carry its own lines' data (a same-ID response out of order
would carry another burst's data: IopRaw matches responses to the oldest burst of their
ID); the completion order per ID equals the issue order; and at least one burst completes
before an older burst of another ID (out-of-order completion across IDs, counted and
printed; none at all fails the test: the page says no ID waits for another's memory
latency).
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.model.ehn_iob_model import BURST_INCR
from dv.tests.top.ehn_iob import IobTest, check_read

SEED = 4901
REGION = 0x7_2000_0000
IDS = 8
PER_ID = 4
ROUNDS = {"edge-pair": 4, "soc-cluster": 2}


@pyuvm.test()
class IobOrder(IobTest):
    SEED = SEED
    RAW = True

    async def body(self):
        for m in self.env.mem:
            m.set_read_timing(latency=100, spread=300, reorder=True)
        rng = random.Random(self.cfg.seed)
        img = self.image()
        db = self.data_bytes
        size = db.bit_length() - 1
        self.overtakes = 0
        line = REGION
        for rnd in range(ROUNDS.get(self.cfg.name, 2)):
            for iop, master in enumerate(self.env.iop):
                jobs = []
                for b in range(IDS * PER_ID):
                    nlines = rng.randint(1, 3)
                    if line % 4096 + nlines * 64 > 4096:
                        # an INCR burst may not cross a 4 KiB boundary (AXI4): next page
                        line += 4096 - line % 4096
                    addr = line
                    line += nlines * 64
                    length = nlines * 64 // db
                    jobs.append((b % IDS, addr, length))
                # label every line through the port first (one write per burst)
                tasks = []
                for awid, addr, length in jobs:
                    beats = [rng.getrandbits(8 * db) for _ in range(length)]
                    strbs = [(1 << db) - 1] * length
                    img.write(addr, length, size, BURST_INCR, beats, strbs, db)
                    tasks.append(cocotb.start_soon(
                        master.write(awid, addr, length, size, BURST_INCR, beats, strbs)))
                await Combine(*tasks)
                for t in tasks:
                    self.check(t.result() == 0, f"I/O port {iop}: BRESP {t.result()}")
                self.order_check(master, "B", iop)
                tasks = [cocotb.start_soon(master.read(arid, addr, length, size, BURST_INCR))
                         for arid, addr, length in jobs]
                await Combine(*tasks)
                for (arid, addr, length), t in zip(jobs, tasks):
                    check_read(self, f"I/O port {iop} round {rnd} ID {arid} read {addr:#x}",
                               img, BURST_INCR, length, size, addr, t.result(), 0)
                self.order_check(master, "R", iop)
        self.logger.info(f"{self.overtakes} bursts completed before an older burst of "
                         f"another ID")
        self.check(self.overtakes > 0, "no burst ever completed before an older burst of "
                                       "another ID: IDs are not out of order")

    def order_check(self, master, kind, iop):
        done = [(aid, seq) for k, aid, seq in master.order if k == kind]
        master.order.clear()
        last = {}
        for aid, seq in done:
            if seq < last.get(aid, 0):
                self.check(False, f"I/O port {iop}: {kind} of ID {aid} out of request order")
            last[aid] = seq
        for i, (aid, seq) in enumerate(done):
            if any(s > seq and a != aid for a, s in done[:i]):
                self.overtakes += 1
