"""mem_lost_fill: as many lost writes on memory port 0 as its write-back buffer has entries
(WBB_DEPTH, 64: doc/units/memory_interface.rst, Configuration), then one more write on each
memory port. A lost line holds no buffer entry while the port's lost-line record has room,
and beyond it at most WBB_DEPTH - 4 lost entries are kept, so at least four entries stay for
writes (B responses, errors and freeing); a write waiting for a full buffer of one memory port
does not hold the writes of the other ports (Ordering and Stalls); and no request goes
unanswered, every fault being ended within a programmed time and reported
(doc/units/safety.rst, Timeouts).

Writers: RC ports, each line written with a full-line PutV (GetV, a store of 64 bytes, the
line's replacement): edge-pair's RC port 1; in soc-cluster ports 0 and 1 are programmed RC
(one memory port in edge-pair, so the memory port 1 part is left out there: it has no
memory port 1). The reader is the first MESI-class port that is not a writer.

1. Memory port 0 answers SLVERR to the write and to the retry of each of LOST (64) distinct
   lines of memory port 0 (inject_error, writes only, two each); the lines are written by
   writer 0, FILL_TASKS at a time. Checked: every PutV answered COMP, the 128 error B
   responses given within FILL_LIMIT cycles of the last PutV, HN_FLT_CNT counting 128
   MEM_RESP events (a retry and a lost write per line).
2. HN_TMO_MEM = TMO_MEM (2000). Writer 0: PutV of another line of memory port 0 (L0);
   OTHER_GAP (50) cycles later, in soc-cluster, writer 1: PutV of a line of memory port 1
   (L1); both lines staged (GetV and store) before, so only the PutVs are timed.
   Checked: L1's PutV answered COMP within OTHER_LIMIT (500) cycles, far below HN_TMO_MEM (a
   write of memory port 1 waits for nothing of memory port 0), and memory port 1 holds L1's
   data within OTHER_LIMIT cycles of that COMP; L0's PutV answered COMP (entries stay for
   writes) within END_LIMIT cycles of its issue (HN_TMO_MEM + P + 8, the detection bound of a
   timer of step P = ceil(HN_TMO_MEM / 8), plus 100 for the answer: the bound of a write
   ended by a timeout, so a PutV that waits longer is neither completed nor ended), and
   memory port 0 holds L0's data within OTHER_LIMIT cycles of that COMP. A PutV not answered
   in its bound fails the test, and the test then stops there (no drain: the request would
   hold the end-of-test drain).
3. The reader reads the first and the last lost line (lost first and last: the one in the
   lost-line record, the other, with the record full by then, kept as a lost entry, by the
   page's rule; which is which is not observed): both poisoned (every later read of a lost
   line is poisoned until the line is written again).
The scoreboard is told that the lost lines are lost, so their data checks are notes; their
poison is checked here. L0 and L1 are checked by the scoreboard as any line.

Cycles: about 4,000 to 6,000 after the bring-up.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_mem_write_fault import LINE, EhnMemWriteFaultTest, line_data

SEED = 6163
LOST = 64               # WBB_DEPTH of memory port 0
FILL_TASKS = 8
FILL_LIMIT = 3000
TMO_MEM = 2000
TMO_STEP = 250          # ceil(TMO_MEM / 8)
END_LIMIT = TMO_MEM + TMO_STEP + 8 + 100
OTHER_GAP = 50
OTHER_LIMIT = 500
READ_LATENCY = 20
BASE = 0x6_4000_0000


@pyuvm.test()
class MemLostFill(EhnMemWriteFaultTest):
    SEED = SEED
    END_FAULTS = ("MEM_RESP",)

    def configure(self, cfg):
        self.N_WRITERS = 2 if cfg.n_mem > 1 else 1
        super().configure(cfg)
        cfg.watchdog_cycles = 30000
        self.hung = False

    async def drain(self, check_idle=True):
        if self.hung:
            self.logger.info("a PutV was not answered in its bound: no drain (it would wait "
                             "for that request)")
            return
        await super().drain(check_idle)

    def lost_lines(self):
        lines = []
        addr = BASE
        while len(lines) < LOST:
            addr = self.line_on_port(addr, 0)
            lines.append(addr)
            addr += LINE
        return lines

    async def fill(self, w, lines):
        answers = {}
        todo = list(lines)

        async def worker():
            while todo:
                addr = todo.pop(0)
                await self.stage(w, addr, line_data(lines.index(addr) + 3))
                answers[addr] = await self.put(w, addr)
        tasks = [cocotb.start_soon(worker()) for _ in range(FILL_TASKS)]
        for t in tasks:
            await t
        return answers

    def errors_given(self, lines):
        mem0 = self.env.mem[0]
        want = set(lines)
        return sum(1 for a, _ in mem0.write_log if a in want)

    async def timed_put(self, port, addr, out):
        out["start"] = self.env.engine.cycle
        out["end"], out["failed"] = await self.put(port, addr)

    async def body(self):
        env = self.env
        regs = FaultRegs(env)
        for m in env.mem:
            m.set_read_timing(latency=READ_LATENCY)
        writers = self.writers()
        r = self.reader()
        lost = self.lost_lines()
        l0 = self.line_on_port(lost[-1] + LINE, 0)
        l1 = self.line_on_port(BASE, 1) if self.cfg.n_mem > 1 else None
        for addr in lost:
            env.mem[0].inject_error(addr, addr + LINE, D.AXI_RESP_SLVERR, kinds=("write",),
                                    count=2)
        for addr in lost:
            env.scoreboard.expect_fault_line(addr)
        await self.cycles(50)
        # 1. the buffer of memory port 0 fills with lost lines
        answers = await self.fill(writers[0], lost)
        bad = [f"{a:#x}" for a, (_, failed) in answers.items() if failed]
        self.check(len(answers) == LOST and not bad,
                   f"{len(answers)} of {LOST} PutVs answered, {len(bad)} of them RSPH_ERR "
                   f"({', '.join(bad[:4])}): expected every PutV answered COMP")
        ok = await self.wait_for(lambda: self.errors_given(lost) >= 2 * LOST, FILL_LIMIT, 10)
        self.check(ok, f"{self.errors_given(lost)} of {2 * LOST} SLVERR B responses given "
                       f"within {FILL_LIMIT} cycles of the last PutV (a write and its retry "
                       f"per line)")
        await self.cycles(50)
        n = await regs.count("MEM_RESP")
        self.check(n == 2 * LOST, f"HN_FLT_CNT counts {n} MEM_RESP events after the lost "
                                  f"writes, expected {2 * LOST} (a retry and a lost write per "
                                  f"line)")
        self.logger.info(f"{LOST} lost lines of memory port 0 at cycle {env.engine.cycle}")
        # 2. one more write on each memory port
        await self.cycles(await regs.set_tmo(mem=TMO_MEM))
        d0 = line_data(1)
        d1 = line_data(2)
        await self.stage(writers[0], l0, d0)
        if l1 is not None:
            await self.stage(writers[1], l1, d1)
        r0 = {}
        r1 = {}
        cocotb.start_soon(self.timed_put(writers[0], l0, r0))
        await self.cycles(OTHER_GAP)
        if l1 is None:
            self.logger.info("memory port 1 part left out: this configuration has one "
                             "memory port")
        else:
            cocotb.start_soon(self.timed_put(writers[1], l1, r1))
            await self.wait_for(lambda: "end" in r1, OTHER_LIMIT)
            if not self.check("end" in r1, f"port {writers[1]}'s PutV of line {l1:#x} "
                                           f"(memory port 1) not answered within "
                                           f"{OTHER_LIMIT} cycles, while port {writers[0]}'s "
                                           f"PutV of line {l0:#x} (memory port 0, buffer full "
                                           f"of lost lines) waits"):
                self.hung = True
            else:
                self.check(not r1["failed"], f"port {writers[1]}'s PutV of line {l1:#x} "
                                             f"(memory port 1) answered RSPH_ERR")
                self.check(await self.wait_for(lambda: env.store.line(l1) == d1, OTHER_LIMIT),
                           f"memory port 1 does not hold line {l1:#x}'s new data within "
                           f"{OTHER_LIMIT} cycles of its PutV's COMP")
        await self.wait_for(lambda: "end" in r0, END_LIMIT - (env.engine.cycle - r0["start"]))
        if not self.check("end" in r0, f"port {writers[0]}'s PutV of line {l0:#x} (memory "
                                       f"port 0, buffer full of lost lines) not answered "
                                       f"within {END_LIMIT} cycles with HN_TMO_MEM "
                                       f"{TMO_MEM}: neither completed nor ended by a timeout"):
            self.hung = True
            return
        self.logger.info(f"line {l0:#x}: PutV answered {'RSPH_ERR' if r0['failed'] else 'COMP'}"
                         f" {r0['end'] - r0['start']} cycles after its issue")
        if self.check(not r0["failed"], f"port {writers[0]}'s PutV of line {l0:#x} (memory "
                                        f"port 0, after {LOST} lost lines) answered RSPH_ERR, "
                                        f"expected COMP (entries stay for writes)"):
            self.check(await self.wait_for(lambda: env.store.line(l0) == d0, OTHER_LIMIT),
                       f"memory port 0 does not hold line {l0:#x}'s new data within "
                       f"{OTHER_LIMIT} cycles of its PutV's COMP")
        if self.hung:
            return
        # 3. the lost lines still read poisoned
        rc = env.ccp[r].cache
        for addr in (lost[0], lost[-1]):
            got, poison = await rc.read(addr)
            self.check(poison, f"port {r}'s read of lost line {addr:#x} returned the line "
                               f"not poisoned ({got.hex()})")
            await rc.evict(addr)
