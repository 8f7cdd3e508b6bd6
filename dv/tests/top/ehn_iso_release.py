"""Leaving isolation as doc/units/safety.rst (Port isolation) says, for the ports of a test.

run(ports): each port's client is reset (its caches are empty afterwards and it holds no
line: the lines it held are lost to the model and to its own records), the isolation sweep is
waited for (HN_ISO_SWEEP.BUSY 0: an HN_ISO_CLR while it runs is refused), then HN_STATUS.IDLE;
then HN_ISO_CLR releases the ports one at a time, each write completing without PSLVERR and
HN_ISO reading back without the port. reads_ok({port: line}): each released port reads a
fresh line and must get the memory's data unpoisoned, then gives the line up. Problems are
returned as text (empty: all as expected).
"""


class IsoRelease:
    def __init__(self, test, regs, raw=None):
        self.test = test
        self.env = test.env
        self.regs = regs
        self.raw = raw              # RawReqs whose txnid the reset caches must not use

    async def run(self, ports, lost_lines=()):
        problems = []
        for p in ports:
            agent = self.env.ccp[p]
            for ln in lost_lines:
                agent.cache.lost_lines.add(ln)
            agent.reset()
            agent.driver.start_ready()
        if self.raw is not None:
            self.raw.install()
        left, done = await self.regs.wait_sweep_done()
        if not done:
            problems.append(f"HN_ISO_SWEEP.BUSY still 1 after {len(left)} reads (SETS_LEFT "
                            f"{left[:3]} .. {left[-3:]})")
            return problems
        if not await self.regs.wait_idle():
            problems.append("HN_STATUS.IDLE not 1 after the isolated clients' reset")
        for p in ports:
            before = await self.regs.iso()
            await self.regs.iso_clr(1 << p)
            after = await self.regs.iso()
            if after != before & ~(1 << p):
                problems.append(f"HN_ISO {before:#x} then HN_ISO_CLR of port {p}: HN_ISO reads "
                                f"{after:#x}, expected {before & ~(1 << p):#x}")
        return problems

    async def reads_ok(self, lines):
        problems = []
        for p, ln in lines.items():
            c = self.env.ccp[p].cache
            data, poison = await c.read(ln)
            if data != self.env.store.line(ln) or poison:
                problems.append(f"port {p} after leaving isolation: read of {ln:#x} returned "
                                f"other data or poison {poison}")
            if c.rc:
                await c.acquire()
            else:
                await c.evict(ln)
        return problems
