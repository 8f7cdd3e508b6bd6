"""The runner's agent interface on a coherent client agent (dv/agents/ccp CcpClientCache).

Values are 64-bit, little-endian, at the address's byte offset in its line (offset 0 for
the runner's addresses). Each operation returns when the client cache has performed it:
a MESI-class load or store hits in the cache or completes its GetS or GetM first (ordering
rule 6 of doc/coherent_port.rst, one request per line), so program order is kept and
fence() has nothing to wait for. ``kind`` is "SC".

A release-consistency port holds V lines that other clients do not see until release and
that go stale until acquire (doc/protocol.rst). Its mapping (``kind`` "RC"): a plain load
is a read of the client cache (a hit on a V line, stale or not, or a GetV); a plain store is
a write into the client cache (GetV first when the line is not held); fence() is a release
(PutV of every dirty line) and then an acquire (self-invalidation of the clean V lines).
The runner checks such threads against the release-consistency enumeration of litmus_rc.

With ``fenced=True`` (the former mapping) every RC store is followed by a release and every
load preceded by an acquire, which makes each RC access SC.

A load that returns poisoned data raises: a litmus outcome of corrupt data is an error,
not a value.
"""

LINE_BYTES = 64
VALUE_BYTES = 8
VALUE_MASK = (1 << 64) - 1


class CcpLitmusPort:
    def __init__(self, cache, rc=None, fenced=False):
        self.cache = cache
        self.rc = cache.rc if rc is None else rc
        self.fenced = fenced
        self.kind = "RC" if self.rc and not fenced else "SC"

    def _offset(self, addr):
        off = addr % LINE_BYTES
        if off + VALUE_BYTES > LINE_BYTES:
            raise ValueError(f"a 64-bit value at {addr:#x} crosses its line")
        return off

    async def load(self, addr):
        off = self._offset(addr)
        if self.rc and self.fenced:
            await self.cache.acquire()
        data, poison = await self.cache.read(addr)
        if poison:
            raise RuntimeError(f"port {self.cache.port}: litmus load of {addr:#x} returned "
                               f"poisoned data")
        return int.from_bytes(bytes(data[off:off + VALUE_BYTES]), "little")

    async def store(self, addr, value):
        self._offset(addr)
        await self.cache.write(addr, (value & VALUE_MASK).to_bytes(VALUE_BYTES, "little"))
        if self.rc and self.fenced:
            await self.cache.release()

    async def fence(self):
        if self.rc:
            await self.cache.release()
            await self.cache.acquire()
