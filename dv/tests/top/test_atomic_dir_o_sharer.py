"""atomic_dir_o_sharer: a sharer's far atomic on a DIR_O line in MOESI (doc/protocol.rst, row
AT3: I, owner none, clr; FGM; Inv others and r; owner; DATA none; cmp).

Port A (the first MESI-class port) takes the line in M and stores to it; port B (the second
MESI-class port) reads it (GS7: A moves to O with its dirty data, B gets S; DIR_O, owner A,
sharers {A, B}); then B sends ATOMIC on it. Expected: Fwd-GetM to A (SNP_DIRTY), Inv to B
itself (the requester is a holder: its S copy must go, as the directory becomes DIR_I), the
atomic computed on A's dirty line and written back once; B's old line is A's data; A and B
end in I. The scoreboard checks the row's snoops (an Inv missing to B, or one too many, is
reported), the ack count 0, the memory write and the data; the test checks the states, the
old line and the final line read back against its image (the reference model's ALU). The
case is run at two word positions, each on its own line.

Reach: the case needs two MESI-class ports, a DIR_O owner and a sharer other than the owner.
edge-pair has one MESI-class port (port 1 is RC), so no MESI-class sharer of a DIR_O line
exists there (an RC or I/O requester is never a holder, and then "Inv others and r" and
"Inv others" send the same snoops): the test is skipped in any configuration with fewer than
two MESI-class ports and runs in soc-cluster.
"""

import os

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_tb_cfg import read_config
from dv.tests.top.ehn_atomic import LineImage
from dv.tests.top.ehn_atomic_held import AtomicHeld

SEED = 5731
REGION = 0x6_2000_0000


def _mesi_ports(name):
    p = read_config(name)
    mask = p.get("CCP_RC_MASK", 0)
    return [k for k in range(p["N_CCP"]) if not (mask >> k) & 1]


_CONFIG = os.environ.get("EHN_CONFIG", "")
SKIP = bool(_CONFIG) and len(_mesi_ports(_CONFIG)) < 2
if SKIP:
    print(f"SKIP atomic_dir_o_sharer in {_CONFIG}: one MESI-class port, so no MESI-class "
          "sharer of a DIR_O line can send ATOMIC (row AT3 with H = 1 needs two)", flush=True)


@pyuvm.test(skip=SKIP)
class AtomicDirOSharer(AtomicHeld):
    SEED = SEED
    PROTO = D.PROTO_MOESI

    async def body(self):
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        self.check(len(mesi) >= 2, f"{len(mesi)} MESI-class ports: the case needs two")
        if len(mesi) < 2:
            return
        self.m = self.env.ccp[mesi[0]].cache
        self.b = self.env.ccp[mesi[1]].cache
        rc = [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)]
        self.r = self.env.ccp[rc[0]].cache
        self.img = LineImage(self.cfg.seed)
        await self.sharer_atomic(REGION, 24, D.AOP_ADD, D.ASIZE_64, 0x1_0000_0001)
        await self.sharer_atomic(REGION + 0x40, 44, D.AOP_SMAX, D.ASIZE_32, 0x7FFF_0000)

    async def sharer_atomic(self, line, off, aop, asize, opd):
        case = f"sharer's atomic at {line + off:#x}"
        val = bytes(range(0x30 + off, 0x38 + off))
        await self.m.write(line + off, val)
        self.img.store(line + off, val)
        await self.b.read(line)
        got = (self.m.line_state(line), self.b.line_state(line))
        self.check(got == ("O", "S"), f"{case}: ports {self.m.port}, {self.b.port} hold {got} "
                                      "after the read, expected ('O', 'S') (GS7)")
        await self.atomic(self.b, line + off, aop, asize, opd, case=case)
        got = (self.m.line_state(line), self.b.line_state(line))
        self.check(got == ("I", "I"), f"{case}: ports {self.m.port}, {self.b.port} hold {got} "
                                      "after the atomic, expected ('I', 'I') (AT3)")
        await self.r.acquire()
        await self.final(line, case)
