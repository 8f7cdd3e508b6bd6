"""atomic_illegal_aop: an ATOMIC with an operation code 10 to 15 (doc/units/atomic.rst,
Operations and Poison: no operation is applied; the request is to be answered RSPH_ERR, as an
illegal opcode is, doc/coherent_port.rst "Error response").

From every coherent port, one ATOMIC per illegal code (both sizes alternately) to a line of
its own. Checks: each is answered RSPH_ERR (no DATA, no COMP_ACK); the line then reads back
as the initial pattern (nothing written); a legal ADD to the same line afterwards works on
the unchanged line. The scoreboard expects RSPH_ERR for these requests and no memory write.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_atomic import LineImage, hexdiff, read_back
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 4501
REGION = 0x6_5000_0000
ILLEGAL = range(10, 16)


@pyuvm.test()
class AtomicIllegalAop(EhnBaseTest):
    SEED = SEED
    # each illegal operation code is reported CCP_ILLEGAL
    END_FAULTS = ("CCP_ILLEGAL",)

    async def body(self):
        img = LineImage(self.cfg.seed)
        lines = set()
        for p in range(self.cfg.n_ccp):
            self.env.ccp[p].cache.expect_err = lambda line: line in lines
        for p in range(self.cfg.n_ccp):
            cache = self.env.ccp[p].cache
            for i, aop in enumerate(ILLEGAL):
                line = REGION + (p * len(ILLEGAL) + i) * 64
                lines.add(line)
                asize = D.ASIZE_64 if i % 2 else D.ASIZE_32
                old, poison, failed = await cache.atomic(line + 8, aop, asize, 0x1234)
                self.check(failed, f"port {p} aop {aop}: answered DATA (poisoned {poison}), "
                                   f"expected RSPH_ERR")
                data, _ = await read_back(self.env.ccp[0].cache, line)
                exp = line_pattern(self.cfg.seed, line)
                self.check(data == exp, f"port {p} aop {aop}: line changed: "
                                        f"{hexdiff(exp, data)}")
                res = img.apply(line + 8, D.AOP_ADD, D.ASIZE_64, 3)
                old, poison, failed = await cache.atomic(line + 8, D.AOP_ADD, D.ASIZE_64, 3)
                self.check(not failed and not poison and old == res.old_line,
                           f"port {p}: ADD after aop {aop}: {hexdiff(res.old_line, old)}")
