"""dat_stall_stream: one requester stops taking DAT while the other ports stream reads.

The other ports run read-miss streams on their own lines (T threads per port, each a load
of a line no one else holds and its replacement, in a loop; T fills the tracker but for the
stopped requester's share: (TRK_DEPTH - B) / ports - 2). Their DATA rate with the
requester idle is the baseline. Then the requester (the first MESI-class port) holds hdat
ready low and reads B = max(2, TRK_DEPTH / (2 * N_CCP)) lines no one holds; after SETTLE
cycles the others' DATA lines are counted over the window. None of the B reads may
complete while held. The hold is released, the B reads complete with the memory's data,
memory is checked after a final flush.
``METRIC dat_stall_stream_rate_ratio``: the others' DATA rate with the requester stopped
over the baseline, target >= 0.9 (the same aim as stalled_client_rate_ratio). Fails when
missed and on any data or scoreboard error.
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.tests.top.ehn_containment import SETTLE, EhnContainmentTest

SEED = 3302


@pyuvm.test()
class DatStallStream(EhnContainmentTest):
    SEED = SEED

    async def body(self):
        self.setup_lines()
        await self.wait_sweep()
        cfg = self.cfg
        burst = max(2, cfg.trk_depth // (2 * cfg.n_ccp))
        threads = max(1, (cfg.trk_depth - burst) // len(self.others) - 2)
        self.start_workload(threads=threads, lines_per_thread=2, loads_only=True)
        await self.cycles(300)
        others = lambda: self.delivered(self.others)  # noqa: E731
        base = await self.window_rate(others)
        self.logger.info(f"baseline: {base:.4f} DATA lines/cycle on ports {self.others} "
                         f"({threads} threads each)")
        v = self.victim
        cache = self.env.ccp[v].cache
        drv = self.env.ccp[v].driver
        drv.hold_ready("hdat", True)
        held = [cocotb.start_soon(self.load(v, ln)) for ln in self.fresh_lines(burst)]
        c0 = cache.completed
        await self.cycles(SETTLE)
        rate = await self.window_rate(others)
        done = cache.completed - c0
        self.logger.info(f"hdat held at port {v}: {rate:.4f} DATA lines/cycle on the other "
                         f"ports; {done} of its {burst} reads completed")
        self.check(done == 0, f"hdat held at port {v}: {done} of its reads completed")
        drv.hold_ready("hdat", False)
        await Combine(*held)
        await self.stop_workload()
        for ln in list(self.shadow):
            await cache.evict(ln)
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        await self.memory_quiet()
        self.check_memory()
        self.ratio_metric("dat_stall_stream_rate_ratio", {"hdat": rate / base if base else 0})
