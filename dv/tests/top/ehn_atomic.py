"""Shared parts of the far-atomic top-level tests (doc/units/atomic.rst, doc/protocol.rst rows
AT1 to AT3): operand choice, the expected line kept by the test with the reference model's
ALU (dv/model/ehn_atomic.py, written from the page), and a read-back of a line.

A test keeps its own image of each line it uses (the initial memory pattern, then every
atomic applied in the order the returned old values show), so that each returned old line
and the final contents are checked against the model, never against the design; the
scoreboard checks every message and memory write as in every test.
"""

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.model.ehn_atomic import atomic_op, operand_line, word_bytes, word_offset

LINE = 64


def corner_values(bits):
    """0, 1, all ones, the sign bit alone, the largest positive number of the size."""
    top = 1 << (bits - 1)
    return [0, 1, (1 << bits) - 1, top, top - 1]


def pick_operand(rng, old_word, bits):
    """An operand: a corner value, the old word itself (a CAS that matches, equal
    compares) or a random value."""
    r = rng.random()
    if r < 0.3:
        return old_word
    if r < 0.6:
        return rng.choice(corner_values(bits))
    return rng.getrandbits(bits)


def word_of(line, addr, asize):
    n = word_bytes(asize)
    off = word_offset(addr, asize)
    return int.from_bytes(line[off:off + n], "little")


class LineImage:
    """The test's expected contents of the lines it uses."""

    def __init__(self, seed):
        self.seed = seed
        self.lines = {}

    def get(self, line):
        if line not in self.lines:
            self.lines[line] = line_pattern(self.seed, line)
        return self.lines[line]

    def apply(self, addr, aop, asize, operand, swap=0):
        """Apply one atomic; returns the model's AtomicResult."""
        line = addr & ~(LINE - 1)
        res = atomic_op(self.get(line), operand_line(addr, asize, operand, swap), addr, aop,
                        asize)
        self.lines[line] = res.new_line
        return res

    def store(self, addr, data):
        line = addr & ~(LINE - 1)
        cur = bytearray(self.get(line))
        off = addr - line
        cur[off:off + len(data)] = data
        self.lines[line] = bytes(cur)


async def read_back(cache, line):
    """The line's current value as a client sees it: an RC client acquires first (its V
    copy may be stale); the client then gives the line up again."""
    if cache.rc:
        await cache.acquire()
    data, poison = await cache.read(line)
    await cache.evict(line)
    return data, poison


def hexdiff(exp, obs):
    i = next((k for k in range(min(len(exp), len(obs))) if exp[k] != obs[k]), None)
    if i is None:
        return f"{obs.hex()}"
    return f"byte {i}: 0x{obs[i]:02x}, expected 0x{exp[i]:02x} (line {obs.hex()})"


ASIZES = (D.ASIZE_32, D.ASIZE_64)
