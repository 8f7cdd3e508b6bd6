"""write_back: GetM, a store, then PutM (flows "Write-back", rules GM1 and PM1).

Checks: PUT_ACK completes the PutM; the client holds I; memory holds the stored line
(under the strobes) once its B has been sent; the scoreboard checks the AXI write.
"""

import pyuvm

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 1202


@pyuvm.test()
class WriteBack(EhnBaseTest):
    SEED = SEED

    async def body(self):
        line = 0x1_0000_2040
        cache = self.env.ccp[0].cache
        new = bytes(range(0x40, 0x60))
        await cache.write(line + 32, new)
        self.check(cache.line_state(line) == "M", f"state {cache.line_state(line)} after a "
                                                  f"store, expected M")
        await cache.evict(line)
        self.check(cache.line_state(line) == "I", "state after PutM is not I")
        await self.cycles(self.env.mem[0].write_latency + 20)
        exp = line_pattern(self.cfg.seed, line)[:32] + new
        got = self.env.store.line(line)
        self.check(got == exp, f"memory after write-back {got.hex()} expected {exp.hex()}")
        writes = sum(m.writes for m in self.env.mem)
        self.check(writes == 1, f"{writes} memory writes, expected 1")
