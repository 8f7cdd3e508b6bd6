"""read_after_write_back: a read right after a PutM returns the written data.

The memory agent's B latency is set long (400 cycles), so the read arrives while the write
still waits for its B: the data must come from the write-back buffer (doc/architecture.rst,
ordering: from the moment a write is accepted, a later read of the line sees its data).
A second line is read after its B as well.
"""

import pyuvm

from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 1303


@pyuvm.test()
class ReadAfterWriteBack(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.watchdog_cycles = 20000

    async def body(self):
        cache = self.env.ccp[0].cache
        for m in self.env.mem:
            m.write_latency = 400
        lines = (0x1_0000_3000, 0x1_0000_3040)
        vals = {}
        for k, line in enumerate(lines):
            vals[line] = bytes((k * 17 + i) & 0xFF for i in range(64))
            await cache.write(line, vals[line])
            await cache.evict(line)
        # first line: read while its B is still outstanding
        for line in lines:
            data, _ = await cache.read(line)
            self.check(data == vals[line], f"read after write-back of {line:#x}: "
                                           f"{data.hex()} expected {vals[line].hex()}")
            self.check(cache.line_state(line) == "E", "state after the read is not E")
        await self.cycles(450)
        await cache.evict(lines[1])
        data, _ = await cache.read(lines[1])
        self.check(data == vals[lines[1]], f"read after B of {lines[1]:#x}: {data.hex()}")
