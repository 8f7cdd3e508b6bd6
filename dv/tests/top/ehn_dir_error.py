"""Directory errors (doc/protocol.rst, Directory errors): a double-bit error in the way of a
held line, in each directory state the mode and the configuration's clients can make; run
per mode by the test files that subclass it.

Per case, in a fresh snoop-filter set (set index: the low log2(SF_SETS) bits of the line
address): the line L is brought into the state (EM: the first MESI-class port E stores, M;
S (MESI, MESIF): E reads, then another client reads (in MESIF, when that client is
MESI-class it becomes the forwarder, DIR_F, and then gives the line up with PutS, leaving E a
plain S holder: doc/protocol.rst, rows GS8 and PS4); O (MOESI): E stores, another client
reads; F (MESIF, three MESI-class ports): E reads, a second MESI-class port reads and becomes
the forwarder),
a second line L2 of the set is taken by E, the home is left idle, and two bits of L's way
code word are inverted in the RAM model's storage (ehn_sf_inject.py: a test-only force
through the hierarchy). The scoreboard and the clients are told that L's requests may fail
and its holders are unknown. Then the request:

- EM and O: E gives L up with its dirty data (PutM, PutO);
- S and F: a client that does not hold L reads it.

Checked, from the specification:
- the request is answered RSPH_ERR (txnid; hid, grant, ack count 0) and nothing else;
- dirty data carried by the request reaches memory, poisoned (AWUSER): the memory agent holds
  the stored bytes, the scoreboard checks the poison of the write;
- HN_FLT_STATUS.SF_UNCORR is set (HN_FLT_EN all) and irq_fault is high;
- the directory fault event (flt_dir_valid with flt_dir_port, flt_dir_trk, flt_dir_set and
  flt_dir_way, read through the hierarchy of ehn_top) pulses with the requester's port, the
  set and the way of L; its tracker entry is below TRK_DEPTH;
- the set works afterwards: L2 is still held and given up normally (PUT_ACK), a new line of
  the set is read (GS1) and, for S and F, L is read again by another client with its memory
  contents (a line written poisoned is not read back: the memory agent keeps no poison);
- every other message and memory write is checked by the scoreboard as in every test.
HN_FLT_STATUS is cleared by writing ones after each case.
"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_sf_inject import SfInject

LINE = 64
REGION = 0x7_0000_0000
FIRST_SET = 9
SET_STRIDE = 6
FLT_NAMES = ("flt_dir_valid", "flt_dir_port", "flt_dir_trk", "flt_dir_set", "flt_dir_way")


class DirFaultProbe:
    """Every cycle with flt_dir_valid high: (port, trk, set, way)."""

    def __init__(self, top):
        self.sig = {n: getattr(top, n, None) for n in FLT_NAMES}
        self.missing = [n for n, h in self.sig.items() if h is None]
        self.events = []

    async def run(self, clk):
        if self.missing:
            return
        while True:
            await RisingEdge(clk)
            if int(self.sig["flt_dir_valid"].value):
                self.events.append(tuple(int(self.sig[n].value) for n in FLT_NAMES[1:]))


class EhnDirErrorTest(EhnBaseTest):
    PROTO = D.PROTO_MESI

    def configure(self, cfg):
        cfg.proto = self.PROTO

    def cases(self):
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        if self.PROTO == D.PROTO_MOESI:
            return ["EM", "O"]
        if self.PROTO == D.PROTO_MESIF and len(mesi) > 2:
            return ["EM", "S", "F"]
        return ["EM", "S"]

    def lines_of(self, s, n):
        return [REGION + ((t + 1) * self.cfg.sf_sets + s) * LINE for t in range(n)]

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        self.inject = SfInject(self.env.dut, self.cfg)
        self.probe = DirFaultProbe(self.env.dut.u_dut)
        self.check(not self.probe.missing, "directory fault event not found in ehn_top: "
                                           f"{', '.join(self.probe.missing)} missing")
        cocotb.start_soon(self.probe.run(self.env.dut.clk))
        self.bad_lines = set()
        sb = self.env.scoreboard
        for a in self.env.ccp:
            a.cache.expect_err = lambda line: line in self.bad_lines
        for k, state in enumerate(self.cases()):
            s = (FIRST_SET + k * SET_STRIDE) % self.cfg.sf_sets
            await self.one(s, state, sb)

    async def one(self, s, state, sb):
        cfg = self.cfg
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        rc = [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]
        e = mesi[0]
        other = mesi[1] if len(mesi) > 1 else rc[0]
        ec = self.env.ccp[e].cache
        line, line2, line3 = self.lines_of(s, 3)
        dirty = bytes((0xE0 + i) & 0xFF for i in range(64))
        # bring the line into the state
        if state in ("EM", "O"):
            await ec.write(line, dirty)
        else:
            await ec.read(line)
        if state in ("S", "O"):
            await self.env.ccp[other].cache.read(line)
        if state == "S" and self.PROTO == D.PROTO_MESIF and not cfg.port_rc(other):
            # MESIF: a MESI-class second reader becomes the forwarder (GS8: DIR_F); the
            # forwarder then gives the line up with PutS while E still shares it (PS4: DIR_S,
            # owner none), which leaves the plain S holder the case needs
            await self.env.ccp[other].cache.evict(line)
        reader = other
        if state == "F":
            await self.env.ccp[mesi[1]].cache.read(line)
            reader = mesi[2]
        elif state == "S":
            reader = mesi[2] if len(mesi) > 2 else (rc[0] if rc else mesi[-1])
        await ec.read(line2)
        await self.cycles(100)
        model = sb.model
        st, owner, sharers = model.lines[line >> 6].dir()
        if not self.check(st == state, f"case {state}: the model holds line {line:#x} in {st} "
                                       f"(test construction)"):
            return
        try:
            set_idx, way = self.inject.flip_two(line >> 6, st, owner, sharers)
        except AssertionError as exc:
            self.check(False, f"case {state}: {exc}")
            return
        self.bad_lines.add(line)
        sb.expect_dir_error(line)
        for a in self.env.ccp:
            a.cache.lost_lines.add(line)
        n_flt = len(self.probe.events)
        since = self.env.engine.cycle
        # the request that meets the error
        if state in ("EM", "O"):
            requester = e
            await ec.evict(line)
        else:
            requester = reader
            rcache = self.env.ccp[reader].cache
            if rcache.rc:
                await rcache.acquire()      # an RC reader drops the V copies it holds
            await rcache.read(line)
        errs = [x for x in self.env.ccp[requester].cache.err_answers if x[1] == line]
        self.check(len(errs) == 1, f"case {state}: port {requester} got {len(errs)} RSPH_ERR "
                                   f"for line {line:#x} (expected 1)")
        await self.cycles(200)
        if state in ("EM", "O"):
            got = self.env.store.line(line)
            self.check(got == dirty, f"case {state}: memory holds {got.hex()} after the error, "
                                     f"expected the dirty line {dirty.hex()}")
        sts = await self.env.apb.read(D.HN_FLT_STATUS)
        self.check(sts is not None and (sts >> D.FLT_SF_UNCORR) & 1,
                   f"case {state}: HN_FLT_STATUS {sts} without SF_UNCORR")
        self.check(int(self.env.dut.irq_fault.value) == 1, f"case {state}: irq_fault low")
        new = self.probe.events[n_flt:]
        want = (requester, set_idx, way)
        hits = [ev for ev in new if (ev[0], ev[2], ev[3]) == want and ev[1] < cfg.trk_depth]
        self.check(bool(hits), f"case {state}: no directory fault event (port, set, way) = "
                               f"{want}; events {new}")
        await self.env.apb.write(D.HN_FLT_STATUS, (1 << D.FLT_N) - 1)
        # the set works afterwards
        await ec.evict(line2)
        await ec.read(line3)
        await ec.evict(line3)
        self.bad_lines.discard(line)
        if state not in ("EM", "O"):
            # a clean line: memory holds it unpoisoned (a poisoned line is not read back:
            # the memory agent keeps no poison)
            ocache = self.env.ccp[other].cache
            if ocache.rc:
                await ocache.acquire()
            data, _ = await ocache.read(line)
            exp = self.env.store.line(line)
            self.check(data == exp, f"case {state}: line {line:#x} read again after the "
                                    f"error: {data.hex()}, memory {exp.hex()}")
        for p in range(cfg.n_ccp):
            await self.env.ccp[p].cache.evict(line)
        self.logger.info(f"case {state}: set {set_idx} way {way}, request from port "
                         f"{requester}, fault events {new}, since cycle {since}")
