"""A far atomic answered RSPH_ERR by a directory error frees its tracker entry (doc/units/
tracker.rst, Answers with the error response: an action with an uncorrectable lookup records
no read, write, completion or snoop wait and frees the entry once the RSPH_ERR is in the
response register; doc/protocol.rst, Directory errors, rules 1 and 3; doc/units/safety.rst,
Error injection, SF_DBL). Two cases, one test each (CASE):

- "recover" (rule 1, the requester's line is the recoverable way's): in a fresh snoop-filter
  set the holder H (the last MESI-class port) reads line L alone (DIR_EM, E at H); the way
  that holds L is found in the filter's stored row (ehn_sf_inject.py, a read of the RAM
  model); HN_ERRINJ1 selects that way's state word (WORD = STATE) and HN_ERRINJ.SEL = SF_DBL;
  the requester Q (another port: the first MESI-class port, or in edge-pair the RC port)
  sends ATOMIC ADD on L. Expected: the ATOMIC answered RSPH_ERR once; the recovery's recall
  reaches every MESI-class port (H answers SNP_CLEAN and holds L in I) within RECALL_CYCLES;
  HN_STATUS.IDLE reads 1 again; then Q's ATOMIC ADD on L again is served with L's old value
  (memory's line: H's copy was clean) and the line read back holds the sum (the reference
  model's ALU, dv/model/ehn_atomic.py).
- "fence" (rule 3, a miss in a fenced set): H reads X and Z of a fresh set (E); X's way is
  found as above; HN_ERRINJ1 selects its tag word (WORD = TAG), SEL = SF_DBL, and Q reads Z
  (a hit on another, good way, which takes the injection: X's way is tag-lost, DIR_TAG, the
  set fenced). Q then sends ATOMIC ADD on Y, a line of the set that no way holds. Expected:
  RSPH_ERR once; HN_STATUS.IDLE reads 1 again; software clears X's way (HN_SF_CLR with the
  set and the way, BUSY polled to 0); then H's read of Y is served with memory's line within
  CLEAR_READ_CYCLES, and Q's ATOMIC ADD on Y with Y's old value (memory's), the sum read back.
  X is lost to the home after the clear (H still holds it in E: its PutE meets ST3).

The scoreboard's model is told of the directory errors (expect_dir_error: the recall of L in
"recover"; X and Y of a fenced set in "fence", X lost afterwards) and checks every other
message and memory write. HN_FLT_STATUS (SF_UNCORR, DIR_TAG) is cleared at the end.
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SEL, SRC
from dv.env.ehn_regmodel import MAP
from dv.model import ehn_rules as R
from dv.tests.top.ehn_atomic import LineImage, word_of
from dv.tests.top.ehn_err_close import ANSWER_CYCLES, LINE, ErrCloseTest
from dv.tests.top.ehn_sf_inject import SfInject

REGION = 0x6_4000_0000
SET = 13
RECALL_CYCLES = 4000        # one recall round trip per MESI-class port, far inside this
CLEAR_READ_CYCLES = 4000    # bound on the read of the line after the software clear
IDLE_READS = 100            # HN_STATUS reads for IDLE 1 after the error answer
OFF = 16                    # the atomic's word offset in the line
OPERAND = 0x0101_0101_0000_0007


class AtomicErrTest(ErrCloseTest):
    CASE = "recover"

    def lines_of(self, s, n):
        return [REGION + ((t + 1) * self.cfg.sf_sets + s) * LINE for t in range(n)]

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        mesi = self.mesi_ports()
        self.h = self.env.ccp[mesi[-1]].cache
        q = next(p for p in range(self.cfg.n_ccp) if p != mesi[-1])
        self.q = self.env.ccp[q].cache
        self.img = LineImage(self.cfg.seed)
        self.inject = SfInject(self.env.dut, self.cfg)
        s = SET % self.cfg.sf_sets
        if self.CASE == "recover":
            await self.recover(s)
        else:
            await self.fence(s)
        await self.regs.clear_all()

    def way_of(self, line):
        """The way of the filter's stored row that holds the line (as the model has it)."""
        st, owner, sharers = self.env.scoreboard.model.lines[line >> 6].dir()
        try:
            _, _, way = self.inject.find(line >> 6, R.DIR_CODES[st], owner, sharers)
        except AssertionError as exc:
            self.check(False, f"the way of line {line:#x} not found: {exc}")
            return None
        return way

    async def arm(self, way, word):
        val = MAP.field("HN_ERRINJ1", "WAY").put(0, way)
        val = MAP.field("HN_ERRINJ1", "WORD").put(val, MAP.enum("ehn_errinj_word_e")[word])
        await self.regs.write("HN_ERRINJ1", val)
        await self.regs.inject("SF_DBL")

    async def err_atomic(self, line, what):
        """Q's ATOMIC ADD on the line, which must be answered RSPH_ERR once; False when it
        is not answered."""
        t = self.now()
        task = cocotb.start_soon(self.q.atomic(line + OFF, D.AOP_ADD, D.ASIZE_64, OPERAND))
        if not await self.answer(task, ANSWER_CYCLES, f"{what}: port {self.q.port}'s ATOMIC "
                                                      f"of {line:#x}"):
            return False
        _, _, failed = task.result()
        errs = self.errs(self.q, line, t)
        self.check(failed and len(errs) == 1, f"{what}: port {self.q.port}'s ATOMIC of "
                                              f"{line:#x}: {len(errs)} RSPH_ERR (expected 1)")
        sel = await self.regs.inject_sel()
        self.check(sel == SEL["NONE"], f"{what}: HN_ERRINJ.SEL reads {sel} after the lookup "
                                       f"(the injection is one-shot)")
        return True

    async def idle_again(self, what):
        ok = await self.regs.wait_idle(reads=IDLE_READS)
        self.check(ok, f"{what}: HN_STATUS.IDLE not 1 in {IDLE_READS} reads after the "
                       f"ATOMIC's RSPH_ERR (its tracker entry is not freed)")
        return ok

    async def served_atomic(self, line, what):
        """Q's ATOMIC ADD on the line is served with the line's old value; the line then
        reads back as the model's ALU says."""
        exp_old = self.img.get(line)
        res = self.img.apply(line + OFF, D.AOP_ADD, D.ASIZE_64, OPERAND)
        task = cocotb.start_soon(self.q.atomic(line + OFF, D.AOP_ADD, D.ASIZE_64, OPERAND))
        if not await self.answer(task, ANSWER_CYCLES, f"{what}: port {self.q.port}'s second "
                                                      f"ATOMIC of {line:#x}"):
            return False
        old, poison, failed = task.result()
        if not self.check(not failed, f"{what}: port {self.q.port}'s second ATOMIC of "
                                      f"{line:#x} answered RSPH_ERR"):
            return False
        self.check(old == exp_old and not poison,
                   f"{what}: the ATOMIC of {line:#x} returned {old.hex()} (poisoned {poison}), "
                   f"expected the old line {exp_old.hex()}")
        ok = await self.read_served(self.h, line, f"{what}: read back after the ATOMIC",
                                    data=res.new_line, poison=False)
        if ok:
            self.logger.info(f"{what}: word {word_of(res.new_line, line + OFF, D.ASIZE_64):#x} "
                             f"after ADD {OPERAND:#x}")
        return ok

    # -- rule 1: the requester's line is the recoverable way's ----------------------------
    async def recover(self, s):
        what = "recoverable way, requester's line"
        sb = self.env.scoreboard
        (line,) = self.lines_of(s, 1)
        await self.h.read(line)
        await self.cycles(100)
        if not self.check(self.h.line_state(line) == "E", f"{what}: port {self.h.port} holds "
                          f"{line:#x} in {self.h.line_state(line)}, expected E (construction)"):
            return
        way = self.way_of(line)
        if way is None:
            return
        self.expect_err_on(line)
        sb.expect_dir_error(line)
        self.h.lost_lines.add(line)
        n_recalls = sb.model.stats["evicts"]
        t = self.now()
        await self.arm(way, "STATE")
        if not await self.err_atomic(line, what):
            return
        mesi = self.mesi_ports()
        recalled = await self.until(
            lambda: sb.model.stats["evicts"] - n_recalls >= len(mesi), RECALL_CYCLES)
        snp = self.env.msg_log.first(port=self.h.port, link="snp", since=t, addr=line)
        self.check(recalled and snp is not None and self.h.line_state(line) == "I",
                   f"{what}: {sb.model.stats['evicts'] - n_recalls} recalls of {line:#x} "
                   f"answered in {RECALL_CYCLES} cycles (expected {len(mesi)}, one per "
                   f"MESI-class port); snoop to port {self.h.port}: "
                   f"{'none' if snp is None else snp.opcode}; port {self.h.port} holds "
                   f"{self.h.line_state(line)} (expected I)")
        idle = await self.idle_again(what)
        sts = await self.regs.status()
        self.check((sts >> SRC["SF_UNCORR"]) & 1, f"{what}: HN_FLT_STATUS {sts:#x} without "
                                                  f"SF_UNCORR")
        if not (recalled and idle):
            return
        sb.clear_dir_error(line)
        self.h.lost_lines.discard(line)
        self.err_ok.discard(line)
        if await self.served_atomic(line, what):
            await self.give_up(line)

    # -- rule 3: a miss in a fenced set ---------------------------------------------------
    async def fence(self, s):
        what = "fenced set, a miss"
        sb = self.env.scoreboard
        x, z, y = self.lines_of(s, 3)
        await self.h.read(x)
        await self.h.read(z)
        await self.cycles(100)
        way = self.way_of(x)
        if way is None:
            return
        for ln in (x, y):
            self.expect_err_on(ln)
            sb.expect_dir_error(ln, recall=False)
        await self.arm(way, "TAG")
        ok = await self.read_served(self.q, z, f"{what}: the read of Z, a good way, that takes "
                                               f"the injection", poison=False)
        if not ok:
            return
        if not await self.err_atomic(y, what):
            return
        idle = await self.idle_again(what)
        sts = await self.regs.status()
        self.check((sts >> SRC["DIR_TAG"]) & 1, f"{what}: HN_FLT_STATUS {sts:#x} without "
                                                f"DIR_TAG")
        # the software clear of the tag-lost way ends the fence; X is lost to the home
        sb.expect_fault_line(x)
        self.h.lost_lines.add(x)
        val = MAP.field("HN_SF_CLR", "SET").put(0, s)
        val = MAP.field("HN_SF_CLR", "WAY").put(val, way)
        await self.regs.write("HN_SF_CLR", val)
        for _ in range(100):
            if not MAP.field("HN_SF_CLR", "BUSY").get(await self.regs.read("HN_SF_CLR")):
                break
        else:
            self.check(False, f"{what}: HN_SF_CLR.BUSY still 1 after clearing set {s} way "
                              f"{way}")
            return
        sb.clear_dir_error(y)
        self.err_ok.discard(y)
        ok = await self.read_served(self.h, y, f"{what}: another port's read of the line "
                                               f"after the software clear",
                                    data=self.img.get(y), poison=False,
                                    cycles=CLEAR_READ_CYCLES)
        if not ok or not idle:
            return
        await self.give_up(y)
        if await self.served_atomic(y, what):
            await self.give_up(y)
            await self.give_up(z)
            await self.give_up(x)
