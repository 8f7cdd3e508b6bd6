"""set_pressure: SF_WAYS lines in each of a few snoop-filter sets, in MESI, with random
backpressure on every link (client valid gaps and ready, memory channels).

Sets: 0, 8 (the same bank as set 0), SF_SETS - 1, SF_SETS/2 + 5, and in configurations with
more than 64 sets also SF_SETS/3 and 2*SF_SETS/3 + 2. Each set gets SF_WAYS lines
(ehn_set_traffic.py: pairs that differ only in tag bit 0, pairs that differ only in the top
tag bit). With an RC port (edge-pair port 1), the third set has its odd lines as RC lines
(GetV, PutV) and the fourth its last line, the others MESI-class; without one every line is
MESI-class. Total per set: SF_WAYS lines, never more (back-invalidation is not built).

Phase A: per set, the lines taken one after another, then random loads, stores and
replacements from random MESI ports (GetS, GetM, silent upgrades, PutS, PutE, PutM; Fwd-GetS,
Fwd-GetM and Inv where several ports share a line), the sets at the same time, then every
holder gives every line up. The test fails unless every way a set's MESI lines fill above way
0 was hit, the misses that allocate into a set holding other lines, full sets and RC lookups
of a set holding lines were reached, and every pair of lines that differ in tag bit 0 (or the
top tag bit) had one looked up while the other was held; every such miss must come without a
snoop of the line and with the grant of rows GS1, GM1, GV1 or PV1.
Phase B: the lines split among the ports, four threads per port, random operations (lookups
of one set from several ports at once); then a flush. Every load is checked against the data
shadow, memory after the flush, and every message by the scoreboard.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_set_traffic import EhnSetTraffic

SEED = 2611
OPS_PER_SET = {"edge-pair": 400}        # phase A random operations per set (else 120)
OPS_PER_PORT = {"edge-pair": 1200}      # phase B operations per port (else 200)


def chosen_sets(n_sets):
    """Set indices in a fixed order (the third and fourth take the RC lines)."""
    sets = [0, 8, n_sets - 1, n_sets // 2 + 5]
    if n_sets > 64:
        sets += [n_sets // 3, 2 * n_sets // 3 + 2]
    return list(dict.fromkeys(sets))


@pyuvm.test()
class SetPressure(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.proto = D.PROTO_MESI
        cfg.backpressure = True

    async def body(self):
        cfg = self.cfg
        # the reset sweep of the snoop filter first, so that phase A's
        # first lookups are not all held behind it
        await self.wait_sweep()
        await self.cycles(20)
        sets = chosen_sets(cfg.sf_sets)
        rc_k = {}
        if any(cfg.port_rc(p) for p in range(cfg.n_ccp)):
            rc_k[sets[2]] = set(range(1, cfg.sf_ways, 2))
            rc_k[sets[3]] = {cfg.sf_ways - 1}
        traffic = EhnSetTraffic(self, cfg.seed, sets, rc_k)
        await traffic.run_sets(OPS_PER_SET.get(cfg.name, 120))
        await self.drain()
        for line in traffic.report():
            self.logger.info(line)
        traffic.check_reached()
        self.logger.info(f"phase A: {traffic.phase_a_ops} operations, "
                         f"{traffic.loads_checked} loads checked")
        since = self.env.engine.cycle
        await traffic.run(OPS_PER_PORT.get(cfg.name, 200))
        await traffic.flush()
        await self.drain()
        traffic.check_memory()
        self.logger.info(f"phase B: {traffic.ops - traffic.phase_a_ops} operations; "
                         f"{traffic.same_set_close(since)} REQs of a set within 2 cycles of "
                         f"the previous REQ of that set; {traffic.loads_checked} loads "
                         f"checked in all")
        self.check(traffic.loads_checked > 0, "no load was checked")
