"""atomic_poison: far atomics on poisoned data (doc/units/atomic.rst, Poison).

Cases, from every coherent port in turn, each on its own line:
- a poisoned operand (the WR_DATA beats sent with poison set);
- a memory read error: the memory agent answers the line's read SLVERR (its write OKAY).
Checks: the old line comes back poisoned; nothing is computed: the scoreboard expects the
line written back unchanged with AWUSER poison set (and the memory agent keeps no poison,
so the line's bytes read back unchanged). A clean atomic on a third line between them
returns a clean line.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_atomic import LineImage, hexdiff
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 4601
REGION = 0x6_6000_0000


@pyuvm.test()
class AtomicPoison(EhnBaseTest):
    SEED = SEED
    # the memory read error the test injects is reported MEM_RESP
    END_FAULTS = ("MEM_RESP",)

    async def body(self):
        img = LineImage(self.cfg.seed)
        mem = self.env.mem
        for p in range(self.cfg.n_ccp):
            cache = self.env.ccp[p].cache
            base = REGION + p * 0x1000
            opd_line, err_line, clean_line = base, base + 0x40, base + 0x80
            for m in mem:
                # the read only: an error on the write-back would be retried by the memory
                # interface (doc/units/memory_interface.rst), a second write of the line
                m.inject_error(err_line, err_line + 64, D.AXI_RESP_SLVERR, kinds=("read",))
            old, poison, failed = await cache.atomic(opd_line + 16, D.AOP_ADD, D.ASIZE_64, 1,
                                                     opd_poison=True)
            self.check(not failed and poison,
                       f"port {p}: poisoned operand: old line poisoned {poison}, failed "
                       f"{failed}")
            self.check(old == line_pattern(self.cfg.seed, opd_line),
                       f"port {p}: poisoned operand: old line "
                       f"{hexdiff(line_pattern(self.cfg.seed, opd_line), old)}")
            res = img.apply(clean_line, D.AOP_OR, D.ASIZE_32, 0xF0)
            old, poison, failed = await cache.atomic(clean_line, D.AOP_OR, D.ASIZE_32, 0xF0)
            self.check(not failed and not poison and old == res.old_line,
                       f"port {p}: clean atomic: {hexdiff(res.old_line, old)} poisoned "
                       f"{poison}")
            old, poison, failed = await cache.atomic(err_line + 4, D.AOP_SWAP, D.ASIZE_32, 7)
            self.check(not failed and poison,
                       f"port {p}: memory read error: old line poisoned {poison}, failed "
                       f"{failed}")
