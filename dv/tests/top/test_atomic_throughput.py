"""atomic_throughput: far atomics to distinct lines from every coherent port at once
(doc/units/atomic.rst, Pipelining: atomics to different lines are pipelined, one operation
per cycle through the unit).

Every port queues an ADD (64-bit) to each of its own lines at once; the lines are distinct
over all ports and consecutive from a base aligned to SF_SETS lines (no eviction). The
client agent keeps at most CCP_WD_SLOTS requests with data outstanding per port
(doc/coherent_port.rst, ordering rule 5: an ATOMIC counts from its REQ until its DATA), so
the home sees at most N_CCP x CCP_WD_SLOTS atomics at once. Memory: the agents' fixed
100-cycle read latency, no backpressure.

Rate: the cycles at which the atomics' DATA completed at all ports, sorted; the window runs
from the first tenth to the last tenth of them; atomics in the window per cycle, as
``METRIC atomic_throughput``. Every old line is checked against the initial pattern and the
final contents of a sample of lines are read back.

Target: the requirements state none. The project's aim is 0.9 of the rate rule 5 allows,
N_CCP x CCP_WD_SLOTS atomics per round trip, with the round trip the idle figures of the
pages: 100 cycles of memory latency (the memory agent), 6 from REQ to AR (the requirements'
AR-latency target), 1 for the second R beat, 4 through the atomic unit (doc/units/atomic.rst,
Latency), 2 DAT beats: 113 cycles. As for the bandwidth tests, the test fails on the target
in soc-cluster only; edge-pair prints its figure against its own target.
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_atomic import LineImage, hexdiff, read_back
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_throughput import steady_rate

SEED = 4401
LINES_PER_PORT = {"edge-pair": 64, "soc-cluster": 32}
REGION = 0x6_4000_0000
ROUND_TRIP = 100 + 6 + 1 + 4 + 2
AIM = 0.9
TARGET_CONFIG = "soc-cluster"


@pyuvm.test()
class AtomicThroughput(EhnBaseTest):
    SEED = SEED

    async def body(self):
        await self.wait_sweep()
        n = LINES_PER_PORT.get(self.cfg.name, 32)
        self.img = LineImage(self.cfg.seed)
        self.done_cycles = []
        tasks = []
        for p in range(self.cfg.n_ccp):
            for k in range(n):
                line = REGION + (p * n + k) * 64
                tasks.append(cocotb.start_soon(self.one(p, line)))
        await Combine(*tasks)
        rate, lo, hi = steady_rate(self.done_cycles)
        target = round(AIM * self.cfg.n_ccp * D.CCP_WD_SLOTS / ROUND_TRIP, 4)
        if rate is None:
            self.check(False, "no steady-state window: too few atomics completed")
            return
        ok = self.metric("atomic_throughput", round(rate, 4), "atomics/cycle", ">=", target)
        self.logger.info(f"{len(self.done_cycles)} atomics, window cycles {lo}..{hi}")
        if self.cfg.name == TARGET_CONFIG:
            self.check(ok, f"atomic_throughput {rate:.4f} below the aim {target}")
        for p in range(self.cfg.n_ccp):
            line = REGION + p * n * 64
            data, poison = await read_back(self.env.ccp[0].cache, line)
            self.check(not poison and data == self.img.get(line),
                       f"line {line:#x} after its atomic: {hexdiff(self.img.get(line), data)}")

    async def one(self, port, line):
        cache = self.env.ccp[port].cache
        addr = line + 8 * (port % 8)
        res = self.img.apply(addr, D.AOP_ADD, D.ASIZE_64, port + 1)
        old, poison, failed = await cache.atomic(addr, D.AOP_ADD, D.ASIZE_64, port + 1)
        self.done_cycles.append(self.env.engine.cycle)
        self.check(not failed and not poison and old == line_pattern(self.cfg.seed, line)
                   and old == res.old_line, f"port {port} atomic at {addr:#x}: old line "
                                            f"{hexdiff(res.old_line, old)}")
