"""atomic_alu: every legal operation x size x word position at the top level, against the
reference model's ALU (doc/units/atomic.rst, Operations).

One line per (aop, asize), each in its own snoop-filter set, run concurrently; each line
takes one atomic at every word position of its size in turn (16 for 32 bits, 8 for 64),
from the coherent ports in turn (edge-pair: the MESI-class port 0 and the RC port 1), each at
an address aligned to its size (a misaligned ATOMIC is answered RSPH_ERR at the ingress,
doc/coherent_port.rst, Error response; test atomic_misaligned covers it). Operands: the corner values
(0, 1, all ones, the sign bit alone, the largest positive), the old word itself (CAS match,
equal compares) or random; a CAS swap value random. Checks: every returned old line
(DATA, GRANT_NONE) equals the test's image of the line before the operation, unpoisoned;
the final line read back by a client equals the image after the last operation. The
scoreboard checks rows AT1 to AT3 and every memory write against the same ALU.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_defs import D
from dv.model.ehn_atomic import LEGAL_AOPS, word_bytes
from dv.tests.top.ehn_atomic import ASIZES, LineImage, hexdiff, pick_operand, read_back, word_of
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 5701
REGION = 0x6_0000_0000


@pyuvm.test()
class AtomicAlu(EhnBaseTest):
    SEED = SEED

    async def body(self):
        rng = random.Random(self.cfg.seed)
        self.img = LineImage(self.cfg.seed)
        self.done = 0
        jobs = []
        k = 0
        for aop in LEGAL_AOPS:
            for asize in ASIZES:
                line = REGION + k * 64      # consecutive lines: distinct sets
                sub = random.Random(rng.getrandbits(32))
                jobs.append(cocotb.start_soon(self.one_line(line, aop, asize, sub, k)))
                k += 1
        await Combine(*jobs)
        self.logger.info(f"{self.done} atomics checked on {k} lines")
        self.check(self.done == sum(len(range(0, 64, word_bytes(s))) for s in ASIZES)
                   * len(LEGAL_AOPS), f"only {self.done} atomics completed")

    async def one_line(self, line, aop, asize, rng, k):
        n = word_bytes(asize)
        ports = list(range(self.cfg.n_ccp))
        for i, off in enumerate(range(0, 64, n)):
            addr = line + off
            cache = self.env.ccp[ports[(k + i) % len(ports)]].cache
            before = self.img.get(line)
            opd = pick_operand(rng, word_of(before, addr, asize), 8 * n)
            swap = rng.getrandbits(8 * n)
            res = self.img.apply(addr, aop, asize, opd, swap)
            old, poison, failed = await cache.atomic(addr, aop, asize, opd, swap)
            where = (f"line {line:#x} aop {aop} asize {asize} offset {off} port "
                     f"{cache.port}")
            self.check(not failed, f"{where}: the ATOMIC failed")
            self.check(not poison, f"{where}: old line returned poisoned")
            self.check(old == res.old_line, f"{where}: old line {hexdiff(res.old_line, old)}")
            self.done += 1
        data, poison = await read_back(self.env.ccp[0].cache, line)
        exp = self.img.get(line)
        self.check(not poison and data == exp,
                   f"line {line:#x} aop {aop} asize {asize}: final line "
                   f"{hexdiff(exp, data)}{' poisoned' if poison else ''}")
