"""Random traffic against a memory that uses the freedoms AXI4 gives a slave.

Shared body of the memory-behaviour tests (mem_read_interleave, mem_read_reorder,
mem_b_reorder, mem_latency_spread): each sets the memory agents' read and write timing
(``MEM_READ`` and ``MEM_WRITE``, the keyword arguments of MemAgent.set_read_timing and
set_write_timing) and runs the random disjoint-line traffic of random_mix (ehn_traffic.py,
16 lines per port instead of 8, so that more loads miss:
loads against the data shadow, memory against it after a flush, the scoreboard at every
grant), with random backpressure on every coherent link and memory channel.

A test fails unless the memory really used its freedom, counted by the agents:
``EVIDENCE`` names what must have happened at least ``EVIDENCE_MIN`` times:
- "interleaved": R beats offered while another burst was half sent;
- "read_overtakes": reads whose last beat went before that of a read accepted earlier;
- "b_overtakes": B responses sent before that of a write accepted earlier;
- "read_lat_spread": distinct read latencies drawn.
"""

from dv.agents.mem.mem_agent import wait_quiet
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_traffic import EhnTraffic

OPS_PER_PORT = 400
LINES_PER_PORT = 16       # twice random_mix's, so that more loads miss and reads overlap


def overtakes(order):
    """Entries of [(seq, id)] sent before some entry with a lower seq (accepted earlier)."""
    count = 0
    low = None                      # lowest seq among the entries sent later
    for seq, _ in reversed(order):
        if low is not None and low < seq:
            count += 1
        low = seq if low is None else min(low, seq)
    return count


class EhnMemModeTest(EhnBaseTest):
    MEM_READ = {}
    MEM_WRITE = {}
    EVIDENCE = ""
    EVIDENCE_MIN = 20

    def configure(self, cfg):
        cfg.backpressure = True

    def evidence(self):
        mems = self.env.mem
        if self.EVIDENCE == "interleaved":
            return sum(m.interleaved for m in mems)
        if self.EVIDENCE == "read_overtakes":
            return sum(overtakes(m.r_order) for m in mems)
        if self.EVIDENCE == "b_overtakes":
            return sum(overtakes(m.b_order) for m in mems)
        if self.EVIDENCE == "read_lat_spread":
            return len({lat for m in mems for lat in m.read_lat})
        raise ValueError(f"unknown evidence {self.EVIDENCE!r}")

    async def wait_memory_idle(self):
        ok = await wait_quiet(self.env.mem, self.env.dut.clk)
        self.check(ok, "memory agents still busy after 200,000 cycles")

    async def body(self):
        for m in self.env.mem:
            m.set_read_timing(**self.MEM_READ)
            m.set_write_timing(**self.MEM_WRITE)
        traffic = EhnTraffic(self, self.cfg.seed, lines_per_port=LINES_PER_PORT)
        await traffic.run(OPS_PER_PORT)
        await traffic.flush()
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        await self.wait_memory_idle()
        traffic.check_memory()
        seen = self.evidence()
        self.logger.info(f"{traffic.ops} operations, {traffic.loads_checked} loads checked; "
                         f"{self.EVIDENCE}: {seen}; reads "
                         f"{sum(m.reads for m in self.env.mem)}, writes "
                         f"{sum(m.writes for m in self.env.mem)}")
        self.check(seen >= self.EVIDENCE_MIN,
                   f"the memory agents' {self.EVIDENCE} count is {seen}, below "
                   f"{self.EVIDENCE_MIN}: the test did not exercise the behaviour it names")
