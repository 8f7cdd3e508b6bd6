"""deep_outstanding_io: deep outstanding reads on every coherent port and on every I/O port
at once, the I/O requests admitted by the same accounting as the coherent ones.

From doc/units/ingress.rst ("Admission, retry and credit": reserved entries, the shared pool,
weighted round robin for admission and credits), doc/units/iobridge.rst (GetV read-once per
line piece, 32 read bursts per port) and the admission registers of the register map
(HN_IOCFG: the I/O class's arbitration weight and its limit on the shared pool; HN_POOLCAP:
the per-port cap on the pool). Every I/O request is a requester of the accounting, so no
coherent port starves beside loaded I/O ports and each requester's share follows its weight.

Set-up: HN_PORTCFGn.WEIGHT as deep_outstanding (3, 1 in edge-pair; 1, 2, 3, 4, ... in
soc-cluster); HN_IOCFG.WEIGHT = IO_WEIGHT; HN_IOCFG.LIMIT and HN_POOLCAP.CAP are read back at
their reset values (0: the defaults IO_LIM_DEF = SHR - RSV_PUT and CAP_DEF = max(1, SHR /
N_CCP), doc/units/ingress.rst, Configuration) and used in the expectation. Each coherent
port keeps QUEUE reads outstanding (GetS; GetV on an RC port), each followed by the line's
replacement (PutE; none for a clean V line): deep_outstanding's workers, lines and latency
bound. Each I/O port (cocotbext-axi AxiMaster) keeps IO_QUEUE full-line reads outstanding,
IDs 0 to IO_QUEUE - 1, on lines of its own; for RUN cycles, then all drain.

Checks:
- every coherent DATA and every I/O read's data against the initial memory pattern (no line
  is written), RRESP OKAY, the scoreboard at every grant (I/O requests through the bridge
  monitor);
- share: the lines delivered per requester (each coherent port's DATA, the I/O ports' read
  lines together as the I/O class) in cycles WARM..RUN over all lines, against the expected
  entries of ehn_admit.pool_shares (reserve plus weighted, capped pool part; all requests
  taken as Gets) over their sum, within SHARE_TOL (deep_outstanding's tolerance);
- no starvation: every coherent read within 2 x QUEUE / E_n x RTT + RTT cycles of its issue
  and every I/O read within 2 x IO_QUEUE x N_IOP / E_io x RTT + RTT (deep_outstanding's
  bound; E the requester's expected entries, RTT 120 cycles);
- the end-of-test occupancy and fault checks of ehn_base_test.

Without HN_IOCFG in the register description (the I/O class not built) the test records that
failure, runs the same traffic with the I/O weight of the ingress page (1, not counted by the
accounting), and still checks data, starvation and the coherent shares (the I/O share is
then only printed).

Cycle count: about 2 x SF_SETS + 200 (the filter's clearing sweep) + RUN (5,000) + the drain
(about 1,000): about 6,300 cycles in edge-pair, 10,300 in soc-cluster (10 to 35 s there).
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_admit import (IOCFG, IOCFG_LIMIT, IOCFG_WEIGHT, POOLCAP, POOLCAP_CAP,
                                    AdmitRegs, effective_cap, effective_io_limit, missing,
                                    pool_shares)
from dv.tests.top.ehn_iob import IobTest
from dv.tests.top.test_deep_outstanding import QUEUE, RTT, RUN, SHARE_TOL, WARM, \
    DeepOutstanding

SEED = 3411
IO_QUEUE = 16
IO_WEIGHT = 2
IO_REGION = 0x4_C000_0000
LINE = 64


@pyuvm.test()
class DeepOutstandingIo(IobTest):
    SEED = SEED

    weight = DeepOutstanding.weight

    async def bringup(self):
        await super().bringup()
        regs = AdmitRegs(self)
        for p in range(self.cfg.n_ccp):
            await regs.set_port_weight(p, self.weight(p))
        self.io_weight = None
        self.io_limit = None
        self.cap = None
        gap = missing(IOCFG, IOCFG_WEIGHT)
        if gap:
            self.check(False, f"I/O class not admitted by weight: {gap}")
        else:
            await regs.write_field(IOCFG, IOCFG_WEIGHT, IO_WEIGHT)
            self.io_weight = IO_WEIGHT
            if not missing(IOCFG, IOCFG_LIMIT):
                raw = await regs.field(IOCFG, IOCFG_LIMIT)
                self.io_limit = effective_io_limit(self.cfg, raw)
            else:
                self.check(False, f"I/O limit on the pool: {missing(IOCFG, IOCFG_LIMIT)}")
        if not missing(POOLCAP, POOLCAP_CAP):
            self.cap = effective_cap(self.cfg, await regs.field(POOLCAP, POOLCAP_CAP))
        else:
            self.check(False, f"per-port pool cap: {missing(POOLCAP, POOLCAP_CAP)}")
        self.logger.info(f"I/O weight {self.io_weight}, I/O pool limit {self.io_limit}, "
                         f"per-port pool cap {self.cap}")

    async def body(self):
        cfg = self.cfg
        n = cfg.n_ccp
        await self.cycles(2 * cfg.sf_sets + 200)
        self.stop = False
        self.lat = {p: [] for p in range(n)}
        self.data_at = {p: [] for p in range(n)}
        self.io_lat = []
        self.io_at = []
        self.next_line = {p: 0 for p in range(n)}
        self.next_io = {i: 0 for i in range(cfg.n_iop)}
        t0 = self.env.engine.cycle
        tasks = [cocotb.start_soon(self.worker(p)) for p in range(n) for _ in range(QUEUE)]
        tasks += [cocotb.start_soon(self.io_worker(i, tid)) for i in range(cfg.n_iop)
                  for tid in range(IO_QUEUE)]
        await self.cycles(RUN)
        self.stop = True
        await Combine(*tasks)
        for agent in self.env.ccp:
            await agent.cache.wait_idle()
        self.check_share(t0 + WARM, t0 + RUN)
        self.check_latency()

    # the coherent ports' reads and their latency bound are deep_outstanding's
    worker = DeepOutstanding.worker
    coherent_latency = DeepOutstanding.check_latency

    def expected_entries(self):
        return self.expected()[0]

    async def io_worker(self, iop, tid):
        master = self.env.iop[iop]
        base = IO_REGION + iop * (1 << 24)
        while not self.stop:
            k = self.next_io[iop]
            self.next_io[iop] = k + 1
            line = base + k * LINE
            t = self.env.engine.cycle
            res = await master.read(line, LINE, arid=tid)
            self.io_lat.append(self.env.engine.cycle - t)
            self.io_at.append(self.env.engine.cycle)
            exp = line_pattern(self.cfg.seed, line)
            self.check(res.resp == 0 and bytes(res.data) == exp,
                       f"I/O port {iop} read of line {line:#x}: RRESP {res.resp}, data "
                       f"{bytes(res.data).hex()}, expected {exp.hex()}")

    def expected(self):
        ports, io = pool_shares(self.cfg, [self.weight(p) for p in range(self.cfg.n_ccp)],
                                self.io_weight, self.io_limit, self.cap)
        return ports, io

    def check_share(self, lo, hi):
        counts = [sum(1 for c in self.data_at[p] if lo <= c < hi)
                  for p in range(self.cfg.n_ccp)]
        io = sum(1 for c in self.io_at if lo <= c < hi)
        total = sum(counts) + io
        if not self.check(total > 0, "no line delivered in the measured window"):
            return
        ent, io_ent = self.expected()
        ent_sum = sum(ent) + (io_ent or 0)
        for p, c in enumerate(counts):
            exp = ent[p] / ent_sum
            share = c / total
            self.logger.info(f"port {p} weight {self.weight(p)}: {c} DATA in the window, "
                             f"share {share:.3f}, expected {exp:.3f}")
            self.check(c > 0, f"port {p} (weight {self.weight(p)}): no DATA in cycles {lo} "
                              f"to {hi} beside the I/O ports (starved)")
            self.check(abs(share - exp) <= SHARE_TOL,
                       f"port {p} (weight {self.weight(p)}) share {share:.3f}, expected "
                       f"{exp:.3f} +- {SHARE_TOL}")
        share = io / total
        if io_ent is None:
            self.logger.info(f"I/O ports: {io} read lines in the window, share {share:.3f} "
                             f"(no expectation: the I/O class is not in the accounting)")
            return
        exp = io_ent / ent_sum
        self.logger.info(f"I/O class weight {self.io_weight}: {io} read lines in the window, "
                         f"share {share:.3f}, expected {exp:.3f}")
        self.check(abs(share - exp) <= SHARE_TOL,
                   f"I/O class (weight {self.io_weight}) share {share:.3f}, expected "
                   f"{exp:.3f} +- {SHARE_TOL}")

    def check_latency(self):
        self.coherent_latency()
        _, io_ent = self.expected()
        if not self.check(self.io_lat, "no I/O read completed"):
            return
        if not io_ent:
            self.logger.info(f"I/O reads: {len(self.io_lat)}, latency max "
                             f"{max(self.io_lat)} (no bound: no expected I/O entries)")
            return
        bound = int(2 * IO_QUEUE * self.cfg.n_iop / io_ent * RTT + RTT)
        self.logger.info(f"I/O reads: {len(self.io_lat)}, latency max {max(self.io_lat)}, "
                         f"mean {sum(self.io_lat) / len(self.io_lat):.0f}, bound {bound}")
        self.check(max(self.io_lat) <= bound, f"I/O port: a read took {max(self.io_lat)} "
                                              f"cycles, bound {bound}")
