"""reset_traffic: both resets asserted in the middle of random traffic; after the reset the
same lines are used again.

Random traffic with backpressure runs on a set of lines. From a random cycle on, the test
waits for a cycle in which some line is held by a client and some request is outstanding
(checked every cycle, while the traffic still runs), and asserts both resets there
(asynchronously), held 8 APB cycles and released; the clients lose their lines and
outstanding requests, the memory agents drop what is in flight and keep their contents.
After the MESI bring-up, each line that was held or had a request outstanding at the reset is
first read once from another port (port p takes port p+1's lines), and then random traffic
runs to completion on the same lines, so that a line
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
from cocotb.triggers import Combine

from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_traffic import EhnTraffic

SEED = 1505
PER_PORT = 4
CUT_WAIT = 20000    # cycles to look for the reset's cycle after the drawn one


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
        traffic = cocotb.start_soon(before.run(400))
        await self.cycles(rng.randint(600, 1500))
        # the reset is placed in a cycle that has a held line and an outstanding request
        waited = 0
        held, busy = self.held_lines(before)
        while not (held and busy) and not traffic.done() and waited < CUT_WAIT:
            await self.cycles(1)
            waited += 1
            held, busy = self.held_lines(before)
        self.logger.info(f"reset at cycle {self.env.engine.cycle} ({waited} cycles after the "
                         f"drawn cycle): {len(held)} lines held, {len(busy)} with a request "
                         f"outstanding")
        self.check(held and busy, f"no cycle with a line held and a request outstanding found "
                                  f"(traffic done: {traffic.done()}, {waited} cycles waited): "
                                  f"nothing is revisited after the reset")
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
        # every line held or in flight at the reset is looked up again first, from its new port
        first = held | busy
        revisits = [cocotb.start_soon(after.load(p, line))
                    for p, lines in after.lines.items() for line in lines if line in first]
        self.check(len(revisits) == len(first), f"{len(revisits)} revisits for {len(first)} "
                                                f"lines held or in flight at the reset")
        if revisits:
            await Combine(*revisits)
        await after.run(48)
        await after.flush()
        await self.drain()
        after.check_memory()
        self.check(after.ops > 0, "no traffic after the reset")
        revisited = {line for lines in after.lines.values() for line in lines}
        self.logger.info(f"after the reset: {len(revisits)} lines read again first, then "
                         f"{after.ops} operations on {len(revisited)} lines, "
                         f"{len(held & revisited)} of them held and {len(busy & revisited)} "
                         f"in flight at the reset")
