"""iob_random: random INCR bursts on every I/O port through cocotbext-axi's AxiMaster
(doc/units/iobridge.rst: read-once and write-unique flows, narrow transfers, unaligned
starts, bursts crossing lines split into line pieces).

Per I/O port, THREADS concurrent threads, each with its own AXI ID and its own 16 KiB
region (no two threads share a line). Each thread makes OPS operations: a write of 1 to 300
random bytes at a random start with a random transfer size (AxiMaster makes the bursts,
INCR, strobes on the written bytes), then a read of a random range that overlaps it, or a
read of a random range of the region; every read is compared byte for byte with the test's
image of the region (the initial memory pattern and the thread's own writes, in program
order: a read issued after a write's B observes it, doc/units/iobridge.rst, Ordering).
Every response must be OKAY. The scoreboard checks each GetV and PutV at the home (data,
rows GV1 and PV1, memory writes under the byte enables).
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.tests.top.ehn_iob import IobTest

SEED = 4701
REGION = 0x7_0000_0000
THREAD_SPAN = 0x4000
THREADS = 4
OPS = {"edge-pair": 40, "soc-cluster": 12}


@pyuvm.test()
class IobRandom(IobTest):
    SEED = SEED

    async def body(self):
        rng = random.Random(self.cfg.seed)
        img = self.image()
        self.reads = 0
        tasks = []
        for i in range(self.cfg.n_iop):
            for t in range(THREADS):
                base = REGION + (i * THREADS + t) * THREAD_SPAN
                tasks.append(cocotb.start_soon(self.thread(i, t, base, img,
                                                           random.Random(rng.getrandbits(32)))))
        await Combine(*tasks)
        self.logger.info(f"{self.reads} reads compared")

    async def thread(self, iop, tid, base, img, rng):
        master = self.env.iop[iop]
        max_size = (self.data_bytes).bit_length() - 1
        for k in range(OPS.get(self.cfg.name, 12)):
            if rng.random() < 0.6:
                n = rng.randint(1, 300)
                addr = base + rng.randrange(0, THREAD_SPAN - n)
                data = bytes(rng.getrandbits(8) for _ in range(n))
                size = rng.randint(0, max_size)
                res = await master.write(addr, data, awid=tid, size=size)
                self.check(res.resp == 0, f"I/O port {iop} thread {tid} write {k} at "
                                          f"{addr:#x}+{n} size {size}: BRESP {res.resp}")
                img.store(addr, data)
                lo = max(base, addr - rng.randint(0, 64))
                hi = min(base + THREAD_SPAN, addr + n + rng.randint(0, 64))
            else:
                lo = base + rng.randrange(0, THREAD_SPAN - 1)
                hi = min(base + THREAD_SPAN, lo + rng.randint(1, 300))
            size = rng.randint(0, max_size)
            res = await master.read(lo, hi - lo, arid=tid, size=size)
            exp = img.load(lo, hi - lo)
            self.reads += 1
            self.check(res.resp == 0, f"I/O port {iop} thread {tid} read {k} at {lo:#x}+"
                                      f"{hi - lo}: RRESP {res.resp}")
            if bytes(res.data) != exp:
                i = next(j for j in range(len(exp)) if res.data[j] != exp[j])
                self.check(False, f"I/O port {iop} thread {tid} read {k} at {lo:#x}+"
                                  f"{hi - lo} size {size}: byte {lo + i:#x} is "
                                  f"{res.data[i]:#04x}, expected {exp[i]:#04x}")
