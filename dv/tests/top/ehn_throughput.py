"""Bandwidth benchmarks: read-miss streams and write-back streams from every coherent port.

Shared body of read_miss_throughput, read_miss_throughput_random and write_back_throughput.
The requirements' figure (Performance targets: read-miss streams from all ports against a
100-cycle memory model sustain at least 0.9 lines per cycle) is stated for soc-cluster; the
tests are written for any configuration and print the same METRIC line in each.

Lines. Every port streams its own lines, distinct from all others, so no request needs a
snoop and every read is a miss. The lines are consecutive line addresses from a base aligned
to SF_SETS lines, so with the snoop filter's set index (the low log2(SF_SETS) bits of the
line address, doc/units/snoop_filter.rst) no set holds more than SF_WAYS - 1 of them: the
footprint stays within the snoop filter, so no back-invalidation is needed (none was built
when the test was written). The memory port of a line is the memory interface's address
interleave, the XOR fold of the line address (doc/units/memory_interface.rst, "Address
interleave", in ``mem_port_of``). In the order
"alternate" the k-th line of port p goes to memory port (p + k) mod N_MEM; in the order
"random" each port's lines are shuffled (fixed seed), so both memory streams often carry
lines for the same client at once.

Footprint "evict" (read_miss_throughput_evict): the same streams, but every port's lines lie
in a few snoop-filter sets, EVICT_SETS of them (one set per SF_WAYS x EVICT_SHARE lines of the
MESI-class ports, at most 8), spread over the set index so that their low bits (the bank of
a one-port store, doc/units/snoop_filter.rst, Storage) differ. The ways of those sets hold at
most one line in EVICT_SHARE of the lines that allocate, so nearly every GetS miss meets a
full set and evicts a line another port holds in E (doc/protocol.rst, Back-invalidation); a
GetV of a release-consistency port allocates no way (row GV1). Checked besides the rate: the
scoreboard model applied at least sum over the sets of (allocating lines of the set -
SF_WAYS) back-invalidations (the client agents never give a line up on their own).

Reads (GetS, GetV on a release-consistency port): each port queues all its reads at once;
the client agent holds them until it has a free txnid (64 per port, ordering rules of
doc/coherent_port.rst), so every port keeps as many requests outstanding as the home takes.
Memory: the agents' fixed 100-cycle read latency, whole bursts in order, no backpressure.
Rate: the cycles of the DATA lines' last beats at all ports, sorted; the window runs from
the delivery of the first tenth of the lines to that of the last tenth (ramp-up and drain
excluded); the rate is the lines delivered in the window divided by its length in cycles.
Every DATA is checked against the initial pattern and by the scoreboard.

Write-backs (PutM, PutV on a release-consistency port): first every port takes all its lines
dirty (a full-line store each: GetM, or GetV and a store), then, after the home is quiet, every
port queues the replacement of all its lines at once (the client agent keeps at most
CCP_WD_SLOTS writes with data outstanding per port, rule 5). Memory: B 100 cycles after the
last W beat. Rate: as for reads, on the cycles of the AW handshakes of the lines' writes at
all memory ports. Memory is checked line by line after the last B.

Pass: the scoreboard and every data check; in soc-cluster also the target. Any other
configuration prints its figure against the same target without failing on it: the
requirement names soc-cluster, and edge-pair's single memory port carries at most 0.5
lines per cycle on R or W (one 32-byte beat per cycle).
"""

import random

import cocotb
from cocotb.triggers import Combine

from dv.agents.mem.mem_agent import wait_quiet
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

LINE = 64
TARGET = 0.9
TARGET_CONFIG = "soc-cluster"
LINES_PER_PORT = {"edge-pair": 96, "soc-cluster": 128}
REGION = 0x2_0000_0000
EVICT_SHARE = 8      # allocating lines per way of the evict footprint's sets
EVICT_MAX_SETS = 8


def mem_port_of(line_index, n_mem):
    """Memory port of a line (doc/units/memory_interface.rst, Address interleave): the XOR
    fold of the line address in groups of MEM_SEL_W bits; port 0 when N_MEM is 1."""
    if n_mem <= 1:
        return 0
    sel_w = n_mem.bit_length() - 1
    port = 0
    while line_index:
        port ^= line_index & (n_mem - 1)
        line_index >>= sel_w
    return port


def steady_rate(cycles):
    """Lines per cycle between the first and the last tenth of the deliveries."""
    cycles = sorted(cycles)
    n = len(cycles)
    lo = n // 10
    hi = n - 1 - n // 10
    if hi <= lo or cycles[hi] == cycles[lo]:
        return None, 0, 0
    return (hi - lo) / (cycles[hi] - cycles[lo]), cycles[lo], cycles[hi]


class EhnThroughputTest(EhnBaseTest):
    METRIC = ""
    KIND = "read"          # "read" or "write"
    ORDER = "alternate"    # "alternate" or "random"
    FOOTPRINT = "filter"   # "filter" (within the snoop filter) or "evict" (a few full sets)

    def configure(self, cfg):
        cfg.backpressure = False

    # -- lines ------------------------------------------------------------------------
    def evict_sets(self):
        """Set indices of the evict footprint: few, with distinct low bits."""
        cfg = self.cfg
        per_port = LINES_PER_PORT.get(cfg.name, 64)
        alloc = per_port * sum(1 for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        n = max(1, min(EVICT_MAX_SETS, alloc // (EVICT_SHARE * cfg.sf_ways)))
        return [(k * (cfg.sf_sets // n) + k) % cfg.sf_sets for k in range(n)]

    def candidates(self):
        """Line indices of the footprint, in address order from REGION."""
        base = REGION >> 6
        if self.FOOTPRINT == "filter":
            idx = base
            while True:
                yield idx
                idx += 1
        sets = self.evict_sets()
        t = base // self.cfg.sf_sets
        while True:
            for s in sets:
                yield t * self.cfg.sf_sets + s
            t += 1

    def port_lines(self):
        cfg = self.cfg
        n_mem = cfg.n_mem
        per_port = LINES_PER_PORT.get(cfg.name, 64)
        total = per_port * cfg.n_ccp
        if self.FOOTPRINT == "filter" and total > cfg.sf_sets * (cfg.sf_ways - 1):
            raise ValueError("footprint larger than the snoop filter without back-invalidation")
        pools = {m: [] for m in range(n_mem)}
        gen = self.candidates()
        while any(len(pools[m]) < total // n_mem + cfg.n_ccp for m in pools):
            idx = next(gen)
            pools[mem_port_of(idx, n_mem)].append(idx)
        lines = {}
        for p in range(cfg.n_ccp):
            lines[p] = [pools[(p + k) % n_mem].pop(0) * LINE for k in range(per_port)]
        if self.ORDER == "random":
            rng = random.Random(self.cfg.seed)
            for p in lines:
                rng.shuffle(lines[p])
        sets = {}
        alloc = {}
        for p, ls in lines.items():
            for ln in ls:
                s = (ln >> 6) % cfg.sf_sets
                sets[s] = sets.get(s, 0) + 1
                if not cfg.port_rc(p):
                    alloc[s] = alloc.get(s, 0) + 1
        if self.FOOTPRINT == "evict":
            if set(sets) != set(self.evict_sets()):
                raise ValueError("evict footprint outside its sets")
            # back-invalidations the footprint forces: the clients keep every line they read
            self.min_evicts = sum(max(0, n - cfg.sf_ways) for n in alloc.values())
            self.alloc_lines = sum(alloc.values())
            return lines
        # no snoop-filter set may hold more than SF_WAYS - 1 of the lines
        if max(sets.values()) > cfg.sf_ways - 1:
            raise ValueError("lines crowd a snoop-filter set")
        return lines

    # -- body ---------------------------------------------------------------------------
    async def body(self):
        await self.cycles(2 * self.cfg.sf_sets + 200)
        lines = self.port_lines()
        for m in self.env.mem:
            m.set_read_timing(latency=100)
            m.set_write_timing(latency=100 if self.KIND == "write" else 20)
        sb = self.env.scoreboard
        model = sb.model if sb is not None else None
        ev0 = model.stats["evicts"] if model is not None else 0
        if self.KIND == "read":
            cycles = await self.read_stream(lines)
        else:
            cycles = await self.write_stream(lines)
        if self.FOOTPRINT == "evict":
            if not self.check(model is not None, "no scoreboard model to count the evictions"):
                return
            evicts = model.stats["evicts"] - ev0
            self.logger.info(f"{self.METRIC}: {evicts} back-invalidations for "
                             f"{self.alloc_lines} allocating misses in sets "
                             f"{self.evict_sets()} (at least {self.min_evicts} forced)")
            self.check(evicts >= self.min_evicts,
                       f"{evicts} back-invalidations, fewer than the {self.min_evicts} that "
                       f"the footprint forces")
        rate, c_lo, c_hi = steady_rate(cycles)
        n = len(cycles)
        if not self.check(rate is not None, f"{self.METRIC}: {n} lines, no window to measure"):
            return
        self.logger.info(f"{self.METRIC}: {n} lines, window cycles {c_lo}..{c_hi}, "
                         f"{rate:.3f} lines/cycle ({self.ORDER} order)")
        ok = self.metric(self.METRIC, round(rate, 3), "lines/cycle", ">=", TARGET)
        if self.cfg.name == TARGET_CONFIG:
            self.check(ok, f"{self.METRIC} {rate:.3f} lines/cycle misses >= {TARGET}")
        elif not ok:
            self.logger.info(f"{self.METRIC}: the target is stated for {TARGET_CONFIG}; "
                             f"{self.cfg.name} prints its figure without failing on it")

    async def read_stream(self, lines):
        t0 = self.env.engine.cycle
        tasks = []
        for p, ls in lines.items():
            for ln in ls:
                tasks.append(cocotb.start_soon(self.read_one(p, ln)))
        await Combine(*tasks)
        deliveries = [m.cycle for m in self.env.msg_log.find(link="hdat", since=t0)]
        self.check(len(deliveries) == sum(len(v) for v in lines.values()),
                   f"{len(deliveries)} DATA lines for "
                   f"{sum(len(v) for v in lines.values())} reads")
        return deliveries

    async def read_one(self, port, line):
        data, poison = await self.env.ccp[port].cache.read(line)
        exp = line_pattern(self.cfg.seed, line)
        self.check(not poison, f"port {port} read of line {line:#x}: poisoned")
        self.check(data == exp, f"port {port} read of line {line:#x}: {data.hex()} expected "
                                f"{exp.hex()}")

    async def write_stream(self, lines):
        values = {}
        tasks = []
        for p, ls in lines.items():
            for ln in ls:
                values[ln] = bytes(random.Random(ln ^ self.cfg.seed).getrandbits(8)
                                   for _ in range(LINE))
                tasks.append(cocotb.start_soon(self.env.ccp[p].cache.write(ln, values[ln])))
        await Combine(*tasks)
        await self.wait_memory_idle()
        first_aw = {m.port: len(m.aw_cycles) for m in self.env.mem}
        tasks = [cocotb.start_soon(self.env.ccp[p].cache.evict(ln))
                 for p, ls in lines.items() for ln in ls]
        await Combine(*tasks)
        await self.wait_memory_idle()
        writes = [c for m in self.env.mem for c, _, _ in m.aw_cycles[first_aw[m.port]:]]
        self.check(len(writes) == len(values), f"{len(writes)} memory writes for "
                                               f"{len(values)} write-backs")
        bad = [ln for ln, v in values.items() if self.env.store.line(ln) != v]
        self.check(not bad, f"{len(bad)} lines differ in memory after the write-backs, "
                            f"first {bad[0]:#x}" if bad else "")
        return writes

    async def wait_memory_idle(self):
        ok = await wait_quiet(self.env.mem, self.env.dut.clk)
        self.check(ok, "memory agents still busy after 200,000 cycles")
