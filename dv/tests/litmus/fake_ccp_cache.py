"""Stands in for CcpClientCache in the adapter test: a line store with read() returning
(64 bytes, poison), write(addr, bytes), and release()/acquire() that are recorded."""

LINE = 64


class FakeCcpCache:
    def __init__(self, port, rc):
        self.port = port
        self.rc = rc
        self.lines = {}               # line address -> bytearray(64)
        self.poisoned = set()         # line addresses whose reads return poison
        self.calls = []               # ("read"|"write"|"release"|"acquire", addr)

    def _line(self, addr):
        return self.lines.setdefault(addr - addr % LINE, bytearray(LINE))

    async def read(self, addr):
        self.calls.append(("read", addr))
        line = addr - addr % LINE
        return bytes(self._line(addr)), line in self.poisoned

    async def write(self, addr, data):
        self.calls.append(("write", addr))
        off = addr % LINE
        self._line(addr)[off:off + len(data)] = data

    async def release(self):
        self.calls.append(("release", None))

    async def acquire(self):
        self.calls.append(("acquire", None))
