"""Directory errors on a recoverable way (doc/protocol.rst, Directory errors; doc/units/
snoop_filter.rst, Entry and row layout): the state word of a held line's way is made bad while
its tag word stays good, in each directory state the mode and the configuration's clients can
make; run per mode by the test files that subclass it, with the request for the damaged line
itself (OTHER_LINE False) or for another line of its set (OTHER_LINE True).

Per case, in a fresh snoop-filter set (set index: the low log2(SF_SETS) bits of the line
address): the line X is brought into the state (EM: the first MESI-class port E stores, M;
S (MESI, MESIF): E reads, then another client reads (in MESIF, when that client is
MESI-class it becomes the forwarder, DIR_F, and then gives the line up with PutS, leaving E a
plain S holder: rows GS8 and PS4); O (MOESI): E stores, another client reads; F (MESIF, three
MESI-class ports): E reads, a second MESI-class port reads and becomes the forwarder; case
"E", OTHER_LINE only: E reads X alone, DIR_EM with a clean owner), a second line L2 of the set
is taken by E, the home is left idle, and X's way is damaged in the RAM model's storage
(ehn_sf_inject.py, a test-only force through the hierarchy): two bits of its state word
inverted (SF_UNCORR), or, in the case "EM-code" (OTHER_LINE only), its state word
rewritten with good ECC and a code the mode lacks (DIR_O outside MOESI, DIR_F in MOESI:
DIR_STATE). The scoreboard and the clients are told that X's requests may fail and that X is
recalled from every MESI-class port. Then the request:

- OTHER_LINE False: EM and O: E gives X up with its dirty data (PutM, PutO); S and F: a client
  that does not hold X reads it. The request is for the recoverable way's own line: answered
  RSPH_ERR (txnid; hid, grant, ack count 0) exactly once, a Put's data released unwritten;
- OTHER_LINE True: a client that is not X's dirty owner (and not a holder of X) reads a line Y
  of the same set that no client holds: it is served (the recovery takes the lookup's update,
  the lookup looks up again and misses; no RSPH_ERR), with memory's data.

Checked, from the pages:
- the recovery recalls X from every MESI-class port in turn: within RECALL_CYCLES one recall
  per MESI-class port is answered (the scoreboard applies each as one back-invalidation of a
  lost line) and every MESI-class port holds X in I (the clients answer the recall as the
  page's client table says: SNP_DIRTY from M or O, SNP_CLEAN from E, SNP_ACK from S, F or I);
- X's dirty data (EM, EM-code and O; for E the clean line, unchanged) is in memory
  unpoisoned after the recall: the memory agent holds it, and
  the scoreboard checks the recall's write and that no write of the Put's data is made;
- HN_FLT_STATUS has SF_UNCORR (DIR_STATE for EM-code) and not the other of the two, nor
  DIR_TAG; irq_fault is high; the directory fault event of ehn_top (flt_dir_valid with
  flt_dir_port, flt_dir_trk, flt_dir_set and flt_dir_way) pulses with the requester's port,
  the set and X's way, and a tracker entry below TRK_DEPTH;
- no client reads stale data: the requester then stores new bytes to X (an RC requester
  releases them), and every client reads X back: the bytes stored over X's value after the
  recovery (the dirty line for EM, EM-code and O, memory's line for S and F);
- the set works afterwards: L2 is given up normally (PUT_ACK), a new line of the set is read
  (GS1) and given up;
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
RECALL_CYCLES = 4000    # one recall round trip per MESI-class port, far inside this
FLT_NAMES = ("flt_dir_valid", "flt_dir_port", "flt_dir_trk", "flt_dir_set", "flt_dir_way")
# fault-source bit of DIR_TAG (doc/units/safety.rst, Fault sources; fatal at reset)
FLT_DIR_TAG = 11
FLT_ALL = (1 << 16) - 1     # HN_FLT_STATUS is write-one-to-clear
NEW_BYTES = bytes(range(0xA0, 0xA8))
NEW_OFF = 8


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
    OTHER_LINE = False

    def configure(self, cfg):
        cfg.proto = self.PROTO

    def cases(self):
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        first = ["EM", "E"] if self.OTHER_LINE else ["EM"]
        extra = ["EM-code"] if self.OTHER_LINE else []
        if self.PROTO == D.PROTO_MOESI:
            return first + ["O"] + extra
        if self.PROTO == D.PROTO_MESIF and len(mesi) > 2:
            return first + ["S", "F"] + extra
        return first + ["S"] + extra

    def lines_of(self, s, n):
        return [REGION + ((t + 1) * self.cfg.sf_sets + s) * LINE for t in range(n)]

    def mesi_ports(self):
        return [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        self.inject = SfInject(self.env.dut, self.cfg)
        self.probe = DirFaultProbe(self.env.dut.u_dut)
        self.check(not self.probe.missing, "directory fault event not found in ehn_top: "
                                           f"{', '.join(self.probe.missing)} missing")
        cocotb.start_soon(self.probe.run(self.env.dut.clk))
        self.bad_lines = set()
        for a in self.env.ccp:
            a.cache.expect_err = lambda line: line in self.bad_lines
        for k, case in enumerate(self.cases()):
            s = (FIRST_SET + k * SET_STRIDE) % self.cfg.sf_sets
            await self.one(s, case, self.env.scoreboard)

    async def make_state(self, state, line, dirty):
        """Bring the line into the directory state ('E': DIR_EM with a clean owner); returns
        the port that reads it in the request (a client that does not hold it)."""
        cfg = self.cfg
        mesi = self.mesi_ports()
        rc = [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]
        ec = self.env.ccp[mesi[0]].cache
        other = mesi[1] if len(mesi) > 1 else rc[0]
        if state == "EM":
            await ec.write(line, dirty)
        elif state == "O":
            await ec.write(line, dirty)
            await self.env.ccp[other].cache.read(line)
        else:
            await ec.read(line)
        if state == "S":
            await self.env.ccp[other].cache.read(line)
            if self.PROTO == D.PROTO_MESIF and not cfg.port_rc(other):
                # MESIF: a MESI-class second reader becomes the forwarder (GS8: DIR_F); it
                # then gives the line up with PutS while E still shares it (PS4: DIR_S,
                # owner none), which leaves the plain S holder the case needs
                await self.env.ccp[other].cache.evict(line)
        if state == "F":
            await self.env.ccp[mesi[1]].cache.read(line)
            return mesi[2]
        if state == "S":
            return mesi[2] if len(mesi) > 2 else (rc[0] if rc else mesi[-1])
        return other

    def damage(self, case, line, st, owner, sharers):
        """Damage the line's way; returns (set, way, fault source)."""
        if case == "EM-code":
            lacks = D.DIR_F if self.PROTO == D.PROTO_MOESI else D.DIR_O
            s, way = self.inject.force_state(line >> 6, st, owner, sharers, lacks)
            return s, way, D.FLT_DIR_STATE
        s, way = self.inject.flip_two(line >> 6, st, owner, sharers, word="state")
        return s, way, D.FLT_SF_UNCORR

    def damage_lost(self, case, line, st, owner, sharers, sb):
        """Damage the line's way (damage) and declare the line lost to the model and every
        client: (set, way, fault source, fault events, model recalls, cycle) at the damage,
        the counts taken so that the checks see only what follows; None when the way could
        not be damaged (a failed check)."""
        try:
            set_idx, way, src = self.damage(case, line, st, owner, sharers)
        except AssertionError as exc:
            self.check(False, f"case {case}: {exc}")
            return None
        self.bad_lines.add(line)
        sb.expect_dir_error(line)
        for a in self.env.ccp:
            a.cache.lost_lines.add(line)
        return (set_idx, way, src, len(self.probe.events), sb.model.stats["evicts"],
                self.env.engine.cycle)

    async def one(self, s, case, sb):
        cfg = self.cfg
        state = "EM" if case in ("EM-code", "E") else case
        mesi = self.mesi_ports()
        e = mesi[0]
        ec = self.env.ccp[e].cache
        line, line2, line3, line_y = self.lines_of(s, 4)
        dirty = bytes((0xE0 + i) & 0xFF for i in range(64))
        orig = self.env.store.line(line)
        reader = await self.make_state("E" if case == "E" else state, line, dirty)
        await ec.read(line2)
        await self.cycles(100)
        st, owner, sharers = sb.model.lines[line >> 6].dir()
        if not self.check(st == state, f"case {case}: the model holds line {line:#x} in {st} "
                                       f"(test construction)"):
            return
        dmg = self.damage_lost(case, line, st, owner, sharers, sb)
        if dmg is None:
            return
        set_idx, way, src, n_flt, n_recalls, since = dmg
        if self.OTHER_LINE:
            requester = reader
            rcache = self.env.ccp[requester].cache
            if rcache.rc:
                await rcache.acquire()
            data, poison = await rcache.read(line_y)
            exp = self.env.store.line(line_y)
            self.check(data == exp and not poison,
                       f"case {case}: port {requester}'s read of {line_y:#x} (another line of "
                       f"the set) returned {data.hex()} poisoned {poison}, memory "
                       f"{exp.hex()}")
            errs = [x for x in rcache.err_answers if x[1] in (line, line_y)]
            self.check(not errs, f"case {case}: port {requester} got RSPH_ERR {errs} for a "
                                 f"request of another line than the damaged one")
        elif state in ("EM", "O"):
            requester = e
            await ec.evict(line)
        else:
            requester = reader
            rcache = self.env.ccp[reader].cache
            if rcache.rc:
                await rcache.acquire()      # an RC reader drops the V copies it holds
            await rcache.read(line)
        if not self.OTHER_LINE:
            errs = [x for x in self.env.ccp[requester].cache.err_answers if x[1] == line]
            self.check(len(errs) == 1, f"case {case}: port {requester} got {len(errs)} "
                                       f"RSPH_ERR for line {line:#x} (expected 1)")
        await self.wait_recalled(case, line, n_recalls)
        base = self.env.store.line(line)
        want = orig if case == "E" else dirty
        if state in ("EM", "O"):
            self.check(base == want, f"case {case}: memory holds {base.hex()} after the "
                                     f"recovery, expected the owner's line {want.hex()}")
        await self.check_faults(case, src, requester, set_idx, way, n_flt)
        self.bad_lines.discard(line)
        sb.clear_dir_error(line)
        for a in self.env.ccp:
            a.cache.lost_lines.discard(line)
        await self.no_stale_copy(case, line, base, self.env.ccp[requester].cache)
        # the set works afterwards
        await ec.evict(line2)
        await ec.read(line3)
        await ec.evict(line3)
        for p in range(cfg.n_ccp):
            await self.env.ccp[p].cache.evict(line)
            await self.env.ccp[p].cache.evict(line_y)
        self.logger.info(f"case {case}: set {set_idx} way {way}, request from port "
                         f"{requester}, fault events {self.probe.events[n_flt:]}, since "
                         f"cycle {since}")

    async def wait_recalled(self, case, line, n_before):
        """Until the recovery has recalled the line from every MESI-class port, one recall
        each (the scoreboard applies each answered recall of the line as one
        back-invalidation); then every MESI-class port must hold it in I."""
        stats = self.env.scoreboard.model.stats
        mesi = self.mesi_ports()
        for _ in range(RECALL_CYCLES // 20):
            if stats["evicts"] - n_before >= len(mesi):
                break
            await self.cycles(20)
        await self.cycles(200)
        got = stats["evicts"] - n_before
        self.check(got == len(mesi), f"case {case}: {got} recalls of line {line:#x} answered "
                                     f"within {RECALL_CYCLES} cycles, expected one per "
                                     f"MESI-class port ({len(mesi)})")
        held = {p: self.env.ccp[p].cache.line_state(line) for p in mesi}
        self.check(all(v == "I" for v in held.values()),
                   f"case {case}: after the recovery the MESI-class ports hold line "
                   f"{line:#x} as {held} (the recall takes it from every one)")

    async def check_faults(self, case, src, requester, set_idx, way, n_flt):
        sts = await self.env.apb.read(D.HN_FLT_STATUS)
        others = {D.FLT_SF_UNCORR, D.FLT_DIR_STATE, FLT_DIR_TAG} - {src}
        self.check(sts is not None and (sts >> src) & 1,
                   f"case {case}: HN_FLT_STATUS {sts} without source {src}")
        bad = [b for b in others if sts is not None and (sts >> b) & 1]
        self.check(not bad, f"case {case}: HN_FLT_STATUS {sts} has sources {bad} as well "
                            f"(expected {src} of {sorted(others | {src})} only)")
        self.check(int(self.env.dut.irq_fault.value) == 1, f"case {case}: irq_fault low")
        new = self.probe.events[n_flt:]
        want = (requester, set_idx, way)
        hits = [ev for ev in new
                if (ev[0], ev[2], ev[3]) == want and ev[1] < self.cfg.trk_depth]
        self.check(bool(hits), f"case {case}: no directory fault event (port, set, way) = "
                               f"{want}; events {new}")
        await self.env.apb.write(D.HN_FLT_STATUS, FLT_ALL)

    async def no_stale_copy(self, case, line, base, writer):
        """The writer stores new bytes to the line; every client then reads them over the
        line's value after the recovery (a copy the recovery left would read stale)."""
        await writer.write(line + NEW_OFF, NEW_BYTES)
        if writer.rc:
            await writer.release()
        exp = bytearray(base)
        exp[NEW_OFF:NEW_OFF + len(NEW_BYTES)] = NEW_BYTES
        for a in self.env.ccp:
            c = a.cache
            if c.rc and c is not writer:
                await c.acquire()
            data, poison = await c.read(line)
            self.check(data == bytes(exp) and not poison,
                       f"case {case}: port {c.port} reads line {line:#x} after the recovery "
                       f"and port {writer.port}'s store as {data.hex()} (poisoned {poison}), "
                       f"expected {bytes(exp).hex()}")
