"""Far-atomic arithmetic of the reference model, from doc/coherent_port.rst ("Messages", ATOMIC).

The operand sits at the address's byte lanes of beat addr[5] in the request's two WR_DATA
beats; for compare-swap the compare value sits there and the swap value at the same lanes of
the other beat. Operands are little-endian and naturally aligned (4 or 8 bytes). The home
returns the old line and writes back the line with the result.
"""

from dv.env.ehn_defs import D


def _signed(v, bits):
    return v - (1 << bits) if v >> (bits - 1) else v


def atomic_apply(old_line: bytes, wr_data: bytes, addr: int, aop: int, asize: int):
    """Return (new_line, byte_mask) for one far atomic on a 64-byte line.
    byte_mask is the 64-bit mask of the bytes the operation may change."""
    nbytes = 8 if asize == D.ASIZE_64 else 4
    bits = 8 * nbytes
    off = (addr & (D.EHN_LINE_BYTES - 1)) & ~(nbytes - 1)
    other = off ^ (D.EHN_LINE_BYTES // 2)
    old = int.from_bytes(old_line[off:off + nbytes], "little")
    opd = int.from_bytes(wr_data[off:off + nbytes], "little")
    swp = int.from_bytes(wr_data[other:other + nbytes], "little")
    mask = (1 << bits) - 1
    so, sd = _signed(old, bits), _signed(opd, bits)
    ops = {
        D.AOP_ADD: lambda: (old + opd) & mask,
        D.AOP_AND: lambda: old & opd,
        D.AOP_OR: lambda: old | opd,
        D.AOP_XOR: lambda: old ^ opd,
        D.AOP_SWAP: lambda: opd,
        D.AOP_CAS: lambda: swp if old == opd else old,
        D.AOP_SMIN: lambda: old if so <= sd else opd,
        D.AOP_SMAX: lambda: old if so >= sd else opd,
        D.AOP_UMIN: lambda: min(old, opd),
        D.AOP_UMAX: lambda: max(old, opd),
    }
    if aop not in ops:
        raise ValueError(f"illegal far-atomic operation {aop}")
    new = ops[aop]()
    line = bytearray(old_line)
    line[off:off + nbytes] = new.to_bytes(nbytes, "little")
    return bytes(line), ((1 << nbytes) - 1) << off
