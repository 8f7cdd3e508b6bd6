"""stalled_client_evict: every port streams evicting GetS misses over a footprint far beyond the
snoop filter while one client stops answering snoops; the other ports' rate must hold
(doc/architecture.rst design rule: no resource that one client can stop is shared with the
other clients; doc/protocol.rst, Full-rate eviction: a client that stops answering snoops
holds at most its share of the victims, and the other ports' evicting streams keep their
rate until its snoop timeout isolates it).

Lines. Every line lies in one of EVICT_SETS(cfg) snoop-filter sets (min(8, N_CCP x 2) sets,
spread over the set index with distinct low bits), each line new (tags counting up), so once
the sets are full nearly every GetS miss of a MESI-class port evicts a line that some port
holds in E (doc/protocol.rst, Back-invalidation); the clients never give a line up on their
own. A GetV of a release-consistency port allocates no way (row GV1) and evicts nothing.

Streams. Every port runs THREADS(cfg) = (TRK_DEPTH - victim reserve) / N_CCP - 1 threads
(at least one), each reading the next new line of the footprint in a loop (GetS; GetV on an
RC port); every DATA is checked against the initial pattern and by the scoreboard. Memory:
the agents' 100-cycle read latency.

Phases. After WARM cycles (the sets are full by then), the other ports' DATA lines per cycle
over WINDOW cycles are the baseline. Then the stalled client (the first MESI-class port, which
keeps streaming) holds SNP ready low; after SETTLE cycles the other ports' DATA lines are
counted over WINDOW cycles again, and the hold is released. SETTLE + WINDOW (2,150 cycles) is
below HN_TMO_SNP's reset value (4,096 cycles, doc/registers.rst), so the window lies before
the stalled client's snoop timeout fires; the timeout, its fault and the isolation that follow
are not part of this test (no fault is raised: the end-of-test check expects none).

``METRIC stalled_client_evict_ratio``: the others' rate with the stall over their rate
without, target >= 0.9 (the same aim as stalled_client_rate_ratio, the requirements' design
rule made a figure), judged in every configuration. Fails besides when the scoreboard's model
applied no back-invalidation in either window, when no snoop waited at the stalled client
during its hold (the stall was not reached), on any data or scoreboard error, and in the
end-of-test idle and fault checks.

In edge-pair the only other port is the RC port, whose GetV allocates no way: the figure there
shows only that the RC port's reads keep their rate while the MESI-class port's evicting
stream is stuck behind its own held snoops; the eviction bandwidth shared between ports is
measured in soc-cluster only. The fault caught (soc-cluster): victim entries shared by every
port, so that the stalled client's unanswered Invs hold them all and every full-set miss of
the home waits.

Cycles: about 7,000 plus the clearing sweep (2 x SF_SETS + 200) in either configuration
(soc-cluster about 11,500).
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine, RisingEdge

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_containment import (RATIO_TARGET, SETTLE, WINDOW,
                                          EhnContainmentTest)

SEED = 6131
LINE = 64
REGION = 0x6_4000_0000
WARM = 800


@pyuvm.test()
class StalledClientEvict(EhnContainmentTest):
    SEED = SEED

    def evict_sets(self):
        cfg = self.cfg
        n = min(8, 2 * cfg.n_ccp)
        return [(k * (cfg.sf_sets // n) + k) % cfg.sf_sets for k in range(n)]

    def lines(self):
        """Every new line of the footprint, in turn over the sets."""
        sets = self.evict_sets()
        t = (REGION >> 6) // self.cfg.sf_sets
        while True:
            for s in sets:
                yield (t * self.cfg.sf_sets + s) * LINE
            t += 1

    def threads(self):
        cfg = self.cfg
        vic = max(2, cfg.trk_depth // 32)
        return max(1, (cfg.trk_depth - vic) // cfg.n_ccp - 1)

    async def body(self):
        cfg = self.cfg
        self.setup_lines()
        await self.wait_sweep()
        for m in self.env.mem:
            m.set_read_timing(latency=100)
        self.gen = self.lines()
        self.stop = False
        self.n_read = 0
        tasks = [cocotb.start_soon(self.stream(p)) for p in range(cfg.n_ccp)
                 for _ in range(self.threads())]
        model = self.env.scoreboard.model
        await self.cycles(WARM)
        others = lambda: self.delivered(self.others)  # noqa: E731
        ev0 = model.stats["evicts"]
        base = await self.window_rate(others)
        ev_base = model.stats["evicts"] - ev0
        self.logger.info(f"baseline: {base:.4f} DATA lines/cycle on ports {self.others}, "
                         f"{ev_base} back-invalidations in the window")
        v = self.victim
        drv = self.env.ccp[v].driver
        self.snp_wait_cycles = 0
        drv.hold_ready("snp", True)
        waiting = cocotb.start_soon(self.snoop_waits(v))
        await self.cycles(SETTLE)
        ev0 = model.stats["evicts"]
        rate = await self.window_rate(others)
        ev_stall = model.stats["evicts"] - ev0
        drv.hold_ready("snp", False)
        waiting.cancel()
        self.logger.info(f"SNP held at port {v}: {rate:.4f} DATA lines/cycle on ports "
                         f"{self.others}, {ev_stall} back-invalidations in the window, "
                         f"{self.snp_wait_cycles} cycles with a snoop waiting at port {v}")
        self.check(self.snp_wait_cycles > 0, f"stall not reached: no snoop waited at port {v} "
                                             f"while its SNP ready was held")
        self.check(ev_base + ev_stall > 0, "no back-invalidation in either window: the "
                                           "footprint did not evict")
        self.stop = True
        await Combine(*tasks)
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        await self.memory_quiet()
        ratio = rate / base if base else 0.0
        self.logger.info(f"{self.n_read} reads in all")
        ok = self.metric("stalled_client_evict_ratio", round(ratio, 3), "ratio", ">=",
                         RATIO_TARGET)
        self.check(ok, f"stalled_client_evict_ratio {ratio:.3f} below {RATIO_TARGET} ("
                       f"baseline {base:.4f}, with port {v}'s SNP held {rate:.4f} lines/cycle)")

    async def stream(self, port):
        cache = self.env.ccp[port].cache
        while not self.stop:
            line = next(self.gen)
            data, poison = await cache.read(line)
            self.n_read += 1
            exp = line_pattern(self.cfg.seed, line)
            self.check(not poison and data == exp,
                       f"port {port} read of line {line:#x}: {data.hex()} poisoned {poison}, "
                       f"expected {exp.hex()}")

    async def snoop_waits(self, port):
        """Cycles with SNP valid at the port while its ready is held."""
        g = self.env.dut.g_ccp[port]
        while True:
            await RisingEdge(self.env.dut.clk)
            if int(g.snp_valid.value):
                self.snp_wait_cycles += 1
