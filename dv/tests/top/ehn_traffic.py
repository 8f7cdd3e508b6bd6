"""Random reads, stores and replacements from every coherent port, with a data shadow.

Restrictions while snoops and back-invalidation are not built (doc/test_plan.rst):
each port uses its own lines, never another port's, so no request needs a snoop; and the
lines of all ports together put at most one line in any snoop-filter set, taking the set
index as the low log2(SF_SETS) bits of the line address (the specification does not fix the
index function), so no set overflows its SF_WAYS ways.

Expected values are independent of the design: a line's value is its initial pattern
(ehn_mem_pattern.line_pattern) changed by the stores the test made, kept in ``shadow``.
Every load is compared with the shadow; after flush() every touched line in memory is.
"""

import random

import cocotb
from cocotb.triggers import Combine

from dv.env.ehn_mem_pattern import line_pattern

LINE = 64


class EhnTraffic:
    def __init__(self, test, seed, lines_per_port=8, region=1 << 32, set_base=0,
                 threads=4):
        self.test = test
        self.env = test.env
        self.cfg = test.env.cfg
        self.rng = random.Random(seed)
        self.threads = threads
        self.shadow = {}
        self.lines = {}
        sets = self.cfg.sf_sets
        n = self.cfg.n_ccp
        if (set_base + n * lines_per_port) > sets:
            raise ValueError("more lines than snoop-filter sets")
        for p in range(n):
            self.lines[p] = [region + (set_base + p * lines_per_port + j) * LINE
                             for j in range(lines_per_port)]
        self.ops = 0
        self.loads_checked = 0
        self.tasks = []

    def value(self, line):
        v = self.shadow.get(line)
        if v is None:
            v = bytearray(line_pattern(self.cfg.seed, line))
            self.shadow[line] = v
        return v

    async def load(self, port, line):
        cache = self.env.ccp[port].cache
        data, poison = await cache.read(line)
        exp = bytes(self.value(line))
        self.loads_checked += 1
        self.test.check(not poison, f"port {port} load of line {line:#x}: poisoned data")
        self.test.check(data == exp, f"port {port} load of line {line:#x}: got {data.hex()} "
                                     f"expected {exp.hex()}")
        return data

    async def store(self, port, line, off, data):
        await self.env.ccp[port].cache.write(line + off, data)
        self.value(line)[off:off + len(data)] = data

    async def evict(self, port, line):
        await self.env.ccp[port].cache.evict(line)

    async def _thread(self, port, lines, n_ops, rng):
        cache = self.env.ccp[port].cache
        for _ in range(n_ops):
            line = rng.choice(lines)
            r = rng.random()
            if r < 0.4:
                await self.load(port, line)
            elif r < 0.8:
                off = rng.randrange(0, LINE, 8)
                size = rng.choice((8, 16, 32)) if off % 32 == 0 else 8
                size = min(size, LINE - off)
                await self.store(port, line, off, bytes(rng.getrandbits(8)
                                                        for _ in range(size)))
            elif cache.rc and r < 0.9:
                await cache.release()
            else:
                await self.evict(port, line)
            self.ops += 1

    async def run(self, n_ops_per_port, ports=None):
        tasks = []
        ports = range(self.cfg.n_ccp) if ports is None else ports
        for p in ports:
            lines = self.lines[p]
            for t in range(self.threads):
                mine = lines[t::self.threads]
                if mine:
                    rng = random.Random(self.rng.getrandbits(32))
                    tasks.append(cocotb.start_soon(
                        self._thread(p, mine, n_ops_per_port // self.threads, rng)))
        self.tasks = tasks
        await Combine(*tasks)

    def cancel(self):
        """Stop the traffic threads (at a reset)."""
        for t in self.tasks:
            t.cancel()
        self.tasks = []

    async def flush(self, ports=None):
        """Write every line back (replacement or PutV) so memory holds the values."""
        ports = range(self.cfg.n_ccp) if ports is None else ports
        tasks = []
        for p in ports:
            cache = self.env.ccp[p].cache
            for line in self.lines[p]:
                tasks.append(cocotb.start_soon(cache.evict(line)))
        if tasks:
            await Combine(*tasks)

    def check_memory(self, ports=None):
        ports = range(self.cfg.n_ccp) if ports is None else ports
        bad = 0
        for p in ports:
            for line in self.lines[p]:
                if line in self.shadow:
                    got = self.env.store.line(line)
                    if got != bytes(self.shadow[line]):
                        bad += 1
                        self.test.check(False, f"memory line {line:#x} (port {p}) holds "
                                               f"{got.hex()}, expected "
                                               f"{bytes(self.shadow[line]).hex()}")
        return bad
