"""share_mesif: random loads, stores and replacements from every coherent port on one small
shared pool of lines in MESIF (HN_MODE.PROTO = PROTO_MESIF), with random backpressure on every
link (client valid gaps and ready, SNP ready included, memory channels).

Every port reads and writes every pool line (ehn_share_traffic.py: per-port slices of each
line, values named by port and sequence number), so lines move between owners and sharers
through Fwd-GetS, Fwd-GetM, Inv and relayed INV_ACKs; in edge-pair the RC port's GetV and
PutV snoop the MESI owner. Checked: every load against the test's own values, memory after
a final flush, and every message by the scoreboard.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_share_traffic import EhnShareTraffic

SEED = 2113
OPS_TOTAL = 2400        # operations over all ports: 1200 per port in edge-pair, 300 in soc-cluster


@pyuvm.test()
class ShareMesif(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.proto = D.PROTO_MESIF
        cfg.backpressure = True

    async def body(self):
        n_lines = min(8, self.cfg.sf_ways)
        traffic = EhnShareTraffic(self, self.cfg.seed, n_lines)
        await traffic.run(OPS_TOTAL // self.cfg.n_ccp)
        await traffic.flush()
        await self.drain()
        traffic.check_memory()
        self.logger.info(traffic.summary())
        self.check(traffic.loads_checked > 0, "no load was checked")
