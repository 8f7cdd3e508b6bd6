"""read_miss: one GetS to a line no client holds (flow "Read miss", rule GS1).

Checks: DATA with grant E and the line's initial memory pattern; the client holds E; one
memory read of that line; the scoreboard checks the rest (answer kind, grant, ack count).
"""

import pyuvm

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 1101


@pyuvm.test()
class ReadMiss(EhnBaseTest):
    SEED = SEED

    async def body(self):
        line = 0x1_0000_1000
        cache = self.env.ccp[0].cache
        data, poison = await cache.read(line)
        exp = line_pattern(self.cfg.seed, line)
        self.check(data == exp, f"read miss data {data.hex()} expected {exp.hex()}")
        self.check(not poison, "read miss data poisoned")
        self.check(cache.line_state(line) == "E",
                   f"client state {cache.line_state(line)} after a read miss, expected E")
        reads = [a for m in self.env.mem for a in m.ar_cycles]
        self.check(len(reads) == 1 and reads[0][2] == line,
                   f"memory reads {reads}, expected one of line {line:#x}")
