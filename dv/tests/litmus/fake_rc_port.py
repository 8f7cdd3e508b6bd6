"""A release-consistency client agent for the litmus runner on a shared Python memory: a
cache of copies (value, dirty) per address; a plain store writes the copy, a plain load
returns the copy or fetches one; fence() writes every dirty copy back and drops every
copy. Before each access a dirty copy may be written back and a clean one dropped at
random, and again after it (replacements), so plain stores reach memory in any order. ``lose_on_fence`` makes
fence() drop a dirty copy without writing it (a lost store), for the negative test."""

UNWRITTEN = 0x5A5A_0000_0000_0000


class FakeRcPort:
    kind = "RC"

    def __init__(self, port, memory, sim, rng, evict_prob=0.3, lose_on_fence=False):
        self.port = port
        self.memory = memory
        self.sim = sim
        self.rng = rng
        self.evict_prob = evict_prob
        self.lose_on_fence = lose_on_fence
        self.copies = {}             # addr -> [value, dirty]

    async def _step(self):
        await self.sim.delay(self.rng.randint(0, 4))
        self._replace()

    def _replace(self):
        if self.copies and self.rng.random() < self.evict_prob:
            addr = self.rng.choice(sorted(self.copies))
            value, dirty = self.copies.pop(addr)
            if dirty:
                self.memory[addr] = value

    async def load(self, addr):
        await self._step()
        if addr not in self.copies:
            self.copies[addr] = [self.memory.get(addr, UNWRITTEN | addr), False]
        value = self.copies[addr][0]
        self._replace()
        return value

    async def store(self, addr, value):
        await self._step()
        self.copies[addr] = [value, True]
        self._replace()

    async def fence(self):
        lost = self.lose_on_fence
        for addr, (value, dirty) in sorted(self.copies.items()):
            if dirty and lost:
                lost = False
                continue
            if dirty:
                self.memory[addr] = value
        self.copies = {}
