"""stalled_client: a client that stops taking RSP, then SNP, then DAT, while the other
ports run loads, stores and replacements on lines it does not hold.

The stopped client is the first MESI-class port; the others run a closed loop (four threads
per port, two lines each: a load or a store, then the line given up; GetV/PutV on an RC
port). Their rate with every port busy and the client idle is the baseline. Then, in turn,
for RSP (hrsp), SNP and DAT (hdat) of the stopped client:

- RSP: the client takes N lines in E (GetS), holds hrsp ready low and gives them all up
  (N PutE, whose PUT_ACKs wait for it);
- SNP: the client takes N lines in M (GetM and a store), holds SNP ready low, and the other
  ports request those lines (GetM from a MESI port, GetV from an RC port; N snoops wait
  for it; these requests are not part of the measured workload);
- DAT: the client holds hdat ready low and reads N lines no one holds (N DATA wait for it).

N = min(12, TRK_DEPTH / 2). After SETTLE cycles the other ports' completions are counted
over WINDOW cycles; none of the stopped client's N requests may complete then. The hold is
released, every request completes, each result is checked (PUT_ACK and state I; the
snooping requesters' data equals the client's stores; DATA equals memory).
``METRIC stalled_client_rate_ratio``: the worst of the three rates over the baseline,
target >= 0.9 (the issue's aim for port independence; the requirements' design rule is
that no resource one client can stop is shared). Fails when missed, on a stopped client's
request completing during its hold, and on any data or scoreboard error.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.tests.top.ehn_containment import SETTLE, EhnContainmentTest

SEED = 3301


@pyuvm.test()
class StalledClient(EhnContainmentTest):
    SEED = SEED

    async def body(self):
        self.setup_lines()
        await self.wait_sweep()
        n = min(12, self.cfg.trk_depth // 2)
        self.start_workload()
        await self.cycles(300)
        others = lambda: self.completed(self.others)  # noqa: E731
        base = await self.window_rate(others)
        self.logger.info(f"baseline: {base:.4f} completions/cycle on ports {self.others}")
        ratios = {}
        for link in ("hrsp", "snp", "hdat"):
            rate = await self.stall(link, n, others)
            ratios[link] = rate / base if base else 0.0
        await self.stop_workload()
        await self.flush_victim()
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        await self.memory_quiet()
        self.check_memory()
        self.ratio_metric("stalled_client_rate_ratio", ratios)

    async def stall(self, link, n, others):
        v = self.victim
        cache = self.env.ccp[v].cache
        drv = self.env.ccp[v].driver
        lines = self.fresh_lines(n)
        helpers = []
        if link == "hrsp":
            await Combine(*[cocotb.start_soon(self.load(v, ln)) for ln in lines])
            drv.hold_ready("hrsp", True)
            held = [cocotb.start_soon(cache.evict(ln)) for ln in lines]
        elif link == "snp":
            rng = self.rng_for(link)
            await Combine(*[cocotb.start_soon(self.store(v, ln, rng)) for ln in lines])
            drv.hold_ready("snp", True)
            held = []
            for k, ln in enumerate(lines):
                q = self.others[k % len(self.others)]
                if self.env.ccp[q].cache.rc:
                    helpers.append(cocotb.start_soon(self.load(q, ln)))
                else:
                    helpers.append(cocotb.start_soon(self.store(q, ln, rng)))
            self.snp_lines = [(self.others[k % len(self.others)], ln)
                              for k, ln in enumerate(lines)]
        else:
            drv.hold_ready("hdat", True)
            held = [cocotb.start_soon(self.load(v, ln)) for ln in lines]
        c0 = cache.completed
        await self.cycles(SETTLE)
        rate = await self.window_rate(others)
        done = cache.completed - c0
        self.logger.info(f"{link} held at port {v}: {rate:.4f} completions/cycle on the "
                         f"other ports; {done} of the held client's requests completed")
        self.check(done == 0, f"{link} held at port {v}: {done} of its requests completed "
                              f"while the link was held")
        drv.hold_ready(link, False)
        if held or helpers:
            await Combine(*(held + helpers))
        if link == "hrsp":
            bad = [ln for ln in lines if cache.line_state(ln) != "I"]
            self.check(not bad, f"lines still held after their PutE: {bad[:4]}")
        return rate

    def rng_for(self, what):
        return random.Random(f"{self.cfg.seed}-{what}")

    async def flush_victim(self):
        """Give up every line still held (the snooped lines went to the other ports)."""
        for q, ln in getattr(self, "snp_lines", []):
            await self.env.ccp[q].cache.evict(ln)
        cache = self.env.ccp[self.victim].cache
        for ln in list(self.shadow):
            await cache.evict(ln)
