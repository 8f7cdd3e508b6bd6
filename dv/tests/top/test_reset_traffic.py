"""reset_traffic: both resets asserted in the middle of random traffic; after the reset the
same lines are used again.

Random traffic with backpressure runs on a set of lines; at a random cycle both resets are
asserted (asynchronously), held 8 APB cycles and released; the clients lose their lines and
outstanding requests, the memory agents drop what is in flight and keep their contents.
After the MESI bring-up, random traffic runs to completion on the same lines, each port now
on the lines another port used before the reset (port p takes port p+1's), so that a line
held, owned or in flight before the reset is looked up again from another port: any
directory, tracker, snoop or write-back-buffer state that survived the reset shows up as a
snoop to a client that holds nothing, a wrong grant or stale data. Every load, the final
memory contents and the scoreboard are checked as in random_mix.

Expected values after the reset: a line's value is what the memory agent holds once the
resets are asserted (the clients lost their copies; a write in flight may or may not have
reached memory), then changed by the test's own stores. The scoreboard is told of the reset
through on_reset() with the memory agent's contents, and it reports a line with no write in
flight whose memory contents differ from its image at the reset.
"""

import random

import cocotb
import pyuvm

from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_traffic import EhnTraffic

SEED = 1505
PER_PORT = 4


@pyuvm.test()
class ResetTraffic(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.backpressure = True

    def held_lines(self, traffic):
        """(lines held in a non-I state, lines with a request outstanding) at this moment."""
        held, busy = set(), set()
        for p, lines in traffic.lines.items():
            cache = self.env.ccp[p].cache
            for line in lines:
                if cache.line_state(line) != "I":
                    held.add(line)
                if line in cache.busy:
                    busy.add(line)
        return held, busy

    async def body(self):
        rng = random.Random(self.cfg.seed)
        n = self.cfg.n_ccp
        before = EhnTraffic(self, rng.getrandbits(32), lines_per_port=PER_PORT)
        cocotb.start_soon(before.run(400))
        cut = rng.randint(600, 1500)
        await self.cycles(cut)
        held, busy = self.held_lines(before)
        self.logger.info(f"reset at cycle {self.env.engine.cycle}: {len(held)} lines held, "
                         f"{len(busy)} with a request outstanding")
        self.check(held and busy, "the reset found no line held or no request outstanding: "
                                  "nothing is revisited after it")
        before.cancel()
        sb = self.env.scoreboard
        store = self.env.store
        if sb is not None:
            sb.on_reset(mem_line=store.line)
        await self.env.reset()
        await self.bringup()
        after = EhnTraffic(self, rng.getrandbits(32), lines_per_port=PER_PORT)
        after.lines = {p: list(before.lines[(p + 1) % n]) for p in range(n)}
        for lines in after.lines.values():
            for line in lines:
                after.shadow[line] = bytearray(store.line(line))
        await after.run(48)
        await after.flush()
        await self.drain()
        after.check_memory()
        self.check(after.ops > 0, "no traffic after the reset")
        revisited = {line for lines in after.lines.values() for line in lines}
        self.logger.info(f"after the reset: {after.ops} operations on {len(revisited)} lines, "
                         f"{len(held & revisited)} of them held and {len(busy & revisited)} "
                         f"in flight at the reset")
