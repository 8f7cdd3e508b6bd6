"""A deliberately non-SC client agent for the litmus runner: a store enters a per-port
store buffer and returns at once; the buffer writes one entry to the shared memory after
each random interval, choosing among the oldest entries of each address at random (stores
to different locations leave in any order, stores to one location in program order). A
load returns the newest buffered store of its own port to the address (forwarding within
the port) and otherwise memory: other ports never see buffered stores. fence() writes the
whole buffer out in order. This allows the store-to-load and store-to-store reorderings
that SC forbids, so the runner must report SB, MP, R, S and 2_2W outcomes SC forbids."""

from fake_sc_port import UNWRITTEN


class FakeStoreBufferPort:
    def __init__(self, port, memory, sim, rng, max_drain_delay=24, max_latency=2):
        self.port = port
        self.memory = memory
        self.sim = sim
        self.rng = rng
        self.max_drain_delay = max_drain_delay
        self.max_latency = max_latency
        self.buffer = []              # (addr, value), oldest first
        self.stopped = False

    async def load(self, addr):
        await self.sim.delay(self.rng.randint(0, self.max_latency))
        for baddr, value in reversed(self.buffer):
            if baddr == addr:
                return value
        return self.memory.get(addr, UNWRITTEN | addr)

    async def store(self, addr, value):
        self.buffer.append((addr, value))
        await self.sim.delay(self.rng.randint(0, self.max_latency))

    async def fence(self):
        for addr, value in self.buffer:
            self.memory[addr] = value
        self.buffer.clear()

    def _drain_one(self):
        oldest = [i for i, (addr, _) in enumerate(self.buffer)
                  if all(b[0] != addr for b in self.buffer[:i])]
        addr, value = self.buffer.pop(self.rng.choice(oldest))
        self.memory[addr] = value

    async def drain_loop(self):
        """Runs until stopped is set: writes one buffered store per random interval."""
        while not self.stopped:
            await self.sim.delay(self.rng.randint(1, self.max_drain_delay))
            if self.buffer:
                self._drain_one()
