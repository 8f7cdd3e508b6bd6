"""Initial memory contents shared by the memory model and the reference model.

Both sides compute a line's initial 64 bytes from the test's seed and the line
address, so neither reads the other's state.
"""

import hashlib

LINE_BYTES = 64


def line_pattern(seed: int, line_addr: int) -> bytes:
    """Initial 64 bytes of the line whose byte address is line_addr (bits [5:0] ignored)."""
    line = line_addr >> 6
    out = b""
    block = 0
    while len(out) < LINE_BYTES:
        out += hashlib.blake2b(f"{seed}:{line}:{block}".encode(), digest_size=32).digest()
        block += 1
    return out[:LINE_BYTES]
