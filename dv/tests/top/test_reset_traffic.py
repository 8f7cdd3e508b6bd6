"""reset_traffic: both resets asserted in the middle of random traffic, then a clean restart.

Random traffic with backpressure runs on one set of lines; at a random cycle both resets
are asserted (asynchronously), held 8 APB cycles and released; the clients lose their
lines and outstanding requests, the memory agents drop what is in flight and keep their
contents. After the MESI bring-up, random traffic on a disjoint set of lines must run to
completion with every load, the final memory contents and the scoreboard checked.
The scoreboard is told of the reset through on_reset() (its model starts again); the lines
before and after the reset are disjoint, so memory contents left by the cut traffic do not
matter to the checks after it.
"""

import random

import cocotb
import pyuvm

from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_traffic import EhnTraffic

SEED = 1505


@pyuvm.test()
class ResetTraffic(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.backpressure = True

    async def body(self):
        rng = random.Random(self.cfg.seed)
        per_port = 4
        before = EhnTraffic(self, rng.getrandbits(32), lines_per_port=per_port)
        cocotb.start_soon(before.run(400))
        cut = rng.randint(600, 1500)
        await self.cycles(cut)
        busy = sum(a.cache.outstanding() for a in self.env.ccp)
        self.logger.info(f"reset at cycle {self.env.engine.cycle} with {busy} requests "
                         f"outstanding")
        before.cancel()
        sb = self.env.scoreboard
        if sb is not None:
            if hasattr(sb, "on_reset"):
                sb.on_reset()
            else:
                self.env.error("the scoreboard has no on_reset(): traffic after a reset "
                               "cannot be checked by it")
        await self.env.reset()
        await self.bringup()
        after = EhnTraffic(self, rng.getrandbits(32), lines_per_port=per_port,
                           set_base=self.cfg.n_ccp * per_port)
        await after.run(48)
        await after.flush()
        await self.drain()
        after.check_memory()
        self.check(after.ops > 0, "no traffic after the reset")
