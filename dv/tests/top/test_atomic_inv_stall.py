"""atomic_inv_stall: an ATOMIC's old line reaches the requester only after every holder's
Inv-Ack, also when a holder (or the requester itself) stalls its SNP link.

Specification: doc/protocol.rst, Rule table ("For COMP and for ATOMIC the home collects the
Inv-Acks itself and the count given is 0") and row AT2 (directory S: Inv others and r; mem;
DATA none); doc/units/atomic.rst, line input (the ATOMIC's line comes after every holder was
invalidated). With ack count 0 the requester cannot wait for the invalidations, so its DATA
is the point at which the atomic is performed for it: it must not arrive before the last
Inv-Ack, and neither may the result's write to memory. A client may stall its SNP link for a
bounded time (doc/coherent_port.rst, ordering rule 3): STALL cycles here, far below
HN_TMO_SNP (reset value 4096), so no timeout is involved.

Cases, each on its own line, in MESI:

- sharer stalled: the line is held in S by a sharer S and the requester W is a second
  holder (two MESI-class ports: both read the line, GS to an E owner leaves both in S) or,
  with one MESI-class port (edge-pair), W is the RC port: S reads the line (E), W reads it
  with GetV (row GV3: S moves to S); S then holds its SNP link not ready for STALL cycles
  and W sends ATOMIC ADD.
- requester stalled: the first MESI-class port holds the line in S (as above) and stalls
  its own SNP link for STALL cycles, then sends ATOMIC ADD on it: the Inv to the requester
  itself ("others and r") must be answered before its DATA.

Checks: W's DATA (GRANT_NONE, ack count 0) is transferred after the INV_ACK of every port
that received the Inv of the line (the INV_ACK answering that Inv, ordering rule 2); every
memory write of the line after the ATOMIC's REQ comes after that INV_ACK too; the old line
and the final line read back match the test's image (the reference model's ALU); the
holders end in I. The scoreboard checks the row's snoops and data as in every test.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_atomic import LineImage, hexdiff, read_back
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_dtx_order import (data_msgs, inv_ack_after, mem_writes_since,
                                        mesi_ports, rc_ports, snoops, stall_link, wait_for)

SEED = 5741
REGION = 0x6_2400_0000
STALL = 600
SETTLE = 100     # cycles after the stall's end for the held Inv's INV_ACK
ANSWER = 3000


@pyuvm.test()
class AtomicInvStall(EhnBaseTest):
    SEED = SEED

    async def body(self):
        env = self.env
        mesi = mesi_ports(self.cfg)
        rc = rc_ports(self.cfg)
        self.img = LineImage(self.cfg.seed)
        first = env.ccp[mesi[0]].cache
        if len(mesi) >= 2:
            other = env.ccp[mesi[1]].cache
            # sharer stalled: W = first MESI port, S = second
            await self.case("sharer stalled", REGION, first, other, [first, other], other)
        else:
            other = env.ccp[rc[0]].cache
            # sharer stalled: W = the RC port, S = the MESI port
            await self.case("sharer stalled", REGION, other, first, [first, other], first)
        await self.case("requester stalled", REGION + 0x40, first, None, [first, other],
                        first)

    async def case(self, name, line, w, s, readers, stalled):
        env = self.env
        for c in readers:
            await c.read(line)
        holders = [c for c in readers if not c.rc]
        got = [c.line_state(line) for c in holders]
        if not self.check(all(x == "S" for x in got), f"{name}: holders "
                          f"{[c.port for c in holders]} hold {got} after the reads, "
                          f"expected S (the case needs the line shared)"):
            return
        addr = line + 8
        opd = 0x0101_0101_0000_0003
        res = self.img.apply(addr, D.AOP_ADD, D.ASIZE_64, opd)
        t0 = env.engine.cycle
        release = stall_link(env, stalled.port, "snp", STALL)
        task = cocotb.start_soon(w.atomic(addr, D.AOP_ADD, D.ASIZE_64, opd))
        done = await wait_for(self, task.done, ANSWER + STALL)
        if not self.check(done, f"{name}: port {w.port}'s ATOMIC not answered in "
                                f"{ANSWER + STALL} cycles"):
            return
        # the stalled holder answers its Inv once its SNP link is ready again
        await self.cycles(max(0, release + SETTLE - env.engine.cycle))
        old, poison, failed = task.result()
        self.check(not failed and not poison and old == res.old_line,
                   f"{name}: port {w.port} atomic at {addr:#x}: failed {failed} poisoned "
                   f"{poison}, old line {hexdiff(res.old_line, old)}")
        data = [m for m in data_msgs(env, w.port, t0) if m.grant == D.GRANT_NONE]
        if not self.check(len(data) == 1, f"{name}: {len(data)} DATA (GRANT_NONE) at port "
                                          f"{w.port} for the ATOMIC, expected one"):
            return
        dat = data[0]
        self.check(dat.ack_cnt == 0, f"{name}: ATOMIC DATA with ack count {dat.ack_cnt}")
        acks = []
        for c in holders:
            invs = snoops(env, c.port, line, t0, opcode=D.SNP_INV)
            if not self.check(len(invs) == 1, f"{name}: {len(invs)} Inv of {line:#x} at "
                                              f"port {c.port}, expected one (row AT2)"):
                continue
            ack = inv_ack_after(env, c.port, invs[0].cycle)
            if not self.check(ack is not None, f"{name}: no INV_ACK from port {c.port}"):
                continue
            acks.append((ack.cycle, c.port))
        if not acks:
            return
        last, last_port = max(acks)
        self.logger.info(f"{name}: SNP stall of port {stalled.port} until cycle {release}; "
                         f"INV_ACKs {acks}; DATA to port {w.port} at cycle {dat.cycle}")
        self.check(dat.cycle > last,
                   f"{name}: port {w.port}'s ATOMIC DATA (the old line) transferred at cycle "
                   f"{dat.cycle}, before port {last_port}'s INV_ACK at cycle {last} (port "
                   f"{stalled.port} held its SNP link until cycle {release}): the atomic was "
                   f"performed for the requester while a holder still had the line")
        early = [(c, p) for c, p in mem_writes_since(env, line, t0) if c <= last]
        self.check(not early, f"{name}: memory write of {line:#x} at {early} (cycle, memory "
                              f"port), before port {last_port}'s INV_ACK at cycle {last}")
        for c in holders:
            self.check(c.line_state(line) == "I", f"{name}: port {c.port} holds "
                                                  f"{c.line_state(line)} after the ATOMIC")
        for c in readers:
            if c.rc:
                await c.acquire()
            data_rb, poison_rb = await read_back(c, line)
            exp = self.img.get(line)
            self.check(not poison_rb and data_rb == exp,
                       f"{name}: port {c.port} reads back {hexdiff(exp, data_rb)}")
