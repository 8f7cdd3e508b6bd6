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
configuration's clients can make (EM always; S with two MESI-class ports, or in MESI and
MESIF with an RC port; O in MOESI; F in MESIF with two MESI-class ports) was evicted at least
once. In MESIF and MOESI with two MESI-class ports, where DIR_S is short-lived or rare, a
directed eviction of a DIR_S way follows the random traffic (evict_dir_s).
"""

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_share_traffic import LINE, EhnShareTraffic

REGION = 0x6_0000_0000
S_REGION = 0x6_8000_0000    # lines of the directed DIR_S eviction (MESIF, MOESI)
S_SET = 1                   # its set: none of the pool sets of a larger filter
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
        # DIR_S: GS6 (MESI) and PS4 (MESIF) need two MESI-class holders, GV3 (MESI and MESIF)
        # an RC reader of an owned line; in MOESI it follows O (PE2, PM2, PO1)
        if n_mesi > 1 or (n_rc and self.PROTO != D.PROTO_MOESI):
            states.add("S")
        if self.PROTO == D.PROTO_MOESI and (n_mesi > 1 or n_rc):
            states.add("O")
        if self.PROTO == D.PROTO_MESIF and n_mesi > 1:
            states.add("F")
        return states

    async def evict_dir_s(self):
        """MESIF or MOESI with two MESI-class ports: one directed eviction of a DIR_S way.

        In MESIF a shared line is DIR_F while its forwarder holds it (GS2, GS8, GS13); DIR_S
        is made only by PS4 (the forwarder's PutS while other holders remain) or by GV3 (an
        RC reader of an owned line), and the next GetS of another port makes it DIR_F again
        (GS2). In MOESI a line read by a second port is DIR_O (GS7); DIR_S follows only when
        the owner gives it up while others hold it (PO1, PM2) (doc/protocol.rst, GetS and
        Replacements). So the random traffic alone rarely leaves a DIR_S way to be chosen as a
        victim. Here: port A reads a line (GS1), port B reads it (MESIF GS8: DIR_F, B the
        forwarder; MOESI GS7: DIR_O, A the owner); the forwarder or owner gives it up (MESIF
        PS4 by B, MOESI PO1 by A: DIR_S, one holder left); then A reads other lines of the set
        until the DIR_S way is evicted (the empty ways fill lowest first and each update
        points the pseudo-LRU away from its way), at most two per way. The eviction (EV1) is
        counted with the random traffic's."""
        cfg = self.cfg
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        if self.PROTO not in (D.PROTO_MESIF, D.PROTO_MOESI) or len(mesi) < 2:
            return
        sb = self.env.scoreboard
        if not self.check(sb is not None and sb.model is not None,
                          "no scoreboard model for the directed DIR_S eviction"):
            return
        a = self.env.ccp[mesi[0]].cache
        b = self.env.ccp[mesi[1]].cache
        lines = [S_REGION + (t * cfg.sf_sets + S_SET) * LINE
                 for t in range(2 * cfg.sf_ways + 1)]
        x = lines[0]
        await a.read(x)
        await b.read(x)
        if self.PROTO == D.PROTO_MESIF:
            await b.evict(x)
            rows = "GS1, GS8 and PS4"
        else:
            await a.evict(x)
            rows = "GS1, GS7 and PO1"
        await self.cycles(20)
        st = sb.model.lines[x >> 6].dir()
        if not self.check(st[0] == "S", f"directed DIR_S eviction: line {x:#x} is {st} in the "
                                        f"model after {rows} (test construction)"):
            return
        n0 = sb.model.stats["evict.S"]
        taken = [x]
        for ln in lines[1:]:
            await a.read(ln)
            taken.append(ln)
            await self.cycles(50)
            if sb.model.stats["evict.S"] > n0:
                break
        for ln in taken:
            for c in (a, b):
                await c.evict(ln)
        await self.drain()

    async def body(self):
        cfg = self.cfg
        lines = self.pool()
        traffic = EhnShareTraffic(self, cfg.seed, len(lines), lines=lines, threads=4)
        await traffic.run(OPS_TOTAL.get(cfg.name, 1600) // cfg.n_ccp)
        await traffic.flush()
        await self.drain()
        traffic.check_memory()
        await self.evict_dir_s()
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
