"""Random reads, stores and replacements from every coherent port on one small shared pool of
lines: heavy sharing and ownership migration, with the answers checked from the test's own
values (and by the scoreboard at every grant).

Pool: ``n_lines`` consecutive lines, at most SF_WAYS of them, so that the pool fits in the
snoop filter's ways of any one set whatever the set index function; with the set index taken
as the low log2(SF_SETS) bits of the line address the lines fall in distinct sets as well.
Or a list of lines the caller gives, of any size (the many-line tests: a pool far larger
than the filter, so that lookups evict).

Values: each line is cut into N_CCP slices of 64 / N_CCP bytes; port q stores only to its
own slice, each store writing the whole slice with a value that names (q, line, sequence
number) (a hash of them and the seed; sequence 0 is the line's initial memory pattern).
Then, independent of the design:
- a load by port p returns in its own slice the last value p stored there;
- every other slice holds a value its port stored (or the initial one), never one older
  than the value p last saw there (coherence order of that slice), never one newer than
  the last store that port has made;
- after flush() every line in memory is the concatenation of each port's last slice value.
Per port the lines are split among its threads, so one line's stores of one port are in
program order. An RC port (GetV, PutV) acquires before half of its loads and releases after
half of its stores; its loads see values no older than those it saw before.
"""

import hashlib
import random

import cocotb
from cocotb.triggers import Combine

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

LINE = 64


class EhnShareTraffic:
    def __init__(self, test, seed, n_lines, region=0x2_0000_0000, threads=2, lines=None):
        """n_lines consecutive lines from region, or the given list of line addresses
        (lines: a pool larger than the snoop filter, which evicts)."""
        self.test = test
        self.env = test.env
        self.cfg = test.env.cfg
        self.rng = random.Random(seed)
        self.threads = threads
        n = self.cfg.n_ccp
        if lines is None and n_lines > self.cfg.sf_ways:
            raise ValueError(f"pool of {n_lines} lines exceeds SF_WAYS {self.cfg.sf_ways}")
        if LINE % n or LINE // n < 4:
            raise ValueError(f"{n} ports do not cut a line into slices of 4 bytes or more")
        self.width = LINE // n
        self.lines = (list(lines) if lines is not None
                      else [region + j * LINE for j in range(n_lines)])
        self.last = {}          # (port, line) -> last sequence number stored
        self.seen = {}          # (reader, line, writer) -> last sequence number seen
        self.codes = {}         # (writer, line) -> {slice bytes: sequence number}
        self.ops = 0
        self.loads_checked = 0
        self.count = {"load": 0, "store": 0, "evict": 0, "release": 0, "acquire": 0}

    # -- values ---------------------------------------------------------------------------
    def slice_value(self, port, line, seq):
        if seq == 0:
            lo = port * self.width
            return line_pattern(self.cfg.seed, line)[lo:lo + self.width]
        return hashlib.blake2b(f"{self.cfg.seed}:{port}:{line:x}:{seq}".encode(),
                               digest_size=self.width).digest()

    def _codes(self, writer, line):
        codes = self.codes.get((writer, line))
        if codes is None:
            codes = {self.slice_value(writer, line, 0): 0}
            self.codes[(writer, line)] = codes
        return codes

    def _decode(self, writer, line, data):
        codes = self._codes(writer, line)
        lo = writer * self.width
        return codes.get(bytes(data[lo:lo + self.width]))

    def expected_line(self, line):
        return b"".join(self.slice_value(q, line, self.last.get((q, line), 0))
                        for q in range(self.cfg.n_ccp))

    # -- operations -----------------------------------------------------------------------
    async def load(self, port, line):
        cache = self.env.ccp[port].cache
        data, poison = await cache.read(line)
        self.count["load"] += 1
        self.loads_checked += 1
        self.test.check(not poison, f"port {port} load of line {line:#x}: poisoned data")
        for q in range(self.cfg.n_ccp):
            seq = self._decode(q, line, data)
            where = f"port {port} load of line {line:#x} at cycle {self.env.engine.cycle}"
            if seq is None:
                self.test.check(False, f"{where}: slice of port {q} holds "
                                       f"{data[q * self.width:(q + 1) * self.width].hex()}, "
                                       f"a value port {q} never stored")
                continue
            mine = self.last.get((q, line), 0)
            if q == port:
                self.test.check(seq == mine, f"{where}: own slice holds store {seq}, the "
                                             f"last store was {mine}")
                continue
            key = (port, line, q)
            before = self.seen.get(key, 0)
            self.test.check(seq >= before, f"{where}: slice of port {q} went back from "
                                           f"store {before} to store {seq}")
            self.test.check(seq <= mine, f"{where}: slice of port {q} holds store {seq}, "
                                         f"port {q} has made only {mine}")
            self.seen[key] = max(before, seq)
        return data

    async def store(self, port, line):
        seq = self.last.get((port, line), 0) + 1
        value = self.slice_value(port, line, seq)
        self._codes(port, line)[value] = seq
        await self.env.ccp[port].cache.write(line + port * self.width, value)
        # the store has landed in the client's copy: from now on it may be seen
        self.last[(port, line)] = seq
        self.count["store"] += 1

    async def _thread(self, port, lines, n_ops, rng):
        cache = self.env.ccp[port].cache
        for _ in range(n_ops):
            line = rng.choice(lines)
            r = rng.random()
            if r < 0.42:
                if cache.rc and rng.random() < 0.5:
                    await cache.acquire()
                    self.count["acquire"] += 1
                await self.load(port, line)
            elif r < 0.84:
                await self.store(port, line)
                if cache.rc and rng.random() < 0.5:
                    await cache.release()
                    self.count["release"] += 1
            else:
                await cache.evict(line)
                self.count["evict"] += 1
            self.ops += 1

    async def run(self, n_ops_per_port):
        tasks = []
        for p in range(self.cfg.n_ccp):
            for t in range(self.threads):
                mine = self.lines[t::self.threads]
                if mine:
                    rng = random.Random(self.rng.getrandbits(32))
                    tasks.append(cocotb.start_soon(
                        self._thread(p, mine, n_ops_per_port // self.threads, rng)))
        await Combine(*tasks)

    async def flush(self):
        """Every port gives every pool line up (PutS/PutE/PutM/PutO, or PutV)."""
        tasks = [cocotb.start_soon(self.env.ccp[p].cache.evict(line))
                 for p in range(self.cfg.n_ccp) for line in self.lines]
        await Combine(*tasks)

    def check_memory(self):
        bad = 0
        for line in self.lines:
            exp = self.expected_line(line)
            got = self.env.store.line(line)
            if got != exp:
                bad += 1
                self.test.check(False, f"memory line {line:#x} holds {got.hex()}, expected "
                                       f"{exp.hex()}")
        return bad

    def summary(self):
        counts = ", ".join(f"{k} {v}" for k, v in self.count.items())
        return f"{self.ops} operations ({counts}), {self.loads_checked} loads checked"


class EhnShareTest(EhnBaseTest):
    """The sharing test body; a test file names its SEED and directory mode (PROTO)."""

    PROTO = D.PROTO_MESI
    OPS_TOTAL = 2400    # operations over all ports: 1200 per port in edge-pair, 300 in soc-cluster

    def configure(self, cfg):
        cfg.proto = self.PROTO
        cfg.backpressure = True

    async def body(self):
        n_lines = min(8, self.cfg.sf_ways)
        traffic = EhnShareTraffic(self, self.cfg.seed, n_lines)
        await traffic.run(self.OPS_TOTAL // self.cfg.n_ccp)
        await traffic.flush()
        await self.drain()
        traffic.check_memory()
        self.logger.info(traffic.summary())
        self.check(traffic.loads_checked > 0, "no load was checked")
