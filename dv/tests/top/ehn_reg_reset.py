"""Rounds of one domain's reset alone against the APB crossing (base of reg_core_reset and
reg_apb_reset).

Written from doc/units/register_block.rst (The crossing; Ordering and Stalls) and
doc/registers.rst: the APB crossing survives a reset of either domain alone. An access in
flight when one domain resets is answered PSLVERR or completed once, never replayed, and every
later access returns its own word.

Each round k resets one domain (RESET = "core": rst_n alone, the APB reset released; "apb":
apb_presetn alone, the core reset released) in one of three states: between accesses ("none"),
d ns into a write of HN_TMO_SNP = V_k ("write") or d ns into a read of HN_TMO_REQ ("read"),
d from 0 to 93 ns in steps (3 ns in edge-pair): an access takes about 7 APB cycles, so the
resets fall on every phase of the access and the crossing. Before the access: HN_TMO_SNP =
S_k, HN_TMO_REQ = R_k and HN_CTRL.EN = 1 written and read back (EN is the register the
measured failure replayed: a core reset with the APB idle brought HN_CTRL.EN back to 1 and left
every later read one access behind), and in every other round one read more, so that the
reset falls after an odd number of accesses since the start in every other round (a crossing
whose two sides reset apart meets an even number consistent).

- APB reset: the APB master is reset with its domain (the access in flight is dropped, PSEL
  and PENABLE fall with the reset). Registers are in the core domain and keep their values
  (the interrupted write may have been taken: HN_TMO_SNP reads S_k or V_k); no transfer
  completes while the reset is held.
- Core reset (held 2 to 8 core cycles, by round): the APB master is not reset; the access in
  flight must complete exactly once (one PREADY) within ACCESS_WAIT APB cycles, and it is
  never executed after the reset (the page's table, "Core reset, access raised": answered
  PSLVERR; if it was executed before, the reset cleared its effect): a read returns R_k
  (executed before the reset) or PSLVERR with PRDATA 0, never the reset value (that would be
  a read of the reset register file); after a write every register, HN_TMO_SNP included,
  reads its reset value. In a "none" round the whole map is read and must equal the reset
  values (HN_CTRL.EN 0: no replay of the last write). Eight more rounds ("during") start a
  write of HN_TMO_SNP 0 to 7 core cycles into a core reset of 10 cycles: PSLVERR and PRDATA
  0 (a transfer started while the core side is not alive), HN_TMO_SNP at its reset value.

Then, in every round, a sequence whose words all differ (so a read one access behind returns
another register's word or a write's 0): write HN_TMO_SNP = A_k, HN_TMO_MEM = B_k, HN_TMO_REQ
= C_k, each read back, HN_TMO_SNP read again (a replay of the interrupted write would bring
back V_k), HN_ID, HN_CFG_INFO0, HN_CTRL and HN_FLT_FATAL read. Every access goes through
RegBus: one completion per access, PRDATA and PSLVERR against the register model.
"""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from dv.env.ehn_regbus import RegBus
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest

DELAY_STEP_NS = {"edge-pair": 3, "soc-cluster": 6}
DELAY_END_NS = 96
HOLD_APB_CYCLES = 4         # an APB reset held this long
HOLD_CORE_CYCLES = 8        # a core reset held 2 to this many core cycles
AFTER_APB_CYCLES = 5
ACCESS_WAIT = 200           # APB cycles for an access in flight at a core reset to complete

SNP = MAP.addr("HN_TMO_SNP")
REQ = MAP.addr("HN_TMO_REQ")
MEM = MAP.addr("HN_TMO_MEM")
CTRL = MAP.addr("HN_CTRL")
HN_ID = MAP.addr("HN_ID")
INFO0 = MAP.addr("HN_CFG_INFO0")
FATAL = MAP.addr("HN_FLT_FATAL")
EN_1 = MAP.field("HN_CTRL", "EN").put(0, 1)


class RegResetRounds(EhnBaseTest):
    RESET = None            # "core" or "apb"

    async def bringup(self):
        pass

    async def body(self):
        self.bus = RegBus(self.env)
        self.taken = 0
        self.interrupted = 0
        self.pslverr = 0
        k = 0
        step = DELAY_STEP_NS.get(self.cfg.name, max(DELAY_STEP_NS.values()))
        for kind in ("none", "write", "read"):
            for d in range(0, DELAY_END_NS, step):
                await self.round(k, kind, d)
                k += 1
        if self.RESET == "core":
            for d in range(HOLD_CORE_CYCLES):
                await self.round(k, "during", d)
                k += 1
        await self.bus.check_map(f"after every {self.RESET} reset")
        self.logger.info(f"reg_{self.RESET}_reset: {k} rounds, {self.interrupted} interrupted "
                         f"writes, {self.taken} of them taken, {self.pslverr} accesses in "
                         f"flight answered PSLVERR; {self.bus.checks} accesses checked")

    # -- the resets ----------------------------------------------------------------------
    async def apb_reset(self):
        dut = self.env.dut
        dut.apb_presetn.value = 0
        self.env.apb.reset()            # the master's queue and transfer are dropped
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        await ClockCycles(dut.apb_pclk, HOLD_APB_CYCLES)
        await Timer(1700, "ps")         # released away from both clocks' edges
        dut.apb_presetn.value = 1
        await ClockCycles(dut.apb_pclk, AFTER_APB_CYCLES)
        await FallingEdge(dut.apb_pclk)

    @staticmethod
    def hold(k):
        """Core cycles the core reset of round k is held: 2 to HOLD_CORE_CYCLES."""
        return 2 + k % (HOLD_CORE_CYCLES - 1)

    async def core_reset(self, cycles):
        """rst_n asserted now (asynchronously), held `cycles` core cycles, released at a
        falling edge of clk, then AFTER_APB_CYCLES APB cycles before the next access; the
        register mirror returns to the reset values. No client or memory traffic runs in
        these tests, so the agents need no reset of their own."""
        dut = self.env.dut
        dut.rst_n.value = 0
        self.bus.mirror.reset()
        await ClockCycles(dut.clk, max(cycles, 1))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # the crossing answers PSLVERR while the APB side sees the core side not alive (the
        # page's table, "Core reset, APB idle"): the core side is alive again within a few
        # core cycles of the release and the APB side sees it two to three APB edges later
        await ClockCycles(dut.apb_pclk, AFTER_APB_CYCLES)
        await FallingEdge(dut.apb_pclk)

    # -- one round -----------------------------------------------------------------------
    async def round(self, k, kind, delay_ns):
        bus = self.bus
        s_k, v_k, r_k = 0x5000_0000 + k, 0xA000_0000 + k, 0x0C00_0000 + k
        await bus.check_write(SNP, s_k)
        await bus.check_write(REQ, r_k)
        await bus.check_read(SNP)
        await bus.check_read(REQ)
        await bus.check_write(CTRL, EN_1)
        await bus.check_read(CTRL)
        # every other round has an odd number of accesses completed since the test began
        # when the reset comes (a handshake whose two sides reset apart is consistent after
        # an even number only)
        in_flight = int(kind != "none")
        if (bus.accesses + in_flight) % 2 != k % 2:
            await bus.check_read(HN_ID)
        await FallingEdge(self.env.dut.apb_pclk)
        first = len(bus.log)
        task = None
        if kind == "write":
            task = cocotb.start_soon(bus.write(SNP, v_k))
        elif kind == "read":
            task = cocotb.start_soon(bus.read(REQ))
        if delay_ns and kind != "during":
            await Timer(delay_ns, "ns")
        what = f"round {k}: {self.RESET} reset {delay_ns} ns into " \
               f"{'a ' + kind if task else 'no'} access"
        t_reset = cocotb.utils.get_sim_time("ns")
        if kind == "during":
            hold = HOLD_CORE_CYCLES + 2
            what = f"round {k}: a write started {delay_ns} core cycles into a core reset of " \
                   f"{hold} cycles"
            self.env.dut.rst_n.value = 0
            self.bus.mirror.reset()
            await ClockCycles(self.env.dut.clk, delay_ns)
            task = cocotb.start_soon(bus.write(SNP, v_k))
            await self.core_reset(hold - delay_ns)
            await self.after_core_reset(what, kind, task, first, t_reset, v_k, r_k)
        elif self.RESET == "apb":
            if task is not None and not task.done():
                task.cancel()
            await self.apb_reset()
            extra = [c for c in bus.log[first:] if c.time_ns > t_reset]
            self.check(not extra, f"{what}: {len(extra)} completions during or after the APB "
                       f"reset: {extra}")
            done = [c for c in bus.log[first:] if c.time_ns <= t_reset]
            await self.after_apb_reset(what, kind, done, s_k, v_k)
        else:
            await self.core_reset(self.hold(k))
            await self.after_core_reset(what, kind, task, first, t_reset, v_k, r_k)
        await self.sequence(k, what)

    async def after_apb_reset(self, what, kind, done, s_k, v_k):
        bus = self.bus
        await bus.check_read(REQ, f"{what}, first read after the reset")
        err, val = await bus.read(SNP)
        if kind == "write":
            self.interrupted += 1
            ok = not err and val in (s_k, v_k)
            self.check(ok, f"{what}: HN_TMO_SNP read {val} err {int(err)}, expected "
                       f"{s_k:#x} (write lost) or {v_k:#x} (write taken)")
            if ok and val == v_k:
                self.taken += 1
                bus.mirror.write(SNP, v_k)
        else:
            self.check(not err and val == s_k,
                       f"{what}: HN_TMO_SNP read {val} err {int(err)}, expected {s_k:#x}")

    async def after_core_reset(self, what, kind, task, first, t_reset, v_k, r_k):
        bus = self.bus
        if task is not None:
            for _ in range(ACCESS_WAIT):
                if task.done():
                    break
                await ClockCycles(self.env.dut.apb_pclk, 1)
            if not task.done():
                self.check(False, f"{what}: the access in flight did not complete within "
                                  f"{ACCESS_WAIT} APB cycles of the core reset")
                task.cancel()
                return
            got = bus.log[first:]
            self.check(len(got) == 1, f"{what}: {len(got)} completions of the access in "
                                      f"flight, expected one")
            c = got[0]
            before = c.time_ns <= t_reset
            self.pslverr += int(c.err)
            if kind == "during":
                self.check(c.err and c.rdata == 0, f"{what}: a write started during the core "
                           f"reset completed with PSLVERR {int(c.err)} PRDATA {c.rdata}, "
                           f"expected PSLVERR and 0")
            elif kind == "read":
                # executed before the reset (its own word), or answered PSLVERR (PRDATA 0);
                # never executed on the reset register file
                ok = (c.err and c.rdata == 0) or (not c.err and c.rdata == r_k)
                self.check(ok, f"{what}: the read in flight completed "
                           f"{'before' if before else 'after'} the reset with PRDATA "
                           f"{c.rdata} PSLVERR {int(c.err)}, expected {r_k:#x} or PSLVERR "
                           f"with 0 (a read of the reset register file is an execution "
                           f"after the reset)")
            else:
                self.interrupted += 1
                self.check(c.rdata == 0, f"{what}: the write in flight returned PRDATA "
                                         f"{c.rdata}")
        # a write in flight, or started during the reset, is never executed after it: every
        # register, HN_TMO_SNP included, reads its reset value
        if kind == "none":
            await bus.check_map(f"{what}: every register at its reset value")
        else:
            for addr in (SNP, REQ, CTRL, MEM):
                await bus.check_read(addr, f"{what}: reset value")

    async def sequence(self, k, what):
        bus = self.bus
        a_k, b_k, c_k = 0x3000_0000 + k, 0x6000_0000 + k, 0x0900_0000 + k
        await bus.check_write(SNP, a_k, 0xF, what)
        await bus.check_read(SNP, what)
        await bus.check_write(MEM, b_k, 0xF, what)
        await bus.check_read(MEM, what)
        await bus.check_write(REQ, c_k, 0xF, what)
        await bus.check_read(REQ, what)
        await bus.check_read(SNP, f"{what}, no replay")
        for addr in (HN_ID, INFO0, CTRL, FATAL, MEM):
            await bus.check_read(addr, what)
