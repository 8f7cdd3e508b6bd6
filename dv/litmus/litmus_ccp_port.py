"""The runner's agent interface on a coherent client agent (dv/agents/ccp CcpClientCache).

Values are 64-bit, little-endian, at the address's byte offset in its line (offset 0 for
the runner's addresses). Each operation returns when the client cache has performed it:
a MESI-class load or store hits in the cache or completes its GetS or GetM first (ordering
rule 6 of doc/coherent_port.rst, one request per line), so program order is kept and
fence() has nothing to wait for.

A release-consistency port holds V lines that other clients do not see until release and
that go stale until acquire (doc/protocol.rst). To check it against SC, every store is
followed by a release (PutV of the dirty bytes, complete at COMP) and every load preceded
by an acquire (self-invalidation of clean V lines, so the load refills with GetV); fence()
is a release and an acquire. This makes each RC access SC by construction; it does not test
the RC ordering of unfenced accesses.

A load that returns poisoned data raises: a litmus outcome of corrupt data is an error,
not a value.
"""

LINE_BYTES = 64
VALUE_BYTES = 8
VALUE_MASK = (1 << 64) - 1


class CcpLitmusPort:
    def __init__(self, cache, rc=None):
        self.cache = cache
        self.rc = cache.rc if rc is None else rc

    def _offset(self, addr):
        off = addr % LINE_BYTES
        if off + VALUE_BYTES > LINE_BYTES:
            raise ValueError(f"a 64-bit value at {addr:#x} crosses its line")
        return off

    async def load(self, addr):
        off = self._offset(addr)
        if self.rc:
            await self.cache.acquire()
        data, poison = await self.cache.read(addr)
        if poison:
            raise RuntimeError(f"port {self.cache.port}: litmus load of {addr:#x} returned "
                               f"poisoned data")
        return int.from_bytes(bytes(data[off:off + VALUE_BYTES]), "little")

    async def store(self, addr, value):
        self._offset(addr)
        await self.cache.write(addr, (value & VALUE_MASK).to_bytes(VALUE_BYTES, "little"))
        if self.rc:
            await self.cache.release()

    async def fence(self):
        if self.rc:
            await self.cache.release()
            await self.cache.acquire()
