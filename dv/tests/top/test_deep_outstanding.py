"""deep_outstanding: every port keeps far more reads outstanding than TRK_DEPTH / N_CCP, with
WRR weights other than 1: Retry and credit (doc/coherent_port.rst, "Retry and credit";
doc/units/ingress.rst, "Admission, retry and credit").

Weights (HN_PORTCFGn.WEIGHT): 3 and 1 in edge-pair, 1, 2, 3, 4, 1, 2, 3, 4 in soc-cluster
(port n gets WEIGHTS[n % 4]). Each port keeps QUEUE = 40 reads outstanding (GetS; GetV on an
RC port), each of its own line and followed by the line's replacement (PutE; none for a
clean V line), for RUN cycles; then it stops issuing and everything drains. The tracker is
full for most of the run, so requests are retried and resent with credits.

Checks:
- every DATA against the initial pattern, the scoreboard at every grant;
- Retry and credit happened: at least 20 RETRYs, and at the end every credit was used by one
  resend and no retried request is left waiting (the agent's checks cover the rest);
- share: the DATA lines per port in the measured window (cycles WARM..RUN) over all ports'
  lines, compared with the share the specification's accounting gives a port whose requests
  are all Gets and always waiting: RSV_PORT reserved entries plus the weighted part of the
  pool Gets may use (SHR - RSV_PUT), so expected_n = (RSV_PORT + (SHR - RSV_PUT) * w_n /
  sum(w)) / (N_CCP * RSV_PORT + SHR - RSV_PUT), with REQ_ENTRIES = TRK_DEPTH - max(2,
  TRK_DEPTH/32) (doc/units/tracker.rst, victim entries) and RSV_PORT, SHR, RSV_PUT as the
  ingress page defines them; each port's share must be within 0.08 of it;
- no starvation: every read of port n completes within 2 * QUEUE / E_n * RTT + RTT cycles of
  its issue, E_n the expected entries of port n above and RTT = 120 cycles (the 100-cycle
  memory and the pipeline), i.e. twice the time the port's expected entries need to serve
  the reads queued ahead of it.
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 3401
QUEUE = 40
WARM = 1500
RUN = 5000
RTT = 120
SHARE_TOL = 0.08
WEIGHTS = {"edge-pair": (3, 1), "soc-cluster": (1, 2, 3, 4)}
REGION = 0x4_0000_0000
LINE = 64


def admission_sizes(trk_depth, n_ccp):
    """RSV_PORT, SHR, RSV_PUT of the ingress page for the tracker page's request entries."""
    req_entries = trk_depth - max(2, trk_depth // 32)
    rsv_port = max(1, req_entries // (4 * n_ccp))
    shr = req_entries - n_ccp * rsv_port
    rsv_put = max(1, req_entries // 32)
    return rsv_port, shr, rsv_put


@pyuvm.test()
class DeepOutstanding(EhnBaseTest):
    SEED = SEED

    def weight(self, port):
        w = WEIGHTS.get(self.cfg.name, (1, 2, 3, 4))
        return w[port % len(w)]

    async def bringup(self):
        await super().bringup()
        a = self.env.apb
        for p in range(self.cfg.n_ccp):
            cls = D.CLASS_RC if self.cfg.port_rc(p) else D.CLASS_MESI
            val = cls | (self.weight(p) << D.HN_PORTCFG_WEIGHT_LSB)
            await a.write(D.HN_PORTCFG0 + 4 * p, val)
            await a.expect(D.HN_PORTCFG0 + 4 * p, val, f"HN_PORTCFG{p}")

    async def body(self):
        cfg = self.cfg
        n = cfg.n_ccp
        await self.cycles(2 * cfg.sf_sets + 200)
        self.stop = False
        self.lat = {p: [] for p in range(n)}
        self.data_at = {p: [] for p in range(n)}
        t0 = self.env.engine.cycle
        tasks = [cocotb.start_soon(self.port_stream(p)) for p in range(n)]
        await self.cycles(RUN)
        self.stop = True
        await Combine(*tasks)
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        self.check_retry()
        self.check_share(t0 + WARM, t0 + RUN)
        self.check_latency()

    async def port_stream(self, port):
        """QUEUE workers, each a read of the port's next line and its replacement."""
        self.next_line = getattr(self, "next_line", {})
        self.next_line[port] = 0
        await Combine(*[cocotb.start_soon(self.worker(port)) for _ in range(QUEUE)])

    async def worker(self, port):
        cache = self.env.ccp[port].cache
        base = REGION + port * (1 << 24)
        while not self.stop:
            k = self.next_line[port]
            self.next_line[port] = k + 1
            # a sliding window of consecutive lines: at most one held line per snoop-filter
            # set and port while QUEUE < SF_SETS
            line = base + (k % (2 * self.cfg.sf_sets)) * LINE
            t = self.env.engine.cycle
            data, poison = await cache.read(line)
            self.lat[port].append(self.env.engine.cycle - t)
            self.data_at[port].append(self.env.engine.cycle)
            exp = line_pattern(self.cfg.seed, line)
            self.check(data == exp and not poison,
                       f"port {port} read of line {line:#x}: {data.hex()} poison {poison}, "
                       f"expected {exp.hex()}")
            await cache.evict(line)

    def expected_entries(self):
        rsv_port, shr, rsv_put = admission_sizes(self.cfg.trk_depth, self.cfg.n_ccp)
        ws = [self.weight(p) for p in range(self.cfg.n_ccp)]
        pool = shr - rsv_put
        return [rsv_port + pool * w / sum(ws) for w in ws]

    def check_retry(self):
        retries = sum(a.cache.retry.retries for a in self.env.ccp)
        credits = sum(a.cache.retry.credits for a in self.env.ccp)
        resends = sum(a.cache.retry.resends for a in self.env.ccp)
        waiting = sum(a.cache.retry.waiting_count() for a in self.env.ccp)
        self.logger.info(f"RETRY {retries}, CREDIT {credits}, resends {resends}, "
                         f"still waiting {waiting}; most waiting at once per port: "
                         f"{[a.cache.retry.max_waiting for a in self.env.ccp]}")
        self.check(retries >= 20, f"only {retries} RETRYs: the tracker was not kept full")
        self.check(credits == resends == retries and waiting == 0,
                   f"RETRY {retries}, CREDIT {credits}, resends {resends}, waiting {waiting}: "
                   f"every retried request must get one credit and be resent once")

    def check_share(self, lo, hi):
        counts = [sum(1 for c in self.data_at[p] if lo <= c < hi)
                  for p in range(self.cfg.n_ccp)]
        total = sum(counts)
        if not self.check(total > 0, "no DATA in the measured window"):
            return
        ent = self.expected_entries()
        for p, c in enumerate(counts):
            exp = ent[p] / sum(ent)
            share = c / total
            self.logger.info(f"port {p} weight {self.weight(p)}: {c} DATA in the window, "
                             f"share {share:.3f}, expected {exp:.3f}")
            self.check(abs(share - exp) <= SHARE_TOL,
                       f"port {p} (weight {self.weight(p)}) share {share:.3f}, expected "
                       f"{exp:.3f} +- {SHARE_TOL}")

    def check_latency(self):
        ent = self.expected_entries()
        for p, lats in self.lat.items():
            if not self.check(lats, f"port {p}: no read completed"):
                continue
            bound = int(2 * QUEUE / ent[p] * RTT + RTT)
            self.logger.info(f"port {p}: {len(lats)} reads, latency max {max(lats)}, mean "
                             f"{sum(lats) / len(lats):.0f}, bound {bound} cycles")
            self.check(max(lats) <= bound, f"port {p}: a read took {max(lats)} cycles, "
                                           f"bound {bound}")
