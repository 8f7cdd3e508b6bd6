"""stalled_client_full_pool: a client that holds its whole cap on the shared pool and then
stops taking DAT, then also RSP, then also SNP, while the other ports keep working.

From doc/units/ingress.rst ("Admission, retry and credit": RSV_PORT reserved entries per
port, the shared pool; stall detection) and the register map's HN_POOLCAP (the per-port cap
on the shared pool, its default sized so that the other ports keep their rate when one port
fills its cap and stops); the design rule of doc/architecture.rst: no resource that one
client can stop is shared with the other clients.

The stalled client is the first MESI-class port; the others run stalled_client's closed
loop (ehn_containment: four threads per port, two lines each, loads, stores and
replacements). Steps:

1. Before the baseline the stalled client takes N_SNP lines in M (stores) and N_RSP lines in
   E (loads), for steps 3 and 4.
2. Baseline: the others' completions per cycle over WINDOW = 1,000 cycles (stalled_client
   uses 2,000: here the DAT hold spans steps 3 to 5, SETTLE + 3 x (WINDOW + SETTLE) = 3,450
   cycles, below HN_TMO_MEM's reset value of 4,096; with 2,000-cycle windows, 6,450 cycles of
   hold, a probe on main's RTL saw the held reads end in MEM_TMO and RSPH_ERR although memory
   had answered them, which this test does not aim at and which is reported apart).
3. DAT: hdat ready held low; the client reads RSV_PORT + CAP + EXTRA fresh lines at once
   (CAP: HN_POOLCAP.CAP as read back, its reset value 0 selecting the default CAP_DEF =
   max(1, SHR / N_CCP): 6 in edge-pair, 12 in soc-cluster; doc/units/ingress.rst,
   Configuration). After SETTLE cycles it must hold exactly RSV_PORT +
   CAP entries (requests sent and not retried, counted by the client agent: its reserve and
   its whole cap, never more), the other EXTRA retried and waiting for a credit; then the
   others' rate over WINDOW cycles.
4. RSP: hrsp ready held low as well; the client gives up its N_RSP E lines (PutE). After
   SETTLE the others' rate over WINDOW.
5. SNP: SNP ready held low as well; the other ports request the N_SNP M lines (GetM from a
   MESI-class port, GetV from an RC port; these requests are not part of the measured
   workload). After SETTLE the others' rate over WINDOW.
   Through 3 to 5 none of the stalled client's requests may complete, and it still holds
   RSV_PORT + CAP entries at the end of each window.
6. SNP, RSP and DAT released; every request completes and is checked (DATA against the
   shadow, PutE answered and the lines I, the snooping requesters' data the client's
   stores); the workload stops, memory is compared with the shadow after a flush.

``METRIC stalled_client_rate_ratio``: the worst of the three rates over the baseline, target
>= 0.9 (the issue's aim for port independence, as stalled_client). Fails when missed, when the
client holds other than its reserve and whole cap, when one of its requests completes during
the holds, and on any data or scoreboard error. Without HN_POOLCAP in the register
description (the cap not built) the test fails at its start and runs nothing.

Cycle count: 2 x SF_SETS + 200 (sweep), about 300 + 4 windows of 1,000 + 3 settles of 150,
the release and drain (about 2,000): about 7,000 cycles in edge-pair, 11,000 in soc-cluster
(11 to 40 s there).
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.tests.top.ehn_admit import POOLCAP, POOLCAP_CAP, AdmitRegs, effective_cap, missing
from dv.tests.top.ehn_containment import SETTLE, EhnContainmentTest
from dv.tests.top.test_deep_outstanding import admission_sizes

SEED = 3311
EXTRA = 2
WINDOW = 1000           # cycles per rate window (see the header: the DAT hold stays below
                        # HN_TMO_MEM's reset value)
N_SNP = {"edge-pair": 2, "soc-cluster": 4}
N_RSP = {"edge-pair": 2, "soc-cluster": 4}


@pyuvm.test()
class StalledClientFullPool(EhnContainmentTest):
    SEED = SEED

    async def body(self):
        cfg = self.cfg
        gap = missing(POOLCAP, POOLCAP_CAP)
        if gap:
            self.check(False, f"per-port cap on the shared pool not readable: {gap}")
            return
        raw = await AdmitRegs(self).field(POOLCAP, POOLCAP_CAP)
        self.cap = effective_cap(cfg, raw)
        rsv_port, shr, _ = admission_sizes(cfg.trk_depth, cfg.n_ccp)
        self.hold = rsv_port + self.cap
        self.logger.info(f"RSV_PORT {rsv_port}, SHR {shr}, HN_POOLCAP.CAP {raw}: cap "
                         f"{self.cap}, the stalled client may hold {self.hold} entries")
        self.setup_lines()
        await self.wait_sweep()
        v = self.victim
        cache = self.env.ccp[v].cache
        drv = self.env.ccp[v].driver
        rng = random.Random(f"{cfg.seed}-full-pool")
        m_lines = self.fresh_lines(N_SNP.get(cfg.name, 4))
        e_lines = self.fresh_lines(N_RSP.get(cfg.name, 4))
        await Combine(*[cocotb.start_soon(self.store(v, ln, rng)) for ln in m_lines])
        await Combine(*[cocotb.start_soon(self.load(v, ln)) for ln in e_lines])
        self.start_workload()
        await self.cycles(300)
        others = lambda: self.completed(self.others)  # noqa: E731
        base = await self.rate(others)
        self.logger.info(f"baseline: {base:.4f} completions/cycle on ports {self.others}")
        c0 = cache.completed
        ratios = {}
        waits = []
        # 3. DAT: fill the reserve and the whole cap with reads whose DATA is not taken
        drv.hold_ready("hdat", True)
        reads = self.fresh_lines(self.hold + EXTRA)
        waits += [cocotb.start_soon(self.load(v, ln)) for ln in reads]
        await self.cycles(SETTLE)
        self.check_held("hdat held", exact=True)
        ratios["hdat"] = await self.stage_rate("hdat", others, base)
        # 4. RSP as well: the E lines given up, their PUT_ACKs not taken
        drv.hold_ready("hrsp", True)
        waits += [cocotb.start_soon(cache.evict(ln)) for ln in e_lines]
        await self.cycles(SETTLE)
        ratios["hrsp"] = await self.stage_rate("hdat+hrsp", others, base)
        # 5. SNP as well: the other ports ask for the M lines
        drv.hold_ready("snp", True)
        helpers = []
        for k, ln in enumerate(m_lines):
            q = self.others[k % len(self.others)]
            if self.env.ccp[q].cache.rc:
                helpers.append(cocotb.start_soon(self.load(q, ln)))
            else:
                helpers.append(cocotb.start_soon(self.store(q, ln, rng)))
        self.snp_lines = [(self.others[k % len(self.others)], ln)
                          for k, ln in enumerate(m_lines)]
        await self.cycles(SETTLE)
        ratios["snp"] = await self.stage_rate("hdat+hrsp+snp", others, base)
        done = cache.completed - c0
        self.check(done == 0, f"port {v}: {done} of its requests completed while its links "
                              f"were held")
        # 6. release, everything completes
        for link in ("snp", "hrsp", "hdat"):
            drv.hold_ready(link, False)
        await Combine(*(waits + helpers))
        bad = [ln for ln in e_lines if cache.line_state(ln) != "I"]
        self.check(not bad, f"lines still held after their PutE: {[hex(b) for b in bad]}")
        await self.stop_workload()
        for q, ln in self.snp_lines:
            await self.env.ccp[q].cache.evict(ln)
        for ln in list(self.shadow):
            await cache.evict(ln)
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        await self.memory_quiet()
        self.check_memory()
        self.ratio_metric("stalled_client_rate_ratio", ratios)

    def held(self):
        """Requests of the stalled client the home holds: sent, not retried, not answered
        (a credited resend counts from its credit)."""
        cache = self.env.ccp[self.victim].cache
        return sum(1 for t in cache.txns.values()
                   if not getattr(t, "retried", False) and not t.answered)

    def check_held(self, what, exact):
        v = self.victim
        held = self.held()
        waiting = self.env.ccp[v].cache.retry.waiting_count()
        self.logger.info(f"{what}: port {v} holds {held} entries, {waiting} retried requests "
                         f"wait for a credit")
        if exact:
            self.check(held == self.hold, f"{what}: port {v} holds {held} entries, expected "
                       f"its reserve and whole cap {self.hold} ({waiting} retried waiting)")
        else:
            self.check(held >= self.hold, f"{what}: port {v} holds {held} entries, fewer "
                       f"than its reserve and cap {self.hold}")

    async def rate(self, count):
        c0 = count()
        await self.cycles(WINDOW)
        return (count() - c0) / WINDOW

    async def stage_rate(self, what, others, base):
        rate = await self.rate(others)
        self.logger.info(f"{what} held at port {self.victim}: {rate:.4f} completions/cycle "
                         f"on the other ports")
        self.check_held(what, exact=False)
        return rate / base if base else 0.0
