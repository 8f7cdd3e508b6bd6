"""Far atomics to lines other clients hold (doc/protocol.rst rows AT2 and AT3, doc/units/
atomic.rst), run per directory mode by the test files that subclass AtomicHeld.

Cases, each on its own line, from the first MESI-class port M and the first RC port R:

- dirty: M takes the line (GetM) and stores to it; R's atomic recalls it (AT3, Fwd-GetM to
  M, SNP_DIRTY): the atomic computes on M's data and its old line is M's; M ends in I.
- clean owner: M reads the line alone (E); R's atomic (AT3 with SNP_CLEAN).
- shared: M reads the line (E), R reads it with GetV (GV3 in MESI and MESIF: M keeps S;
  GV2 in MOESI: M moves to O and stays owner); R's atomic invalidates M (AT2 Inv, or AT3
  Fwd-GetM in MOESI).
- shared, requester a holder: as above, then M's own atomic (AT2 with Inv to the requester
  itself in MESI and MESIF; in MOESI M holds O and writes it back first, as an owner's
  atomic is illegal, AT4).
- held by the RC client: R reads the line (GetV) and stores bytes 0..7 (dirty V, not
  tracked); M's atomic on bytes 32..39 (AT1); R then releases (PutV of bytes 0..7 only) and
  the line holds both; R's acquire and read see the atomic's result.

Every returned old line and every final line (read back by a client) is compared with the
test's image of the line (the reference model's ALU); the scoreboard checks the rows,
snoops, Inv-Acks and memory writes.
"""

from dv.env.ehn_defs import D
from dv.tests.top.ehn_atomic import LineImage, hexdiff, read_back
from dv.tests.top.ehn_base_test import EhnBaseTest

REGION = 0x6_1000_0000


class AtomicHeld(EhnBaseTest):
    PROTO = None

    def configure(self, cfg):
        cfg.proto = self.PROTO
        if not any(cfg.port_rc(p) for p in range(cfg.n_ccp)):
            cfg.rc_extra = 1 << min(5, cfg.n_ccp - 1)

    async def body(self):
        ports = range(self.cfg.n_ccp)
        self.m = self.env.ccp[next(p for p in ports if not self.cfg.port_rc(p))].cache
        self.r = self.env.ccp[next(p for p in ports if self.cfg.port_rc(p))].cache
        self.img = LineImage(self.cfg.seed)
        await self.dirty(REGION)
        await self.clean_owner(REGION + 0x40)
        await self.shared(REGION + 0x80)
        await self.shared_self(REGION + 0xC0)
        await self.rc_held(REGION + 0x100)

    async def atomic(self, cache, addr, aop, asize, opd, swap=0, case=""):
        res = self.img.apply(addr, aop, asize, opd, swap)
        old, poison, failed = await cache.atomic(addr, aop, asize, opd, swap)
        where = f"{case}: port {cache.port} atomic at {addr:#x}"
        self.check(not failed and not poison, f"{where}: failed {failed} poisoned {poison}")
        self.check(old == res.old_line, f"{where}: old line {hexdiff(res.old_line, old)}")

    async def final(self, line, case):
        for cache in (self.m, self.r):
            data, poison = await read_back(cache, line)
            exp = self.img.get(line)
            self.check(not poison and data == exp,
                       f"{case}: port {cache.port} reads back {hexdiff(exp, data)}")

    async def dirty(self, line):
        val = bytes(range(0x40, 0x48))
        await self.m.write(line + 16, val)
        self.img.store(line + 16, val)
        self.check(self.m.line_state(line) == "M", f"dirty: state {self.m.line_state(line)}")
        await self.atomic(self.r, line + 16, D.AOP_ADD, D.ASIZE_64, 0x1_0000_0001, case="dirty")
        self.check(self.m.line_state(line) == "I",
                   f"dirty: the owner kept {self.m.line_state(line)} after the atomic")
        await self.atomic(self.r, line + 20, D.AOP_CAS, D.ASIZE_32,
                          int.from_bytes(self.img.get(line)[20:24], "little"), 0x600D,
                          case="dirty")
        await self.final(line, "dirty")

    async def clean_owner(self, line):
        await self.m.read(line)
        self.check(self.m.line_state(line) == "E", f"clean: state {self.m.line_state(line)}")
        await self.atomic(self.r, line + 40, D.AOP_UMAX, D.ASIZE_32, 0xFFFF_0000,
                          case="clean owner")
        await self.final(line, "clean owner")

    async def shared(self, line):
        await self.m.read(line)
        await self.r.read(line)
        exp = "O" if self.cfg.proto == D.PROTO_MOESI else "S"
        self.check(self.m.line_state(line) == exp,
                   f"shared: port {self.m.port} holds {self.m.line_state(line)} after the "
                   f"GetV, expected {exp}")
        await self.atomic(self.r, line + 8, D.AOP_XOR, D.ASIZE_64, 0xFFFF_0000_FFFF_0000,
                          case="shared")
        self.check(self.m.line_state(line) == "I",
                   f"shared: port {self.m.port} kept {self.m.line_state(line)}")
        await self.r.acquire()
        await self.final(line, "shared")

    async def shared_self(self, line):
        await self.m.read(line)
        await self.r.read(line)
        await self.atomic(self.m, line + 60, D.AOP_SMIN, D.ASIZE_32, 0x8000_0001,
                          case="shared, requester a holder")
        self.check(self.m.line_state(line) == "I",
                   f"shared, requester a holder: port {self.m.port} kept "
                   f"{self.m.line_state(line)}")
        await self.r.acquire()
        await self.final(line, "shared, requester a holder")

    async def rc_held(self, line):
        await self.r.read(line)
        val = bytes(range(0xD0, 0xD8))
        await self.r.write(line, val)
        await self.atomic(self.m, line + 32, D.AOP_ADD, D.ASIZE_64, 5, case="RC held")
        await self.r.release()
        self.img.store(line, val)
        await self.r.acquire()
        await self.final(line, "RC held")
