"""AXI4 side of the reference model for the I/O ports, from doc/units/iobridge.rst ("Terms",
"Burst handling", "Ordering") and the AXI4 beat-address rules; it never reads rtl/iob.

- ``check_burst``: the answer the bridge gives a burst (the page's check table, first match
  decides): SLVERR for a reserved burst type, a size above the data width, FIXED with more
  than one beat, a WRAP of a length other than 2, 4, 8 or 16 beats or not aligned to the
  transfer size, an INCR crossing 4 KiB; DECERR for address bits at or above PA_W; else OKAY
  (an exclusive access is answered OKAY as a normal access).
- ``beat_addrs``: AXI4's address of every beat (the first at AxADDR, later beats aligned to
  the size, WRAP beats wrapping at the wrap boundary; FIXED with one beat as INCR).
- ``beat_bytes``: the byte addresses a beat transfers (an unaligned first beat from AxADDR
  to the next size boundary).
- ``line_pieces``: the line pieces of a burst (a new piece at each line boundary and, for
  WRAP, at the wrap point), as (line address, first beat, beat count).
- ``IoMemImage``: a byte image of memory as the I/O masters see it; ``write`` applies a
  burst's W beats under their strobes, masked to each beat's bytes (the page: strobes
  outside the beat's bytes are ignored); ``read_beats`` gives each beat's expected bytes.
"""

from dataclasses import dataclass, field

LINE_BYTES = 64
PAGE_BYTES = 4096
BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2
RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = 0, 1, 2, 3
WRAP_LENS = (2, 4, 8, 16)


def check_burst(burst, length, size, addr, data_bytes, pa_w):
    """Answer of one burst: (resp, fault) with fault 'proto' for the table's protocol errors
    and DECERR, None otherwise. ``length`` is the beat count (AxLEN + 1)."""
    nbytes = 1 << size
    if burst == 3:
        return RESP_SLVERR, "proto"
    if nbytes > data_bytes:
        return RESP_SLVERR, "proto"
    if burst == BURST_FIXED and length > 1:
        return RESP_SLVERR, "proto"
    if burst == BURST_WRAP and (length not in WRAP_LENS or addr % nbytes):
        return RESP_SLVERR, "proto"
    if burst in (BURST_INCR, BURST_FIXED):
        aligned = addr - addr % nbytes
        last = aligned + length * nbytes - 1
        if addr // PAGE_BYTES != last // PAGE_BYTES:
            return RESP_SLVERR, "proto"
    if addr >> pa_w:
        return RESP_DECERR, "proto"
    return RESP_OKAY, None


def beat_addrs(addr, length, size, burst):
    """AXI4 address of every beat of a burst."""
    nbytes = 1 << size
    if burst == BURST_WRAP:
        total = length * nbytes
        low = addr - addr % total
        return [low + (addr - low + i * nbytes) % total for i in range(length)]
    aligned = addr - addr % nbytes
    out = [addr]
    for i in range(1, length):
        out.append(aligned + i * nbytes)
    return out


def beat_bytes(beat_addr, size, data_bytes):
    """Byte addresses one beat transfers: from its address to the next size boundary (the
    whole transfer size when aligned); never past the data bus chunk."""
    nbytes = 1 << size
    end = beat_addr - beat_addr % nbytes + nbytes
    chunk_end = beat_addr - beat_addr % data_bytes + data_bytes
    return list(range(beat_addr, min(end, chunk_end)))


def line_pieces(addr, length, size, burst):
    """Line pieces of an answered burst: [(line address, first beat, beats)]. A piece is the
    largest run of consecutive beats whose addresses increase within one line."""
    addrs = beat_addrs(addr, length, size, burst)
    pieces = []
    start = 0
    for i in range(1, length + 1):
        if i == length or addrs[i] // LINE_BYTES != addrs[i - 1] // LINE_BYTES \
                or addrs[i] < addrs[i - 1]:
            pieces.append((addrs[start] - addrs[start] % LINE_BYTES, start, i - start))
            start = i
    return pieces


@dataclass
class IoMemImage:
    """Memory contents as seen by the I/O masters; lines start from ``initial(line_addr)``."""
    initial: object                        # callable(line_addr) -> 64 bytes
    lines: dict = field(default_factory=dict)

    def line(self, line_addr):
        ln = self.lines.get(line_addr)
        if ln is None:
            ln = bytearray(self.initial(line_addr))
            self.lines[line_addr] = ln
        return ln

    def byte(self, a):
        return self.line(a - a % LINE_BYTES)[a % LINE_BYTES]

    def set_byte(self, a, v):
        self.line(a - a % LINE_BYTES)[a % LINE_BYTES] = v

    def store(self, addr, data):
        for i, v in enumerate(data):
            self.set_byte(addr + i, v)

    def load(self, addr, n):
        return bytes(self.byte(addr + i) for i in range(n))

    def write(self, addr, length, size, burst, beats, strbs, data_bytes):
        """Apply a burst's W beats (data as ints of data_bytes bytes, strobes as ints);
        returns the set of byte addresses written."""
        written = set()
        for a, data, strb in zip(beat_addrs(addr, length, size, burst), beats, strbs):
            chunk = a - a % data_bytes
            for b in beat_bytes(a, size, data_bytes):
                lane = b - chunk
                if (strb >> lane) & 1:
                    self.set_byte(b, (data >> (8 * lane)) & 0xFF)
                    written.add(b)
        return written

    def read_beats(self, addr, length, size, burst, data_bytes):
        """Per beat: {byte lane: expected value} for the bytes the beat transfers."""
        out = []
        for a in beat_addrs(addr, length, size, burst):
            chunk = a - a % data_bytes
            out.append({b - chunk: self.byte(b) for b in beat_bytes(a, size, data_bytes)})
        return out
