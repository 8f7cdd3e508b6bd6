"""atomic_misaligned: far atomics whose address is not aligned to their size are answered
RSPH_ERR at the ingress and never executed.

Expected behaviour from doc/units/ingress.rst ("Recovery", Atomics; "Parity and illegal
messages") and doc/coherent_port.rst ("Error response"): an ATOMIC with addr[1:0] not zero
for ASIZE_32 or addr[2:0] not zero for ASIZE_64 is taken, answered RSPH_ERR after its two
WR_DATA beats (discarded), FLT_CCP_ILLEGAL for the port (CCP_ILLEGAL in HN_FLT_STATUS and,
as the first fault after a clear, in HN_FLT_LOG0 with the port), and the atomic unit never
sees it. No size is illegal: the 1-bit asize field names ASIZE_32 or ASIZE_64 with every
value (a flipped asize is a parity error, a case of ingress_link_errors).

From every coherent port, each misaligned offset below (both beats of the line, both sizes,
each aop class: arithmetic, logic, swap, compare-swap, min/max) on a line of its own: the
answer is RSPH_ERR; flt_req_illegal_o (through the hierarchy) pulses with exactly the port's
bit and no other ingress fault pulses; HN_FLT_STATUS and HN_FLT_LOG0 as above; the line then
reads back as its initial pattern (nothing written, the model's line); then an aligned
atomic of the same size at the word the misaligned address falls in returns the unchanged
line and leaves the result the reference ALU (dv/model/ehn_atomic.py) computes. The
scoreboard's model expects RSPH_ERR for the misaligned requests and no memory write.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_atomic import LineImage, hexdiff, read_back
from dv.tests.top.ehn_ingress_recovery import EhnIngressRecoveryTest

SEED = 4511
REGION = 0x6_6000_0000
# (address offset in the line, size, aop): offsets not aligned to the size, in both beats
CASES = ((0x01, D.ASIZE_32, D.AOP_ADD), (0x02, D.ASIZE_32, D.AOP_XOR),
         (0x23, D.ASIZE_32, D.AOP_SWAP), (0x04, D.ASIZE_64, D.AOP_ADD),
         (0x2A, D.ASIZE_64, D.AOP_CAS), (0x07, D.ASIZE_64, D.AOP_UMAX),
         (0x3D, D.ASIZE_64, D.AOP_OR))


@pyuvm.test()
class AtomicMisaligned(EhnIngressRecoveryTest):
    SEED = SEED

    async def body(self):
        await self.cycles(2 * self.cfg.sf_sets + 200)
        self.regs = FaultRegs(self.env)
        if not self.start_fault_probe():
            return
        img = LineImage(self.cfg.seed)
        lines = set()
        for p in range(self.cfg.n_ccp):
            self.env.ccp[p].cache.expect_err = lambda line: line in lines
        await self.regs.clear_all()
        for p in range(self.cfg.n_ccp):
            cache = self.env.ccp[p].cache
            for i, (off, asize, aop) in enumerate(CASES):
                line = REGION + (p * len(CASES) + i) * 64
                lines.add(line)
                what = f"port {p} ATOMIC aop {aop} size {asize} at line offset {off:#x}"
                t0 = self.env.engine.cycle
                old, poison, failed = await cache.atomic(line + off, aop, asize, 0x5a5a_0001,
                                                         swap=0x77)
                self.check(failed, f"{what}: answered DATA (poisoned {poison}), expected "
                                   f"RSPH_ERR")
                await self.cycles(8)
                t1 = self.env.engine.cycle
                got = [(c, nm, v) for c, nm, v in self.faults if t0 <= c <= t1]
                self.check(got and all(nm == "flt_req_illegal_o" and v == 1 << p
                                       for _, nm, v in got),
                           f"{what}: fault events {got}, expected flt_req_illegal_o with "
                           f"bit {p} only")
                await self.check_regs(p, what)
                data, _ = await read_back(self.env.ccp[0].cache, line)
                exp = line_pattern(self.cfg.seed, line)
                self.check(data == exp, f"{what}: line changed: {hexdiff(exp, data)}")
                aligned = line + off - off % (8 if asize == D.ASIZE_64 else 4)
                res = img.apply(aligned, D.AOP_ADD, asize, 3)
                old, poison, failed = await cache.atomic(aligned, D.AOP_ADD, asize, 3)
                self.check(not failed and not poison and old == res.old_line,
                           f"{what}: aligned ADD afterwards: {hexdiff(res.old_line, old)}")
                data, _ = await read_back(self.env.ccp[0].cache, line)
                self.check(data == res.new_line, f"{what}: after the aligned ADD: "
                                                 f"{hexdiff(res.new_line, data)}")
        stray = [x for x in self.faults if x[1] != "flt_req_illegal_o"]
        self.check(not stray, f"fault events besides flt_req_illegal_o: {stray[:6]}")

    async def check_regs(self, port, what):
        st = await self.regs.status()
        self.check(st == 1 << SRC["CCP_ILLEGAL"], f"{what}: HN_FLT_STATUS {st:#x}, expected "
                                                  f"CCP_ILLEGAL only")
        log = await self.regs.read_log()
        self.check(log.valid and log.src == SRC["CCP_ILLEGAL"] and log.port == port,
                   f"{what}: HN_FLT_LOG0 {log.text()}, expected CCP_ILLEGAL port {port}")
        await self.regs.clear_all()
