"""random_mix: random loads, stores and replacements from every coherent port at once,
with random backpressure on every link (client valid gaps and ready, memory channels).

Each port works on its own lines (see ehn_traffic.py for the restrictions while snoops are
not built); the edge-pair RC port issues GetV and PutV. Every load is checked against the
data shadow, memory against the shadow after a final flush, and every message by the
scoreboard.
"""

import pyuvm

from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_traffic import EhnTraffic

SEED = 1404
OPS_PER_PORT = 400


@pyuvm.test()
class RandomMix(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.backpressure = True

    async def body(self):
        traffic = EhnTraffic(self, self.cfg.seed, lines_per_port=8)
        await traffic.run(OPS_PER_PORT)
        await traffic.flush()
        await self.drain()
        traffic.check_memory()
        self.logger.info(f"{traffic.ops} operations, {traffic.loads_checked} loads checked")
