"""hot_line_write_throughput: many PutMs and atomics to a few lines against a 100-cycle B, while
other ports write back lines of their own: no port stalls behind another line's write.

No unit page states an aim for this figure (doc/units/memory_interface.rst gives none); the
aim used is the design rule's wording, no port stalls behind another line's write
(doc/architecture.rst: no resource that one client can stop is shared with the other
clients), made a figure as for stalled_client_rate_ratio: the cold ports' write-back rate
with the hot-line traffic running, over their rate alone, at least 0.9.

Ports. Hot ports: the MESI-class ports, or, without an RC port, the lower half of the ports;
cold ports: the RC ports, or the upper half (edge-pair: port 0 hot, the RC port 1 cold;
soc-cluster: ports 0-3 hot, 4-7 cold). Every memory port: reads 100 cycles, B 100 cycles
after the last W beat (dv/agents/mem/mem_agent.py; a write is visible at its B).

Hot traffic: HOT_LINES lines (in two snoop-filter sets), THREADS threads per hot port, thread
k on hot line k mod HOT_LINES, each in a loop: an 8-byte store (GetM), the line's replacement
(PutM), a 64-bit far ADD on the line. Every write of a hot line goes to memory behind the
previous write of the same line (doc/units/memory_interface.rst, Ordering: writes of one line
reach memory in acceptance order). Their values are checked by the scoreboard's model (every
grant's data, every atomic's old line, every memory write) and, at the end, memory's copy of
each hot line against the model's memory image; the test keeps no image of them.

Cold traffic: THREADS threads per cold port, each on a line of its own in its own set: a
full-line store (GetM, or GetV and a store on an RC port) and its write-back (PutM, or the
release's PutV) in a loop. The test keeps each cold line's value; memory is compared with it
at the end.

Phases: the cold ports alone, their completions per cycle over WINDOW cycles (baseline);
then the hot traffic starts, and after SETTLE cycles the cold ports' completions are counted
over WINDOW cycles again, together with the memory writes of the hot lines (logged as hot-line
writes per cycle). ``METRIC hot_line_write_throughput``: the ratio, target >= 0.9, judged in
every configuration. Fails besides when no write of a hot line reaches memory in the window
(the hot traffic must load the memory port while it is measured). The fault caught: a write
of a line that waits for the previous write's B at the head of its memory port's write queue,
stalling every later write of that port (the cold ports' write-backs) for about one B
latency per hot write.

Cycles: about 6,000 plus the clearing sweep in either configuration.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_defs import D
from dv.tests.top.ehn_containment import (LINE, RATIO_TARGET, SETTLE, WINDOW,
                                          EhnContainmentTest)

SEED = 6151
REGION = 0x6_C000_0000
HOT_LINES = 2
THREADS = 4


@pyuvm.test()
class HotLineWriteThroughput(EhnContainmentTest):
    SEED = SEED

    def split_ports(self):
        cfg = self.cfg
        rc = [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]
        if rc:
            return [p for p in range(cfg.n_ccp) if p not in rc], rc
        half = cfg.n_ccp // 2
        return list(range(half)), list(range(half, cfg.n_ccp))

    async def body(self):
        cfg = self.cfg
        self.setup_lines()
        await self.wait_sweep()
        for m in self.env.mem:
            m.set_read_timing(latency=100)
            m.set_write_timing(latency=100)
        hot, cold = self.split_ports()
        self.hot_lines = [REGION + (k * (cfg.sf_sets // 2 + 1) % cfg.sf_sets) * LINE
                          for k in range(HOT_LINES)]
        self.stop_cold = False
        self.stop_hot = False
        rng = random.Random(cfg.seed)
        cold_tasks = []
        for p in cold:
            for ln in self.fresh_lines(THREADS):
                cold_tasks.append(cocotb.start_soon(
                    self.cold_loop(p, ln, random.Random(rng.getrandbits(32)))))
        count = lambda: self.completed(cold)  # noqa: E731
        await self.cycles(300)
        base = await self.window_rate(count)
        self.logger.info(f"cold ports {cold} alone: {base:.4f} completions/cycle")
        hot_tasks = [cocotb.start_soon(self.hot_loop(p, self.hot_lines[k % HOT_LINES],
                                                     random.Random(rng.getrandbits(32))))
                     for p in hot for k in range(THREADS)]
        await self.cycles(SETTLE)
        w0 = self.hot_writes()
        h0 = self.completed(hot)
        rate = await self.window_rate(count)
        hot_rate = (self.hot_writes() - w0) / WINDOW
        self.logger.info(f"hot ports {hot}: {self.completed(hot) - h0} requests completed in "
                         f"the window, {self.hot_writes()} hot-line memory writes so far")
        self.logger.info(f"cold ports {cold} with hot-line traffic from ports {hot}: "
                         f"{rate:.4f} completions/cycle; {hot_rate:.4f} memory writes of the "
                         f"{HOT_LINES} hot lines per cycle")
        self.check(hot_rate > 0, "no memory write of a hot line in the window: the hot "
                                 "traffic did not reach memory")
        self.stop_hot = True
        await Combine(*hot_tasks)
        self.stop_cold = True
        await Combine(*cold_tasks)
        for p in range(cfg.n_ccp):
            c = self.env.ccp[p].cache
            if c.rc:
                await c.release()
            for ln in list(self.shadow) + self.hot_lines:
                await c.evict(ln)
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        await self.memory_quiet()
        self.check_memory()
        model = self.env.scoreboard.model
        for ln in self.hot_lines:
            got = self.env.store.line(ln)
            want = model.lines[ln >> 6].mem
            self.check(got == want, f"hot line {ln:#x}: memory holds {got.hex()} after every "
                                    f"holder gave it up, the model's memory image "
                                    f"{want.hex()}")
        self.logger.info(f"{self.hot_writes()} memory writes of the hot lines in all")
        ratio = rate / base if base else 0.0
        ok = self.metric("hot_line_write_throughput", round(ratio, 3), "ratio", ">=",
                         RATIO_TARGET)
        self.check(ok, f"hot_line_write_throughput {ratio:.3f} below {RATIO_TARGET} ("
                       f"cold ports {base:.4f} alone, {rate:.4f} with the hot-line writes)")

    def hot_writes(self):
        hot = set(self.hot_lines)
        return sum(1 for m in self.env.mem for _, _, a in m.aw_cycles if a in hot)

    async def cold_loop(self, port, line, rng):
        cache = self.env.ccp[port].cache
        while not self.stop_cold:
            data = bytes(rng.getrandbits(8) for _ in range(LINE))
            await cache.write(line, data)
            self.value(line)[:] = data
            if cache.rc:
                await cache.release()
            else:
                await cache.evict(line)

    async def hot_loop(self, port, line, rng):
        cache = self.env.ccp[port].cache
        while not self.stop_hot:
            off = rng.randrange(8, LINE, 8)
            await cache.write(line + off, bytes(rng.getrandbits(8) for _ in range(8)))
            await cache.evict(line)
            _, _, failed = await cache.atomic(line, D.AOP_ADD, D.ASIZE_64,
                                              rng.getrandbits(16))
            self.check(not failed, f"port {port}: atomic on hot line {line:#x} failed")
