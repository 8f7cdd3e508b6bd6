"""reg_apb_reset: the APB reset alone, during and between accesses.

apb_presetn is asserted and released while the core reset stays released. The registers
are held in the core clock domain (doc/units/register_block.rst), so they keep their values;
the crossing must come out consistent: afterwards every access completes exactly once, with
the data the register model predicts, no replayed access and no stale read word (the
requirement that the APB reset alone leaves the crossing consistent).

Each round k (first the resets between accesses, then those during a write, then during
a read): HN_TMO_SNP = S_k and HN_TMO_REQ = R_k are written and read back; then one access
is started at a falling edge of apb_pclk (none, a write HN_TMO_SNP = V_k, or a read of
HN_ID) and apb_presetn is asserted d_k ns later (d_k from 0 to 93 ns in 3 ns steps, 6 ns
in soc-cluster: about 9.5 APB cycles, over every phase of the access and the crossing;
PSEL and PENABLE are dropped with it, as the APB master is reset too), held 4 APB cycles
and released; 5 APB cycles later:

- read HN_TMO_REQ: R_k (a stale read word would return HN_ID or the write's answer);
- read HN_TMO_SNP: S_k, or V_k when the interrupted write had been taken (both allowed);
- write HN_TMO_SNP = A_k, read A_k; write HN_TMO_MEM = B_k, read B_k; read HN_TMO_SNP: A_k
  (a replay of the interrupted write would bring back V_k); read HN_TMO_REQ and HN_ID.

Each access must complete once (a recorder watches every completed transfer); the cycle
watchdog and the APB host's PREADY time-out catch a hang. The count of interrupted writes
found taken is logged.
"""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from dv.env.ehn_regbus import RegBus
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2740
# Delays from the start of the access to the reset, by configuration: 3 ns steps in
# edge-pair, 6 ns in soc-cluster (about 30 times slower per cycle).
DELAY_STEP_NS = {"edge-pair": 3, "soc-cluster": 6}
DELAY_END_NS = 96
HOLD_APB_CYCLES = 4
AFTER_APB_CYCLES = 5

SNP = MAP.addr("HN_TMO_SNP")
REQ = MAP.addr("HN_TMO_REQ")
MEM = MAP.addr("HN_TMO_MEM")
HN_ID = MAP.addr("HN_ID")


@pyuvm.test()
class RegApbReset(EhnBaseTest):
    SEED = SEED

    async def bringup(self):
        pass

    async def body(self):
        self.bus = RegBus(self.env)
        self.taken = 0
        self.interrupted = 0
        k = 0
        step = DELAY_STEP_NS.get(self.cfg.name, max(DELAY_STEP_NS.values()))
        for kind in ("none", "write", "read"):
            for d in range(0, DELAY_END_NS, step):
                await self.round(k, kind, d)
                k += 1
        await self.bus.check_map("after every APB reset")
        self.logger.info(f"reg_apb_reset: {k} rounds, {self.interrupted} interrupted writes, "
                         f"{self.taken} of them taken; {self.bus.checks} accesses checked")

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

    async def round(self, k, kind, delay_ns):
        bus = self.bus
        m = bus.mirror
        s_k, v_k, a_k = 0x5000_0000 + k, 0xA000_0000 + k, 0x3000_0000 + k
        r_k, b_k = 0x0C00_0000 + k, 0x6000_0000 + k
        await bus.check_write(SNP, s_k)
        await bus.check_write(REQ, r_k)
        await bus.check_read(SNP)
        await bus.check_read(REQ)
        await FallingEdge(self.env.dut.apb_pclk)
        task = None
        if kind == "write":
            task = cocotb.start_soon(bus.write(SNP, v_k))
        elif kind == "read":
            task = cocotb.start_soon(bus.read(HN_ID))
        if delay_ns:
            await Timer(delay_ns, "ns")
        first = len(bus.log)
        if task is not None and not task.done():
            task.cancel()
        await self.apb_reset()
        what = f"round {k}: APB reset {delay_ns} ns into {'a ' + kind if task else 'no'} access"
        extra = bus.log[first:]
        self.check(not extra, f"{what}: {len(extra)} completions during or after the APB "
                   f"reset with no access in flight: {extra}")
        await bus.check_read(REQ, f"{what}, first read after the reset")
        err, val = await bus.read(SNP)
        if kind == "write":
            self.interrupted += 1
            ok = not err and val in (s_k, v_k)
            self.check(ok, f"{what}: HN_TMO_SNP read {val} err {int(err)}, expected "
                       f"{s_k:#x} (write lost) or {v_k:#x} (write taken)")
            if ok and val == v_k:
                self.taken += 1
                m.write(SNP, v_k)
        else:
            self.check(not err and val == s_k,
                       f"{what}: HN_TMO_SNP read {val} err {int(err)}, expected {s_k:#x}")
        await bus.check_write(SNP, a_k, 0xF, what)
        await bus.check_read(SNP, what)
        await bus.check_write(MEM, b_k, 0xF, what)
        await bus.check_read(MEM, what)
        await bus.check_read(SNP, f"{what}, no replay")
        await bus.check_read(REQ, what)
        await bus.check_read(HN_ID, what)
