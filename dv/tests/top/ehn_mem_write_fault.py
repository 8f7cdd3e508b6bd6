"""Shared parts of the tests of the memory interface's ended and lost writes
(doc/units/memory_interface.rst, Write channel and B responses, errors and freeing;
doc/units/safety.rst, Fault sources and classes).

- Ports: the writers are release-consistency ports, whose full-line stores go to the home as
  PutV with all 64 byte enables (doc/protocol.rst, PV1); where the configuration has fewer RC
  ports than a test needs, configure_writers() programs ports 0, 1, ... RC (HN_PORTCFGn.CLASS
  in the bring-up, as rc_getv_putv does for port 5). The reader is the first MESI-class port
  that is not a writer (its reads are GetS).
- Lines: line_on_port() walks line addresses from a base until the memory port of the line
  (the page's Address interleave, mem_port_of) is the one asked for; same_awid_line() finds a
  line with the same low eight line bits (the same AWID, Write channel) on the same memory
  port, 256 lines further on at a time.
- stage() makes a writer hold a line dirty with the given 64 bytes (GetV, then the store);
  put() writes it back with PutV (a replacement, or with keep a release that keeps the line
  valid) and returns (cycle of the answer, answered with RSPH_ERR).
- aw_cycle() / b_given() read the memory agent's logs (the AW handshake of a line's n-th
  write; whether n writes of the line have had their B, which is when the agent makes them
  visible).

Every expected value comes from the page and the test's own data, never from the design.
"""

from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_throughput import mem_port_of

LINE = 64
AWID_LINES = 256        # lines with the same low eight line bits are 256 lines apart


def line_data(tag):
    """64 bytes that differ from the initial pattern and from every other tag's."""
    return bytes((tag * 37 + 11 * i + 5) & 0xFF for i in range(LINE))


class EhnMemWriteFaultTest(EhnBaseTest):
    N_WRITERS = 1

    def configure(self, cfg):
        cfg.watchdog_cycles = 20000
        self.configure_writers(cfg)

    def configure_writers(self, cfg):
        rc = [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]
        if len(rc) < self.N_WRITERS:
            cfg.rc_extra = (1 << self.N_WRITERS) - 1

    def writers(self):
        return [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)][:self.N_WRITERS]

    def reader(self):
        w = set(self.writers())
        return next(p for p in range(self.cfg.n_ccp) if p not in w and not self.cfg.port_rc(p))

    def line_on_port(self, base, port, skip=()):
        addr = base
        while mem_port_of(addr >> 6, self.cfg.n_mem) != port or addr in skip:
            addr += LINE
        return addr

    def same_awid_line(self, addr):
        port = mem_port_of(addr >> 6, self.cfg.n_mem)
        other = addr + AWID_LINES * LINE
        while mem_port_of(other >> 6, self.cfg.n_mem) != port:
            other += AWID_LINES * LINE
        return other

    @staticmethod
    def mem_of(mems, addr, n_mem):
        return mems[mem_port_of(addr >> 6, n_mem)]

    def mem(self, addr):
        return self.mem_of(self.env.mem, addr, self.cfg.n_mem)

    async def stage(self, port, addr, data):
        cache = self.env.ccp[port].cache
        await cache.write(addr, data)

    async def put(self, port, addr, keep=False):
        """PutV of a staged line; (cycle of its answer, answered RSPH_ERR). keep: by a
        release, which writes back every dirty line of the port and keeps them valid (so a
        later store to the line needs no GetV); else by a replacement of this line alone."""
        cache = self.env.ccp[port].cache
        errs = len(cache.err_answers)
        if keep:
            await cache.release()
        else:
            await cache.evict(addr)
        failed = any(line == addr for _, line, _ in cache.err_answers[errs:])
        return self.env.engine.cycle, failed

    def aw_cycle(self, addr, n=1):
        """Cycle of the AW handshake of the n-th write of the line, or None."""
        hits = [c for c, _, a in self.mem(addr).aw_cycles if a == addr]
        return hits[n - 1] if len(hits) >= n else None

    def b_given(self, addr, n=1):
        """The line's first n writes have had their B (the agent made them visible)."""
        return sum(1 for a, _ in self.mem(addr).write_log if a == addr) >= n

    async def wait_for(self, cond, limit, step=2):
        """Wait until cond() holds (True) or `limit` cycles have passed (False)."""
        waited = 0
        while not cond():
            if waited >= limit:
                return False
            await self.cycles(step)
            waited += step
        return True
