"""iob_full_line: full-line I/O writes skip the merge (doc/units/iobridge.rst, Connection in
ehn_top and Write flow: a write that covers every byte of the line is a full-line PutV;
doc/protocol.rst rows PV1 to PV3).

A full-line write leaves no byte of the old line, so the home need not forward and write
the owner's dirty line before the I/O line: with the full-line flag taken, memory receives
the line once, from the I/O write; without it (the page's statement when the flag is not
taken) the owner's line is written first and the I/O bytes over it, two writes. Cases, each
on its own line, on the first I/O port (AxiMaster, 64 aligned bytes, one INCR burst):
- owned: the first MESI-class port holds the line dirty (M), then the full-line write;
- shared: that port holds it clean (a read), then the full-line write;
- idle: no client holds it;
- partial: the owner holds it dirty and the I/O write covers 63 bytes (the control: a
  partial write is merged, so the owner's last byte survives).
Checks: BRESP OKAY; the line read back through the I/O port and by the owner equals the
expected bytes (the I/O bytes, or for partial the merge); for owned, shared and idle, the
memory writes of the line from the I/O write's start to 300 cycles after the first of
them: exactly one, not poisoned (idle and shared make one write with or without the flag:
they are the controls). The scoreboard checks every row, snoop and memory write.
"""

import pyuvm

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_iob import IobTest

SEED = 4821
REGION = 0x7_7000_0000
REPS = 4
SETTLE = 300       # cycles for a write-back-buffer write to reach memory (B at 20)


@pyuvm.test()
class IobFullLine(IobTest):
    SEED = SEED

    async def body(self):
        self.owner = self.env.ccp[next(p for p in range(self.cfg.n_ccp)
                                       if not self.cfg.port_rc(p))]
        self.io = self.env.iop[0]
        self.k = 0
        for rep in range(REPS):
            for name in ("owned", "shared", "idle", "partial"):
                await self.case(f"{name}_{rep}", name)

    async def case(self, name, how):
        line = REGION + self.k * 64
        self.k += 1
        cache = self.owner.cache
        old = bytearray(line_pattern(self.cfg.seed, line))
        if how in ("owned", "partial"):
            mine = bytes((0x40 + self.k + i) & 0xFF for i in range(64))
            await cache.write(line, mine)
            old = bytearray(mine)
        elif how == "shared":
            await cache.read(line)
        io_bytes = bytes((0xA0 + 7 * self.k + 3 * i) & 0xFF for i in range(64))
        n = 63 if how == "partial" else 64
        exp = bytearray(old)
        exp[:n] = io_bytes[:n]
        logs = [len(m.write_log) for m in self.env.mem]
        res = await self.io.write(line, io_bytes[:n])
        self.check(res.resp == 0, f"{name}: BRESP {res.resp}")
        if how != "partial":
            def writes_now():
                return [(a, p) for m, n0 in zip(self.env.mem, logs)
                        for a, p in m.write_log[n0:] if a == line]
            for _ in range(SETTLE // 10):
                if writes_now():
                    break
                await self.cycles(10)
            await self.cycles(SETTLE)     # a second write of the line, if any, by now
            writes = writes_now()
            self.check(len(writes) == 1 and not writes[0][1],
                       f"{name}: {len(writes)} memory writes of {line:#x} for a full-line I/O "
                       f"write (poison {[p for _, p in writes]}), expected one unpoisoned "
                       f"write: the full-line write is merged")
        got = await self.io.read(line, 64)
        self.check(bytes(got.data) == bytes(exp), f"{name}: line read through the I/O port "
                                                  f"{bytes(got.data).hex()}, expected "
                                                  f"{bytes(exp).hex()}")
        data, _ = await cache.read(line)
        self.check(data == bytes(exp), f"{name}: line read by port {cache.port} {data.hex()}, "
                                       f"expected {bytes(exp).hex()}")
        await cache.evict(line)
