"""Far-atomic arithmetic of the reference model, from doc/units/atomic.rst ("Operations",
"Poison") and doc/coherent_port.rst ("Messages", ATOMIC).

Bytes are little-endian; beat 0 of a line holds bytes 0-31. The word is the naturally
aligned 4 bytes (ASIZE_32) or 8 bytes (ASIZE_64) that hold the address; address bits below
the size are ignored. The operand B sits at the word's byte lanes of beat addr[5] of the
request's WR_DATA line, which are the word's own byte offsets in the line; for CAS that is
the compare value and the swap value C sits at the same lanes of the other beat (offset
XOR 32). Byte enables of WR_DATA are not used.

R, with A the old word: ADD A + B modulo 2^size; AND, OR, XOR; SWAP B; CAS C when A == B,
else A; SMIN / SMAX the smaller / larger as two's-complement numbers of the size; UMIN /
UMAX unsigned. aop 10 to 15: no change, the returned line poisoned.

Poison: a poisoned line or a poisoned operand makes the result unknown: nothing is
computed, the line is written back unchanged with poison set and the old line is returned
poisoned. An illegal aop writes the line back unchanged and unpoisoned and returns the old
line poisoned. The whole line (64 bytes) is always written back.

This file is written from the pages only; it never reads rtl/atomic.
"""

from dataclasses import dataclass

from dv.env.ehn_defs import D

LINE_BYTES = 64
HALF_BYTES = 32
AOP_NAMES = {D.AOP_ADD: "ADD", D.AOP_AND: "AND", D.AOP_OR: "OR", D.AOP_XOR: "XOR",
             D.AOP_SWAP: "SWAP", D.AOP_CAS: "CAS", D.AOP_SMIN: "SMIN", D.AOP_SMAX: "SMAX",
             D.AOP_UMIN: "UMIN", D.AOP_UMAX: "UMAX"}
LEGAL_AOPS = tuple(sorted(AOP_NAMES))
ALL_AOPS = tuple(range(1 << D.CCP_AOP_W))


def aop_legal(aop):
    return aop in AOP_NAMES


def word_bytes(asize):
    return 8 if asize == D.ASIZE_64 else 4


def word_offset(addr, asize):
    """Byte offset of the word in its line: addr[5:2]*4 or addr[5:3]*8."""
    n = word_bytes(asize)
    return (addr % LINE_BYTES) // n * n


def word_mask(addr, asize):
    """64-bit byte mask of the word's bytes in the line."""
    n = word_bytes(asize)
    return ((1 << n) - 1) << word_offset(addr, asize)


def _signed(v, bits):
    return v - (1 << bits) if v >> (bits - 1) else v


def alu(aop, a, b, c, asize):
    """R for one operation on words a (old), b (operand), c (swap value); None when the aop
    is illegal. Values are unsigned integers of the size."""
    bits = 8 * word_bytes(asize)
    mask = (1 << bits) - 1
    sa, sb = _signed(a, bits), _signed(b, bits)
    if aop == D.AOP_ADD:
        return (a + b) & mask
    if aop == D.AOP_AND:
        return a & b
    if aop == D.AOP_OR:
        return a | b
    if aop == D.AOP_XOR:
        return a ^ b
    if aop == D.AOP_SWAP:
        return b
    if aop == D.AOP_CAS:
        return c if a == b else a
    if aop == D.AOP_SMIN:
        return a if sa <= sb else b
    if aop == D.AOP_SMAX:
        return a if sa >= sb else b
    if aop == D.AOP_UMIN:
        return min(a, b)
    if aop == D.AOP_UMAX:
        return max(a, b)
    return None


@dataclass
class AtomicResult:
    new_line: bytes        # the line written back (all 64 bytes)
    write_poison: bool     # AWUSER[0] of that write
    old_line: bytes        # the line returned to the requester (DATA, GRANT_NONE)
    ret_poison: bool       # poison on both beats of the returned line
    changed: bool          # the word was written with a new value


def operand_line(addr, asize, operand, swap=0):
    """The WR_DATA line of an ATOMIC: operand at the word's lanes of beat addr[5], the swap
    value at the same lanes of the other beat, zero elsewhere."""
    n = word_bytes(asize)
    off = word_offset(addr, asize)
    line = bytearray(LINE_BYTES)
    line[off:off + n] = (operand & ((1 << 8 * n) - 1)).to_bytes(n, "little")
    other = off ^ HALF_BYTES
    line[other:other + n] = (swap & ((1 << 8 * n) - 1)).to_bytes(n, "little")
    return bytes(line)


def atomic_op(old_line, wr_data, addr, aop, asize, line_poison=False, opd_poison=False):
    """One far atomic on a 64-byte line: AtomicResult."""
    old_line = bytes(old_line)
    if len(old_line) != LINE_BYTES or len(wr_data) != LINE_BYTES:
        raise ValueError("a far atomic takes a 64-byte line and a 64-byte WR_DATA line")
    if line_poison or opd_poison:
        return AtomicResult(old_line, True, old_line, True, False)
    if not aop_legal(aop):
        return AtomicResult(old_line, False, old_line, True, False)
    n = word_bytes(asize)
    off = word_offset(addr, asize)
    other = off ^ HALF_BYTES
    a = int.from_bytes(old_line[off:off + n], "little")
    b = int.from_bytes(wr_data[off:off + n], "little")
    c = int.from_bytes(wr_data[other:other + n], "little")
    r = alu(aop, a, b, c, asize)
    line = bytearray(old_line)
    line[off:off + n] = r.to_bytes(n, "little")
    return AtomicResult(bytes(line), False, old_line, False, r != a)


def atomic_apply(old_line, wr_data, addr, aop, asize):
    """(new_line, byte_mask): the line after a legal operation on unpoisoned data and the
    mask of the word's bytes."""
    if not aop_legal(aop):
        raise ValueError(f"illegal far-atomic operation {aop}")
    res = atomic_op(old_line, wr_data, addr, aop, asize)
    return res.new_line, word_mask(addr, asize)
