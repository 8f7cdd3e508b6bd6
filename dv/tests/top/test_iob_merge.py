"""iob_merge: the requirements' corner case, an I/O partial write merging with forwarded dirty
data (doc/protocol.rst row PV3: Fwd-GetM to the owner, its line written first, the I/O bytes
merged over it), at each crossing timing with the owner's own traffic.

The owner is the first MESI-class port; it stores bytes 32..47 of a line (M, dirty). The
first I/O port writes bytes 8..23 of the same line (a partial write, AxiMaster INCR). The
two byte sets are disjoint, so the line ends the same in either serialization order:
the initial pattern with both writes. Cases, each on its own line:

- after: the owner's store is complete, then the I/O write (plain PV3); here the I/O write
  also covers bytes 40..43, which it must win (the I/O write is serialized last);
- putm_cross_<k>: the owner's replacement (PutM) and the I/O write start k cycles apart
  (k from -24 to 36 in steps of 4), so the PutM reaches the home before, with, or after
  the Fwd-GetM of the PutV (a PutM crossing the forward meets ST3: its data dropped,
  memory holds the forwarded line);
- snp_held: the owner's SNP ready held low for 300 cycles from the I/O write's start (the
  Fwd-GetM waits at the owner);
- wr_data_held: the owner's PutM sent with its WR_DATA held back 300 cycles, the I/O write
  started meanwhile (the PutV is serialized ahead of the PutM and forwards from the owner's
  pre-Put state);
- getm_pending_<k>: the owner's store needs its GetM (line not held) and the I/O write
  starts k cycles later (k 0, 8, 40, 120): the PutV is serialized before or after the GetM;
- owner_shared (the MOESI and MESIF variants, iob_merge_moesi and iob_merge_mesif): another
  port reads the owner's dirty line first (O in MOESI, S or F after a write-back in MESIF),
  then the I/O write.

Checks: the I/O write's BRESP OKAY; the line read back through the I/O port (AxiMaster)
and by the owner equals the expected merge; the scoreboard checks every snoop, row (PV3,
ST3, GM1) and memory write (the owner's line, then the I/O bytes over it).
"""

import cocotb
import pyuvm

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_iob import IobTest

SEED = 5001
REGION = 0x7_3000_0000
OWNER_OFF, OWNER_LEN = 32, 16
IO_OFF, IO_LEN = 8, 16
HOLD = 300


@pyuvm.test()
class IobMerge(IobTest):
    SEED = SEED
    PROTO = None            # directory mode (None: MESI, the bring-up's default)
    SHARED_CASE = False     # the owner_shared case (run in the MOESI and MESIF variants)

    def configure(self, cfg):
        super().configure(cfg)
        if self.PROTO is not None:
            cfg.proto = self.PROTO

    async def body(self):
        self.owner = self.env.ccp[next(p for p in range(self.cfg.n_ccp)
                                       if not self.cfg.port_rc(p))]
        self.io = self.env.iop[0]
        self.k = 0
        await self.case("after", self.after)
        for k in range(-24, 40, 4):
            await self.case(f"putm_cross_{k}", self.putm_cross, k)
        await self.case("snp_held", self.snp_held)
        await self.case("wr_data_held", self.wr_data_held)
        for k in (0, 8, 40, 120):
            await self.case(f"getm_pending_{k}", self.getm_pending, k)
        if self.SHARED_CASE:
            await self.case("owner_shared", self.owner_shared)

    def owner_bytes(self, line):
        return bytes(((line >> 6) + i * 3) & 0xFF for i in range(OWNER_LEN))

    def io_bytes(self, line, n=IO_LEN):
        return bytes((0x80 + (line >> 6) + i * 5) & 0xFF for i in range(n))

    async def case(self, name, fn, *args):
        line = REGION + self.k * 64
        self.k += 1
        exp = bytearray(line_pattern(self.cfg.seed, line))
        exp[OWNER_OFF:OWNER_OFF + OWNER_LEN] = self.owner_bytes(line)
        exp[IO_OFF:IO_OFF + IO_LEN] = self.io_bytes(line)
        extra = await fn(line, *args)
        if extra:
            exp[extra[0]:extra[0] + len(extra[1])] = extra[1]
        cache = self.owner.cache
        await cache.evict(line)
        res = await self.io.read(line, 64)
        self.check(bytes(res.data) == bytes(exp),
                   f"{name}: line read through the I/O port {bytes(res.data).hex()}, expected "
                   f"{bytes(exp).hex()}")
        data, _ = await cache.read(line)
        self.check(data == bytes(exp), f"{name}: line read by port {cache.port} "
                                       f"{data.hex()}, expected {bytes(exp).hex()}")
        await cache.evict(line)

    async def io_write(self, line, off=IO_OFF, data=None):
        data = self.io_bytes(line) if data is None else data
        res = await self.io.write(line + off, data)
        self.check(res.resp == 0, f"I/O write at {line + off:#x}: BRESP {res.resp}")

    async def own_dirty(self, line):
        await self.owner.cache.write(line + OWNER_OFF, self.owner_bytes(line))

    async def after(self, line):
        await self.own_dirty(line)
        await self.io_write(line)
        win = self.io_bytes(line, 4)
        await self.io_write(line, OWNER_OFF + 8, win)
        return OWNER_OFF + 8, win

    async def putm_cross(self, line, k):
        await self.own_dirty(line)
        evict = io = None
        if k < 0:
            io = cocotb.start_soon(self.io_write(line))
            await self.cycles(-k)
            evict = cocotb.start_soon(self.owner.cache.evict(line))
        else:
            evict = cocotb.start_soon(self.owner.cache.evict(line))
            await self.cycles(k)
            io = cocotb.start_soon(self.io_write(line))
        await evict
        await io

    async def snp_held(self, line):
        await self.own_dirty(line)
        drv = self.owner.driver
        drv.hold_ready("snp", True)
        io = cocotb.start_soon(self.io_write(line))
        await self.cycles(HOLD)
        drv.hold_ready("snp", False)
        await io

    async def wr_data_held(self, line):
        await self.own_dirty(line)
        drv = self.owner.driver
        drv.hold_wr_data(True)
        evict = cocotb.start_soon(self.owner.cache.evict(line))
        await self.cycles(20)
        io = cocotb.start_soon(self.io_write(line))
        await self.cycles(HOLD)
        drv.hold_wr_data(False)
        await evict
        await io

    async def getm_pending(self, line, k):
        store = cocotb.start_soon(self.own_dirty(line))
        await self.cycles(k)
        io = cocotb.start_soon(self.io_write(line))
        await store
        await io

    async def owner_shared(self, line):
        """The owner's dirty line read by another port first (GetV: rows GV2, GV3; a
        MESI-class reader: GS6 to GS8), so the I/O write meets O in MOESI (PV3: Fwd-GetM
        to the owner, the reader invalidated) and S or F with memory written back in MESI
        and MESIF (PV2: every holder invalidated)."""
        await self.own_dirty(line)
        reader = next(a for a in self.env.ccp if a is not self.owner)
        data, _ = await reader.cache.read(line)
        exp = bytearray(line_pattern(self.cfg.seed, line))
        exp[OWNER_OFF:OWNER_OFF + OWNER_LEN] = self.owner_bytes(line)
        self.check(data == bytes(exp), f"owner_shared: the reader's copy {data.hex()}, "
                                       f"expected {bytes(exp).hex()}")
        await self.io_write(line)
        if reader.cache.rc:
            await reader.cache.acquire()
        else:
            await reader.cache.evict(line)
