"""stalled_client_kinds: a requester that stops taking DAT while the other ports stream reads,
forwarded lines and atomics, one kind at a time; the others' rate must hold for each kind
(doc/architecture.rst design rule: no resource that one client can stop is shared with the
other clients; doc/units/direct_transfer.rst: one requester that stops taking DAT holds only
its own lines; doc/units/atomic.rst: a stalled requester stops only its own atomics).

The stalled requester v is the first MESI-class port; it holds hdat ready low for a bounded
time (doc/coherent_port.rst, ordering rule 3) with N = max(2, TRK_DEPTH / (2 x N_CCP)) of its
own requests of the kind waiting for DATA. Lines are new consecutive line addresses (each
phase gives its lines up, so no set fills); a shadow of every line (initial pattern and the
test's stores and atomics) checks every load and every atomic's old line; memory is checked
after a final flush; the scoreboard checks every grant.

Kinds, each with a baseline (v idle) and a stalled phase (v's hdat held, SETTLE cycles, then
the measurement):

- read: the other ports run T threads each (T = (TRK_DEPTH - N) / (N_CCP - 1) - 2, at least
  one: the others' requests fit in the tracker beside v's N, as in dat_stall_stream), each a
  load of its own line and its replacement in a loop; v's N requests are loads
  of lines no one holds. Rate: the others' completions per cycle over WINDOW cycles.
- forward: v first stores to POOL(cfg) = 64 x (N_CCP - 1) lines (M, dirty); then the other
  ports read them (line i by other port i mod (N_CCP - 1), T readers per port over its
  share), each DATA a line forwarded from v's answer (v's SNP and cdat links keep working
  while its hdat is held).
  Rate: lines per cycle between the first and last tenth of the reads' completions. v's N
  requests: where another MESI-class port w exists (soc-cluster), loads of lines w holds
  in M, so that forwarded lines wait for v in direct transfer's forwarded lane; in edge-pair
  (no second MESI-class port, so no line can be forwarded to v) loads of lines no one holds.
- atomic: the other ports run T threads, each a 64-bit far ADD to the first word of its own
  line in a loop (old line checked, the shadow advanced by the operand); v's N requests are
  atomics on lines of its own. Rate: completions per cycle over WINDOW cycles.

None of v's requests may complete while its hdat is held. ``METRIC stalled_client_rate_ratio``
(the same figure as stalled_client's, here for these kinds): the worst of the three ratios
(stalled rate over baseline), target >= 0.9, judged in every configuration; every kind's
ratio is logged. The faults caught: a shared line park or decided-line register that a
requester's held DAT blocks for every port (forwarded lane, atomic old-line return, memory
streams).

Cycles: about 15,000 plus the clearing sweep in either configuration (soc-cluster about
19,000).
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_defs import D
from dv.tests.top.ehn_containment import LINE, SETTLE, EhnContainmentTest
from dv.tests.top.ehn_throughput import steady_rate

SEED = 6141
REGION = 0x6_8000_0000
POOL_PER_PORT = 64
MASK64 = (1 << 64) - 1


@pyuvm.test()
class StalledClientKinds(EhnContainmentTest):
    SEED = SEED

    def fresh_lines(self, n):
        """n new consecutive lines (consecutive sets; no phase holds enough to fill one)."""
        out = [REGION + (self.next_line + k) * LINE for k in range(n)]
        self.next_line += n
        return out

    async def body(self):
        cfg = self.cfg
        self.setup_lines()
        self.next_line = 0
        await self.wait_sweep()
        for m in self.env.mem:
            m.set_read_timing(latency=100)
        self.n_held = max(2, cfg.trk_depth // (2 * cfg.n_ccp))
        self.n_threads = max(1, (cfg.trk_depth - self.n_held) // len(self.others) - 2)
        ratios = {}
        ratios["read"] = await self.kind_read()
        ratios["forward"] = await self.kind_forward()
        ratios["atomic"] = await self.kind_atomic()
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        await self.memory_quiet()
        self.check_memory()
        self.ratio_metric("stalled_client_rate_ratio", ratios)

    # -- holding v's DAT ------------------------------------------------------------------
    async def hold(self, make_held):
        """v's hdat held and its requests started; returns (tasks, completions before)."""
        v = self.victim
        self.env.ccp[v].driver.hold_ready("hdat", True)
        tasks = [cocotb.start_soon(c) for c in make_held()]
        return tasks, self.env.ccp[v].cache.completed

    async def release(self, what, tasks, c0):
        v = self.victim
        done = self.env.ccp[v].cache.completed - c0
        self.check(done == 0, f"{what}: hdat held at port {v}: {done} of its requests "
                              f"completed while held")
        self.env.ccp[v].driver.hold_ready("hdat", False)
        await Combine(*tasks)

    async def windowed(self, what, start, stop, make_held):
        """Baseline and stalled rates of a closed-loop workload (completions per cycle)."""
        others = lambda: self.completed(self.others)  # noqa: E731
        start()
        await self.cycles(300)
        base = await self.window_rate(others)
        tasks, c0 = await self.hold(make_held)
        await self.cycles(SETTLE)
        rate = await self.window_rate(others)
        await self.release(what, tasks, c0)
        await stop()
        self.logger.info(f"{what}: baseline {base:.4f}, hdat held at port {self.victim} "
                         f"{rate:.4f} completions/cycle on ports {self.others}")
        return rate / base if base else 0.0

    # -- read ------------------------------------------------------------------------------
    async def kind_read(self):
        v = self.victim

        def held():
            return [self.load(v, ln) for ln in self.fresh_lines(self.n_held)]

        async def stop():
            await self.stop_workload()
            for ln in list(self.shadow):
                await self.env.ccp[v].cache.evict(ln)

        return await self.windowed(
            "read", lambda: self.start_workload(threads=self.n_threads, loads_only=True),
            stop, held)

    # -- atomic ----------------------------------------------------------------------------
    async def add64(self, port, line, operand):
        old, poison, failed = await self.env.ccp[port].cache.atomic(
            line, D.AOP_ADD, D.ASIZE_64, operand)
        exp = bytes(self.value(line))
        self.check(not failed and not poison and old == exp,
                   f"port {port} atomic ADD on line {line:#x}: old line {old.hex()} "
                   f"(poisoned {poison}, failed {failed}), expected {exp.hex()}")
        word = (int.from_bytes(exp[:8], "little") + operand) & MASK64
        self.value(line)[:8] = word.to_bytes(8, "little")

    async def atomic_loop(self, port, line, rng):
        while not self.stop:
            await self.add64(port, line, rng.getrandbits(32))

    async def kind_atomic(self):
        v = self.victim
        rng = random.Random(f"{self.cfg.seed}-atomic")
        loops = []

        def start():
            self.stop = False
            for p in self.others:
                for ln in self.fresh_lines(self.n_threads):
                    loops.append(cocotb.start_soon(
                        self.atomic_loop(p, ln, random.Random(rng.getrandbits(32)))))

        async def stop():
            self.stop = True
            await Combine(*loops)

        def held():
            return [self.add64(v, ln, k + 1) for k, ln in
                    enumerate(self.fresh_lines(self.n_held))]

        return await self.windowed("atomic", start, stop, held)

    # -- forward ---------------------------------------------------------------------------
    async def pool_rate(self, pool):
        """The other ports read the pool, each with n_threads readers over its share, so
        that they never need the tracker entries the held requests occupy (as for the
        closed-loop kinds)."""
        done = []
        shares = {p: pool[k::len(self.others)] for k, p in enumerate(self.others)}

        async def reader(port, lines):
            while lines:
                line = lines.pop(0)
                await self.load(port, line)
                done.append(self.env.engine.cycle)

        tasks = [cocotb.start_soon(reader(p, ls)) for p, ls in shares.items()
                 for _ in range(self.n_threads)]
        await Combine(*tasks)
        rate, lo, hi = steady_rate(done)
        self.check(rate is not None, f"forward: {len(done)} reads, no window to measure")
        return rate or 0.0, lo, hi

    async def forward_phase(self, stalled):
        v = self.victim
        rng = random.Random(f"{self.cfg.seed}-fwd-{stalled}")
        pool = self.fresh_lines(POOL_PER_PORT * len(self.others))
        await Combine(*[cocotb.start_soon(self.store(v, ln, rng)) for ln in pool])
        held_lines = []
        tasks, c0 = [], 0
        if stalled:
            mesi = [p for p in self.others if not self.cfg.port_rc(p)]
            held_lines = self.fresh_lines(self.n_held)
            if mesi:
                w = mesi[0]
                await Combine(*[cocotb.start_soon(self.store(w, ln, rng))
                                for ln in held_lines])
            tasks, c0 = await self.hold(lambda: [self.load(v, ln) for ln in held_lines])
            await self.cycles(SETTLE)
        rate, lo, hi = await self.pool_rate(pool)
        if stalled:
            await self.release("forward", tasks, c0)
        self.logger.info(f"forward ({'hdat held at port ' + str(v) if stalled else 'baseline'}"
                         f"): {len(pool)} lines forwarded from port {v}, {rate:.4f} lines/cycle "
                         f"in cycles {lo}..{hi}")
        for p in range(self.cfg.n_ccp):
            c = self.env.ccp[p].cache
            if c.rc:
                await c.acquire()
            for ln in pool + held_lines:
                await c.evict(ln)
        return rate

    async def kind_forward(self):
        base = await self.forward_phase(False)
        rate = await self.forward_phase(True)
        return rate / base if base else 0.0
