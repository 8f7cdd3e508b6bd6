"""wbb_read_before_b: a read of a line whose write-back still waits for memory's B returns the
new data, before that B (doc/units/memory_interface.rst, Write-back buffer and Ordering and
Stalls: from the moment a write is accepted, a later read of the line sees its data).

The memory agent (dv/agents/mem/mem_agent.py) makes a write visible in its store only in the
cycle it offers the write's B, never earlier: a read answered from memory alone before that B
returns the old contents. Here B comes WRITE_LATENCY (400) cycles after the last W beat and
reads take READ_LATENCY (100) cycles, so every read below is answered well before the B.

Variants, each on a fresh line, each read issued once the write's request has been answered
(PUT_ACK, or COMP for a PutV):

- full: the first MESI-class port stores the whole line (GetM), replaces it (PutM) and reads
  it back (GetS);
- other: the same write, then another port reads the line (GetS, or GetV on an RC port);
- twice: two stores and PutMs of one line back to back (the second PutM before the first
  write's B), then a read: the newest data (writes of one line in acceptance order, the
  newest entry answers);
- partial (only where an RC port exists): the RC port stores 8 bytes of a line and releases
  them (PutV with 8 byte enables), drops its copy (acquire) and reads the line: the 8 bytes
  over memory's line (the overlay of buffered bytes).

Checked: each read's data equals the test's expected line (its own stores over the initial
pattern) and is not poisoned; when the DATA completes at the client, memory's store still
holds the line's old contents (the read was answered before the B) and no write of the line
has become visible; once memory is quiet (every B given) the store holds the new line.
Every message and memory write is checked by the scoreboard. The faults caught: a read
answered from memory without the buffered bytes (old data), an older buffer entry answering,
a read held until the B (fails the "before the B" check), poison on a beat made of buffered
bytes.

Cycles: about 5,000 in either configuration.
"""

import pyuvm

from dv.agents.mem.mem_agent import wait_quiet
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 6101
LINE = 64
REGION = 0x6_1000_0000
READ_LATENCY = 100
WRITE_LATENCY = 400


@pyuvm.test()
class WbbReadBeforeB(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.watchdog_cycles = 20000

    def ports(self):
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        rc = [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)]
        return mesi, rc

    def visible_writes(self, line):
        return sum(1 for m in self.env.mem for a, _ in m.write_log if a == line)

    async def body(self):
        for m in self.env.mem:
            m.set_read_timing(latency=READ_LATENCY)
            m.set_write_timing(latency=WRITE_LATENCY)
        await self.cycles(50)
        mesi, rc = self.ports()
        w = mesi[0]
        other = next(p for p in range(self.cfg.n_ccp) if p != w)
        k = 0
        for variant in ("full", "other", "twice") + (("partial",) if rc else ()):
            line = REGION + k * 7 * LINE
            k += 1
            await self.one(variant, line, w, other, rc[0] if rc else None)

    async def one(self, variant, line, w, other, rcp):
        old = self.env.store.line(line)
        exp = bytearray(old)
        if variant == "partial":
            rcache = self.env.ccp[rcp].cache
            data = bytes((0x5A + 3 * i) & 0xFF for i in range(8))
            await rcache.write(line + 24, data)
            exp[24:32] = data
            await rcache.release()
            await rcache.acquire()
            reader = rcache
        else:
            wc = self.env.ccp[w].cache
            rounds = 2 if variant == "twice" else 1
            for r in range(rounds):
                data = bytes((0x11 * (r + 1) + i + len(variant)) & 0xFF for i in range(LINE))
                await wc.write(line, data)
                exp[:] = data
                await wc.evict(line)
            reader = wc if variant in ("full", "twice") else self.env.ccp[other].cache
            if reader.rc:
                await reader.acquire()
        n_vis = self.visible_writes(line)
        got, poison = await reader.read(line)
        mem_now = self.env.store.line(line)
        self.check(got == bytes(exp) and not poison,
                   f"{variant}: port {reader.port} read line {line:#x} while its write waited "
                   f"for B: {got.hex()} poisoned {poison}, expected {bytes(exp).hex()}")
        self.check(mem_now == old and self.visible_writes(line) == n_vis == 0,
                   f"{variant}: line {line:#x}: memory's B had already come when the read "
                   f"completed (the read was not answered before the B; {n_vis} writes "
                   f"visible at the read's issue)")
        self.logger.info(f"{variant}: line {line:#x} read by port {reader.port} at cycle "
                         f"{self.env.engine.cycle}, memory still old: {mem_now == old}")
        self.check(await wait_quiet(self.env.mem, self.env.dut.clk),
                   f"{variant}: memory agents still busy after 200,000 cycles")
        got_mem = self.env.store.line(line)
        self.check(got_mem == bytes(exp), f"{variant}: memory line {line:#x} after the B: "
                                          f"{got_mem.hex()}, expected {bytes(exp).hex()}")
        for p in range(self.cfg.n_ccp):
            await self.env.ccp[p].cache.evict(line)
