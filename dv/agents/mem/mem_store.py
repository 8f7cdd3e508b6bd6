"""Contents of memory behind every memory port (one address space for all ports).

A line never written holds ehn_mem_pattern.line_pattern(seed, addr), the same function the
reference model uses, so neither side reads the other's state.
"""

from dv.env.ehn_mem_pattern import LINE_BYTES, line_pattern


class MemStore:
    def __init__(self, seed):
        self.seed = seed
        self.lines = {}

    def _line(self, line):
        buf = self.lines.get(line)
        if buf is None:
            buf = bytearray(line_pattern(self.seed, line))
            self.lines[line] = buf
        return buf

    def read(self, addr, nbytes):
        out = bytearray()
        while len(out) < nbytes:
            line = addr & ~(LINE_BYTES - 1)
            off = addr - line
            take = min(LINE_BYTES - off, nbytes - len(out))
            out += self._line(line)[off:off + take]
            addr += take
        return bytes(out)

    def write(self, addr, data, strb):
        """Write bytes where the strobe bit is set (bit k: data[k])."""
        for k, byte in enumerate(data):
            if (strb >> k) & 1:
                a = addr + k
                line = a & ~(LINE_BYTES - 1)
                self._line(line)[a - line] = byte

    def line(self, addr):
        return bytes(self._line(addr & ~(LINE_BYTES - 1)))
