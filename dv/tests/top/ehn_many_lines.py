"""Random many-line traffic: the sharing traffic of ehn_share_traffic.py on a pool far larger
than the snoop filter, so that allocating misses evict (doc/protocol.rst, Back-invalidation)
all the time, in every directory mode; run per mode by the test files that subclass it.

Pool: edge-pair (and any filter of at most 256 sets) 4 x SF_SETS x SF_WAYS consecutive lines,
4 x SF_WAYS per set; a larger filter (soc-cluster) POOL_SETS sets of 4 x SF_WAYS lines each
(many more lines than ways in a few sets). Loads, stores, replacements, upgrades and the RC
port's GetV, PutV, acquire and release, from every port, with backpressure on every link.
Checked as the sharing tests: every load against the test's own values, memory after a final
flush, every grant by the scoreboard, whose model applies each back-invalidation (by the
EVICT rows) and counts them by the directory state evicted; the counts are printed. The test
fails unless the evictions reach MIN_EVICTS and every directory state the mode and the
configuration's clients can make (EM always; S in MESI and MESIF and with two MESI-class
ports in MOESI; O in MOESI; F in MESIF with two MESI-class ports) was evicted at least once.
"""

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_share_traffic import LINE, EhnShareTraffic

REGION = 0x6_0000_0000
POOL_SETS = 4
SMALL_FILTER_SETS = 256
# Operations over all ports and the back-invalidations required (edge-pair: thousands).
OPS_TOTAL = {"edge-pair": 12000, "soc-cluster": 1600}
MIN_EVICTS = {"edge-pair": 2000, "soc-cluster": 400}


class EhnManyLinesTest(EhnBaseTest):
    PROTO = D.PROTO_MESI

    def configure(self, cfg):
        cfg.proto = self.PROTO
        cfg.backpressure = True

    def pool(self):
        cfg = self.cfg
        per_set = 4 * cfg.sf_ways
        if cfg.sf_sets <= SMALL_FILTER_SETS:
            return [REGION + j * LINE for j in range(per_set * cfg.sf_sets)]
        sets = [(k * cfg.sf_sets) // POOL_SETS + 3 for k in range(POOL_SETS)]
        return [REGION + (t * cfg.sf_sets + s) * LINE for s in sets for t in range(per_set)]

    def states_reachable(self):
        n_mesi = sum(1 for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p))
        n_rc = self.cfg.n_ccp - n_mesi
        states = {"EM"}
        if self.PROTO in (D.PROTO_MESI, D.PROTO_MESIF) or n_mesi > 1:
            states.add("S")
        if self.PROTO == D.PROTO_MOESI and (n_mesi > 1 or n_rc):
            states.add("O")
        if self.PROTO == D.PROTO_MESIF and n_mesi > 1:
            states.add("F")
        return states

    async def body(self):
        cfg = self.cfg
        lines = self.pool()
        traffic = EhnShareTraffic(self, cfg.seed, len(lines), lines=lines, threads=4)
        await traffic.run(OPS_TOTAL.get(cfg.name, 1600) // cfg.n_ccp)
        await traffic.flush()
        await self.drain()
        traffic.check_memory()
        self.logger.info(f"{len(lines)} lines: {traffic.summary()}")
        self.check(traffic.loads_checked > 0, "no load was checked")
        sb = self.env.scoreboard
        if not self.check(sb is not None and sb.model is not None,
                          "no scoreboard model to count the evictions"):
            return
        stats = sb.model.stats
        by_state = {st: stats[f"evict.{st}"] for st in ("S", "EM", "O", "F")}
        total = sum(by_state.values())
        counts = (f"{cfg.name} mode {self.PROTO}: evictions {total}: " +
                  ", ".join(f"{k} {v}" for k, v in by_state.items()))
        print(counts, flush=True)
        self.logger.info(counts)
        need = MIN_EVICTS.get(cfg.name, 400)
        self.check(total >= need, f"{total} evictions, fewer than {need}")
        for st in sorted(self.states_reachable()):
            self.check(by_state[st] > 0, f"no eviction of a line in directory state {st}")
