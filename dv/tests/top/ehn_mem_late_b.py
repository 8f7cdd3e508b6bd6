"""A B response that comes after its write was ended by the write timeout, in AXI4 order, and a
second write of the same AWID that still awaits its own B (doc/units/memory_interface.rst,
Write channel, B responses, errors and freeing, Requirements on the memory: writes of one
AWID are answered in AW order; doc/architecture.rst, Ordering and serialization).

HN_TMO_MEM is TMO_MEM (800): the write timeout's step is P = ceil(800 / 8) = 100 and a write
is due after nine ticks of that step from its AW handshake (8P to 9P cycles plus the tick
phase, at most P), so the first write is ended within 10P cycles of its AW and the second is
not ended before 8P (800) cycles after its own. HN_FLT_CNT is read until it counts the first
write's MEM_RESP, at most TMO_LIMIT (10P + 100 for the event's way to the register and the
reads) cycles after its AW. The memory agent makes a write visible at its B, the latest
point AXI4 allows, and returns B in write order over all IDs; its B latencies are held per
write (hold_b): the first write's B HOLD_FIRST (1200) cycles after its last W beat, past its
timeout and past the second write's AW; the second write's HOLD_SECOND (600), which brings
it after the read below and before its own timeout, so the second write still awaits its B,
not ended, when the read is answered (were it ended, the page's answer would be a poisoned
read). Reads take READ_LATENCY (40) cycles.

Sequence: the writer (an RC port) stages the lines, then PutV of the first line A (answered
COMP); its write times out (HN_FLT_CNT MEM_RESP 1 within TMO_LIMIT cycles of A's AW, while A's
B is still held); then PutV of the second write: of line B (same low eight line
bits, so the same AWID, and the same memory port) or, with SAME_LINE, of A again (full line:
the merged row enables all 64 bytes, so it is not poisoned, B responses, errors and freeing).
Its AW comes before A's late B. Memory then answers A's B, in order. After it, and before the
second write's own B, the reader (a MESI-class port) reads the second write's line.

Checked:
- the read returns the second write's data, unpoisoned: the buffer keeps that write until its
  own B, and a late B of an ended write is never counted for another write of its AWID (the
  failure text names what came instead: memory's older copy of line B, or with SAME_LINE
  the timed-out write's data);
- the late B is reported: HN_FLT_CNT counts two MEM_RESP events once it has come (the
  timeout's lost write and the late B, dropped) and still two at the end (the second write's
  own B is taken by its write, not reported stray);
- without SAME_LINE the lost line A reads poisoned (its entry is the newest of its line);
- memory holds the second write's data once every B has come; the first-error log names
  MEM_RESP, its class and line A's address; MEM_RESP is declared at the end;
- preconditions of the case, each failing the test when not met: A's B not yet given at its
  timeout, the second write's AW before A's B, the read done before the second write's B
  and before 8P cycles after the second write's AW (before it could be ended).
Every message and memory write is checked by the scoreboard too (line A is declared lost to
it once its write has timed out, except with SAME_LINE, where every read is of the second
write, whose value the model holds).

Cycles: about 3,000 after the bring-up in either configuration.
"""

from dv.agents.mem.mem_agent import wait_quiet
from dv.env.ehn_fault_regs import CLS_NAME, SRC, FaultRegs
from dv.tests.top.ehn_mem_write_fault import LINE, EhnMemWriteFaultTest, line_data

TMO_MEM = 800
TMO_STEP = 100      # ceil(TMO_MEM / 8)
TMO_LIMIT = 10 * TMO_STEP + 100
HOLD_FIRST = 1200
HOLD_SECOND = 600
READ_LATENCY = 40
BASE = 0x6_3000_0040


class EhnLateBTest(EhnMemWriteFaultTest):
    END_FAULTS = ("MEM_RESP",)
    SAME_LINE = False

    async def body(self):
        env = self.env
        regs = FaultRegs(env)
        for m in env.mem:
            m.set_read_timing(latency=READ_LATENCY)
        w = self.writers()[0]
        r = self.reader()
        a = self.line_on_port(BASE, 0)
        b = a if self.SAME_LINE else self.same_awid_line(a)
        nb = 2 if self.SAME_LINE else 1          # the second write is line b's nb-th
        mem = self.mem(a)
        if self.SAME_LINE:
            mem.hold_b(a, a + LINE, [HOLD_FIRST, HOLD_SECOND])
        else:
            mem.hold_b(a, a + LINE, [HOLD_FIRST])
            mem.hold_b(b, b + LINE, [HOLD_SECOND])
        await self.cycles(await regs.set_tmo(mem=TMO_MEM) + 20)
        d1 = line_data(1)
        d2 = line_data(2)
        old_b = env.store.line(b)
        await self.stage(w, a, d1)
        if not self.SAME_LINE:
            await self.stage(w, b, d2)
        await self.put(w, a, keep=self.SAME_LINE)
        if not self.check(await self.wait_for(lambda: self.aw_cycle(a) is not None, 200),
                          f"line {a:#x}: no AW within 200 cycles of its PutV's COMP"):
            return
        aw_a = self.aw_cycle(a)
        n = 0
        while not n and env.engine.cycle < aw_a + TMO_LIMIT:
            n = await regs.count("MEM_RESP")
        self.check(n == 1, f"line {a:#x}: HN_FLT_CNT counts {n} MEM_RESP events "
                           f"{env.engine.cycle - aw_a} cycles after its AW with HN_TMO_MEM "
                           f"{TMO_MEM}, expected 1 (the write ended by the write timeout)")
        self.logger.info(f"line {a:#x}: MEM_RESP counted {env.engine.cycle - aw_a} cycles "
                         f"after its AW")
        self.check(not self.b_given(a), f"line {a:#x}: memory's B came before the write "
                                        f"timeout was checked (the case is not built)")
        if not self.SAME_LINE:
            env.scoreboard.expect_fault_line(a)
        if self.SAME_LINE:
            await self.stage(w, a, d2)           # a store to the valid copy: no GetV
        await self.put(w, b)
        await self.wait_for(lambda: self.aw_cycle(b, nb) is not None, 200)
        aw_b = self.aw_cycle(b, nb)
        self.check(aw_b is not None and not self.b_given(a),
                   f"line {b:#x}: the second write's AW (cycle {aw_b}) did not come before "
                   f"the late B of line {a:#x} (the case is not built)")
        self.check(await self.wait_for(lambda: self.b_given(a), HOLD_FIRST + 200),
                   f"line {a:#x}: memory's held B not given")
        await self.cycles(20)
        n = await regs.count("MEM_RESP")
        self.check(n == 2, f"line {a:#x}: HN_FLT_CNT counts {n} MEM_RESP events after the "
                           f"late B of the write ended by the timeout, expected 2 (the late B "
                           f"dropped and reported)")
        got, poison = await env.ccp[r].cache.read(b)
        before_b = not self.b_given(b, nb)
        done = env.engine.cycle
        what = ("memory's older copy of the line" if got == old_b else
                "the timed-out write's data" if got == d1 else
                "the second write's data" if got == d2 else "other data")
        self.check(got == d2 and not poison,
                   f"port {r}'s read of line {b:#x} after the late B of the timed-out write "
                   f"of line {a:#x} (same AWID) and before the second write's own B: {what} "
                   f"({got.hex()}), poisoned {poison}; expected the second write's data "
                   f"{d2.hex()} unpoisoned")
        self.check(before_b, f"line {b:#x}: the second write's B came before the read "
                             f"completed (the case is not built)")
        self.check(aw_b is not None and done < aw_b + 8 * TMO_STEP,
                   f"line {b:#x}: the read completed at cycle {done}, not before 8P after the "
                   f"second write's AW (cycle {aw_b}; the case is not built)")
        if not self.SAME_LINE:
            got_a, poison_a = await env.ccp[r].cache.read(a)
            self.check(poison_a, f"port {r}'s read of line {a:#x}, whose write was ended by "
                                 f"the timeout, returned the line not poisoned "
                                 f"({got_a.hex()})")
        self.check(await wait_quiet(env.mem, env.dut.clk),
                   "memory agents still busy after 200,000 cycles")
        got_mem = env.store.line(b)
        self.check(got_mem == d2, f"memory line {b:#x} after every B: {got_mem.hex()}, "
                                  f"expected {d2.hex()}")
        n = await regs.count("MEM_RESP")
        self.check(n == 2, f"HN_FLT_CNT counts {n} MEM_RESP events at the end, expected 2 "
                           f"(the second write's own B taken by it, not reported stray)")
        log = await regs.read_log()
        cls = regs.expected_class("MEM_RESP")
        self.check(log.valid and log.src == SRC["MEM_RESP"] and log.cls == cls
                   and log.addr == a,
                   f"fault log {log.text()}: expected MEM_RESP, class {CLS_NAME[cls]}, "
                   f"address {a:#x}")
        await env.ccp[r].cache.evict(b)
        if not self.SAME_LINE:
            await env.ccp[r].cache.evict(a)
        await env.ccp[w].cache.acquire()
