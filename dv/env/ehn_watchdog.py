"""Cycle watchdog: fails the test when no transaction completes for ``limit`` cycles.

Completions that count: a coherent-port request completed at its client, a memory burst
answered, an APB access finished (each agent calls kick()). The check runs every limit/8
cycles (a Timer, no per-cycle work), so it fires between limit and limit*9/8 cycles after
the last completion. A firing watchdog raises in its own task, which fails the test.
"""

from cocotb.triggers import Timer


class EhnWatchdog:
    def __init__(self, cycle, period_ps, limit, describe):
        self.cycle = cycle              # callable() -> current cycle
        self.period_ps = period_ps
        self.limit = limit
        self.describe = describe        # callable() -> text on what is outstanding
        self.last = 0
        self.paused = False

    def kick(self):
        self.last = self.cycle()

    async def run(self):
        step = max(1, self.limit // 8)
        self.last = self.cycle()
        while True:
            await Timer(step * self.period_ps, "ps")
            if self.paused:
                self.last = self.cycle()
                continue
            idle = self.cycle() - self.last
            if idle > self.limit:
                raise AssertionError(
                    f"watchdog: no transaction completed for {idle} cycles (limit "
                    f"{self.limit}, last completion at cycle {self.last}, now "
                    f"{self.cycle()}); outstanding: {self.describe()}")
