"""iob_decerr: I/O bursts to addresses outside the physical range (doc/units/iobridge.rst,
Burst handling: AxADDR bits at or above PA_W not zero, possible when the I/O address is
wider than PA_W; Errors and faults; doc/units/safety.rst, Fault sources: IOP_PROTO).

On every I/O port, at the channel level (IopRaw): reads and writes of legal burst shapes
(INCR, WRAP, FIXED of one beat, every size) whose address has one or more bits set between
PA_W and the port's address width, each followed by the same burst at the address with
those bits cleared (the alias inside the physical range). Checks, from the page and the
model's check table (dv/model/ehn_iob_model.py):
- the out-of-range burst is answered DECERR: a read with AxLEN + 1 beats of zero data, a
  write with DECERR after all its beats are taken; no memory AR or AW of its lines follows
  it before its answer (the aliases' own accesses come after);
- the alias is served normally and shows that the refused write wrote nothing (its bytes are
  the image's, which the refused writes never change);
- each refused burst raises IOP_PROTO: after the run HN_FLT_STATUS holds IOP_PROTO and the
  first-error log reads {UNCORR, IOP_PROTO, PORT = the I/O port as a requester (SRC_IO_B
  set)}; the log is cleared before each port's bursts so that each port's first one is
  logged.
The test fails when the configuration's I/O address is not wider than PA_W (no DECERR can
be made: the check cannot run).
"""

import random

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import CLS, SRC, FaultRegs
from dv.model.ehn_iob_model import RESP_DECERR, RESP_OKAY
from dv.tests.top.ehn_iob import IobTest, check_read, random_burst, random_strobes

SEED = 4811
REGION = 0x7_6000_0000
SPAN = 0x1000
OPS = {"edge-pair": 40, "soc-cluster": 12}


@pyuvm.test()
class IobDecerr(IobTest):
    SEED = SEED
    RAW = True

    async def body(self):
        rng = random.Random(self.cfg.seed)
        regs = FaultRegs(self.env)
        img = self.image()
        aw = len(self.env.dut.g_iop[0].iop_araddr)
        if not self.check(aw > self.pa_w, f"the I/O address is {aw} bits, PA_W {self.pa_w}: "
                                          f"no address outside the physical range can be "
                                          f"driven, so DECERR cannot be checked"):
            return
        db = self.data_bytes
        for i in range(self.cfg.n_iop):
            io = self.env.iop[i]
            await regs.clear_all()
            base = REGION + i * SPAN
            for k in range(OPS.get(self.cfg.name, 12)):
                burst, length, size, addr = random_burst(rng, base, SPAN, db)
                high = rng.randint(1, (1 << (aw - self.pa_w)) - 1) << self.pa_w
                where = f"I/O port {i} op {k} at {addr | high:#x}"
                t0 = self.env.engine.cycle
                if rng.random() < 0.5:
                    strbs = random_strobes(rng, addr, length, size, burst, db)
                    beats = [rng.getrandbits(8 * db) for _ in range(length)]
                    resp = await io.write(k % 4, addr | high, length, size, burst, beats,
                                          strbs)
                    self.check(resp == RESP_DECERR, f"{where}: write BRESP {resp}, "
                                                    f"expected DECERR")
                else:
                    got = await io.read(k % 4, addr | high, length, size, burst)
                    check_read(self, f"{where}: read", img, burst, length, size, addr | high,
                               got, RESP_DECERR)
                lines = {a & ~63 for a in range(addr - addr % 64, addr + length * db, 64)}
                ar = [a for m in self.env.mem for c, _, a in m.ar_cycles
                      if c >= t0 and a & ~63 in lines]
                aw_ = [a for m in self.env.mem for c, _, a in m.aw_cycles
                       if c >= t0 and a & ~63 in lines]
                self.check(not ar and not aw_, f"{where}: the refused burst reached memory "
                                               f"(AR {ar}, AW {aw_})")
                # the alias inside the range: served, and unchanged by the refused write
                got = await io.read(k % 4, addr, length, size, burst)
                check_read(self, f"{where}: alias read", img, burst, length, size, addr,
                           got, RESP_OKAY)
            await self.cycles(20)
            status = await regs.status()
            self.check((status >> SRC["IOP_PROTO"]) & 1,
                       f"I/O port {i}: HN_FLT_STATUS {status:#x} without IOP_PROTO after its "
                       f"DECERR bursts")
            log = await regs.read_log()
            want_port = (1 << D.SRC_IO_B) | i
            self.check(log.valid and log.src == SRC["IOP_PROTO"] and log.port == want_port
                       and log.cls == CLS["UNCORR"],
                       f"I/O port {i}: HN_FLT_LOG0-2 {log.text()}, expected class UNCORR, "
                       f"src IOP_PROTO, port {want_port:#x}")
        await regs.clear_all()
