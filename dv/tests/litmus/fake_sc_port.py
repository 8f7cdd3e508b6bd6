"""A client agent for the litmus runner on a shared Python memory that is sequentially
consistent: each load and store takes effect at one instant, between two random delays,
and the caller awaits it. Addresses never stored read as a non-zero pattern, so that a
runner that skipped the initial stores would be seen."""

UNWRITTEN = 0x5A5A_0000_0000_0000


class FakeScPort:
    def __init__(self, port, memory, sim, rng, max_latency=6):
        self.port = port
        self.memory = memory          # addr -> value, shared by every port
        self.sim = sim
        self.rng = rng
        self.max_latency = max_latency
        self.log = []                 # (operation, addr, value) in the order performed

    async def _latency(self):
        await self.sim.delay(self.rng.randint(0, self.max_latency))

    async def load(self, addr):
        await self._latency()
        value = self.memory.get(addr, UNWRITTEN | addr)
        self.log.append(("load", addr, value))
        await self._latency()
        return value

    async def store(self, addr, value):
        await self._latency()
        self.memory[addr] = value
        self.log.append(("store", addr, value))
        await self._latency()

    async def fence(self):
        self.log.append(("fence", None, None))
