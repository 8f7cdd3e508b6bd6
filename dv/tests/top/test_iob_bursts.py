"""iob_bursts: random bursts of every type, size and strobe pattern on every I/O port, at
the channel level (dv/agents/iop/iop_raw.py), against the model's image and check table
(doc/units/iobridge.rst, Burst handling; dv/model/ehn_iob_model.py).

Per I/O port, THREADS threads, each with its own AXI ID and 8 KiB region. Each operation is
one of:
- a legal write: INCR (1 to 80 beats, unaligned starts), WRAP (2, 4, 8, 16 beats, any
  start in the region aligned to the size) or FIXED of one beat, every transfer size up to
  the data width, per beat all lanes, the beat's lanes or random lanes (lanes outside the
  beat's bytes are ignored by the bridge); 10% of them exclusive (AxLOCK = 1: answered OKAY
  as a normal access);
- a legal read of the same kinds, compared lane by lane with the image on the bytes each
  beat transfers;
- an illegal burst, written or read: reserved burst type, a size above the data width,
  FIXED of more than one beat, WRAP of 3 beats, a WRAP start not aligned to the size, an
  INCR crossing 4 KiB: answered SLVERR (reads: AxLEN + 1 beats of zero data; writes: all
  beats taken), nothing written.
Every write's B must be the check table's answer; the image takes a write's bytes when its
B has arrived (the thread waits for it before its next operation). The scoreboard checks
the home side. Random pauses on all five channels.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.model.ehn_iob_model import BURST_FIXED, BURST_INCR, BURST_WRAP, RESP_OKAY
from dv.tests.top.ehn_iob import (RESP_NAMES, IobTest, check_read, expected_resp,
                                  random_burst, random_strobes)

SEED = 4801
REGION = 0x7_1000_0000
THREAD_SPAN = 0x2000
THREADS = 4
OPS = {"edge-pair": 80, "soc-cluster": 20}


def illegal_burst(rng, base, data_bytes):
    """(burst, length, size, addr) of a burst the check table answers SLVERR."""
    max_size = data_bytes.bit_length() - 1
    kind = rng.randrange(6)
    if kind == 0:
        return 3, rng.randint(1, 4), rng.randint(0, max_size), base + 64
    if kind == 1 and max_size < 7:
        return BURST_INCR, rng.randint(1, 4), max_size + 1, base + 128
    if kind == 2:
        return BURST_FIXED, rng.randint(2, 5), rng.randint(0, max_size), base + 256
    if kind == 3:
        return BURST_WRAP, 3, 2, base + 512
    if kind == 4:
        return BURST_WRAP, 4, 3, base + 1028
    # INCR crossing the 4 KiB boundary inside the region
    return BURST_INCR, 4, 3, base + 0x1000 - 8


@pyuvm.test()
class IobBursts(IobTest):
    SEED = SEED
    # the illegal bursts the test sends are reported IOP_PROTO
    END_FAULTS = ("IOP_PROTO",)
    RAW = True

    def configure(self, cfg):
        super().configure(cfg)
        cfg.backpressure = True

    async def body(self):
        rng = random.Random(self.cfg.seed)
        img = self.image()
        self.counts = {}
        for i, master in enumerate(self.env.iop):
            master.set_pauses(0.2, seed=rng.getrandbits(32))
        tasks = []
        for i in range(self.cfg.n_iop):
            for t in range(THREADS):
                base = REGION + (i * THREADS + t) * THREAD_SPAN
                tasks.append(cocotb.start_soon(
                    self.thread(i, t, base, img, random.Random(rng.getrandbits(32)))))
        await Combine(*tasks)
        self.logger.info("bursts: " + ", ".join(f"{k} {v}" for k, v in
                                                sorted(self.counts.items())))

    def count(self, key):
        self.counts[key] = self.counts.get(key, 0) + 1

    async def thread(self, iop, tid, base, img, rng):
        master = self.env.iop[iop]
        db = self.data_bytes
        for k in range(OPS.get(self.cfg.name, 20)):
            r = rng.random()
            if r < 0.1:
                burst, length, size, addr = illegal_burst(rng, base, db)
            else:
                burst, length, size, addr = random_burst(rng, base, THREAD_SPAN, db)
            exp = expected_resp(self, burst, length, size, addr)
            lock = int(rng.random() < 0.1)
            where = (f"I/O port {iop} ID {tid} op {k}: burst {burst} len {length} size "
                     f"{size} addr {addr:#x} lock {lock}")
            if rng.random() < 0.5:
                beats = [rng.getrandbits(8 * db) for _ in range(length)]
                strbs = random_strobes(rng, addr, length, size, burst, db) \
                    if exp == RESP_OKAY else [(1 << db) - 1] * length
                resp = await master.write(tid, addr, length, size, burst, beats, strbs, lock)
                self.check(resp == exp, f"{where}: BRESP {RESP_NAMES.get(resp, resp)}, "
                                        f"expected {RESP_NAMES[exp]}")
                if exp == RESP_OKAY:
                    img.write(addr, length, size, burst, beats, strbs, db)
                self.count(f"write.{burst}.{RESP_NAMES[exp]}")
            else:
                beats = await master.read(tid, addr, length, size, burst, lock)
                check_read(self, where, img, burst, length, size, addr, beats, exp)
                self.count(f"read.{burst}.{RESP_NAMES[exp]}")
