"""Port independence: one client stops taking a home-to-client link while the others work.

Shared by stalled_client (a closed-loop workload on the other ports while the stopped
client's RSP, SNP and DAT links are held in turn) and dat_stall_stream (read-miss streams on
the other ports while one requester stops taking DAT). The design rule they check
(doc/architecture.rst): no resource that one client can stop is shared with the other
clients. The coherent port lets a client stall hrsp and hdat only for a bounded time
(doc/coherent_port.rst, ordering rule 3) and says nothing against a stalled SNP link; each
hold here is released after a fixed number of cycles.

Lines. Every line has its own snoop-filter set (the set index is the low log2(SF_SETS) bits
of the line address, doc/units/snoop_filter.rst), so no set fills; the other ports' lines
are never held by the stopped client. Data: a shadow of every line (initial pattern and the
test's stores); every load is compared with it, memory after a final flush, and the
scoreboard checks every grant.

Rates: completions counted by the client agents (requests completed at the client) on the
other ports over a window of ``WINDOW`` cycles, or DATA lines delivered to them for the
streams; the ratio is the rate with the client stopped over the rate with it idle.
"""

import random

import cocotb
from cocotb.triggers import Combine

from dv.agents.mem.mem_agent import wait_quiet
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

LINE = 64
REGION = 0x3_0000_0000
WINDOW = 2000
SETTLE = 150            # cycles after the hold and the stopped client's requests start
RATIO_TARGET = 0.9


class EhnContainmentTest(EhnBaseTest):
    def configure(self, cfg):
        cfg.backpressure = False

    # -- lines and data ---------------------------------------------------------------
    def setup_lines(self):
        self.next_set = 0
        self.shadow = {}
        self.victim = next(p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p))
        self.others = [p for p in range(self.cfg.n_ccp) if p != self.victim]

    def fresh_lines(self, n):
        """n lines, each in a snoop-filter set no other line of the test uses."""
        if self.next_set + n > self.cfg.sf_sets:
            raise ValueError("the test needs more lines than the snoop filter has sets")
        out = [REGION + (self.next_set + k) * LINE for k in range(n)]
        self.next_set += n
        return out

    def value(self, line):
        v = self.shadow.get(line)
        if v is None:
            v = bytearray(line_pattern(self.cfg.seed, line))
            self.shadow[line] = v
        return v

    async def load(self, port, line):
        data, poison = await self.env.ccp[port].cache.read(line)
        exp = bytes(self.value(line))
        self.check(not poison, f"port {port} load of line {line:#x}: poisoned data")
        self.check(data == exp, f"port {port} load of line {line:#x}: {data.hex()} "
                                f"expected {exp.hex()}")

    async def store(self, port, line, rng):
        off = rng.randrange(0, LINE, 8)
        data = bytes(rng.getrandbits(8) for _ in range(8))
        await self.env.ccp[port].cache.write(line + off, data)
        self.value(line)[off:off + 8] = data

    def completed(self, ports):
        return sum(self.env.ccp[p].cache.completed for p in ports)

    def delivered(self, ports):
        """DATA lines received by the ports so far."""
        return sum(self.env.ccp[p].monitor.counts["hdat"] for p in ports)

    # -- the other ports' closed-loop workload ----------------------------------------------
    def start_workload(self, threads=4, lines_per_thread=2, loads_only=False):
        """Loads, stores and replacements on the other ports' own lines until stopped."""
        self.loads_only = loads_only
        self.stop = False
        self.work_lines = {}
        self.work_tasks = []
        rng = random.Random(self.cfg.seed)
        for p in self.others:
            self.work_lines[p] = []
            for _ in range(threads):
                mine = self.fresh_lines(lines_per_thread)
                self.work_lines[p] += mine
                self.work_tasks.append(cocotb.start_soon(
                    self._work(p, mine, random.Random(rng.getrandbits(32)))))

    async def _work(self, port, lines, rng):
        """A fixed pattern, so that the rate varies little from window to window: a load,
        then a store, each on the next of the thread's lines, each followed by its
        replacement (PutE or PutM; on an RC port a PutV after the store, none after the
        load). With loads_only every operation is a load: a stream of read misses."""
        cache = self.env.ccp[port].cache
        k = 0
        while not self.stop:
            line = lines[k % len(lines)]
            if k % 2 == 0 or self.loads_only:
                await self.load(port, line)
            else:
                await self.store(port, line, rng)
            await cache.evict(line)
            k += 1

    async def stop_workload(self):
        self.stop = True
        await Combine(*self.work_tasks)
        for p, lines in self.work_lines.items():
            for line in lines:
                await self.env.ccp[p].cache.evict(line)

    async def window_rate(self, count):
        """count(): a running total; its increase per cycle over WINDOW cycles."""
        c0 = count()
        await self.cycles(WINDOW)
        return (count() - c0) / WINDOW

    async def memory_quiet(self):
        self.check(await wait_quiet(self.env.mem, self.env.dut.clk),
                   "memory agents still busy after 200,000 cycles")

    def check_memory(self):
        for line, val in self.shadow.items():
            got = self.env.store.line(line)
            self.check(got == bytes(val), f"memory line {line:#x} holds {got.hex()}, "
                                          f"expected {bytes(val).hex()}")

    async def wait_sweep(self):
        await self.cycles(2 * self.cfg.sf_sets + 200)

    def ratio_metric(self, name, ratios):
        """ratios: {what: ratio}. Prints the worst as METRIC; fails the test if missed."""
        for what, r in ratios.items():
            self.logger.info(f"{name} {what}: {r:.3f}")
        worst = min(ratios.values())
        ok = self.metric(name, round(worst, 3), "ratio", ">=", RATIO_TARGET)
        self.check(ok, f"{name} {worst:.3f} below {RATIO_TARGET} (" +
                   ", ".join(f"{k} {v:.3f}" for k, v in ratios.items()) + ")")
