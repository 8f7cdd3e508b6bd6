"""mem_read_error: SLVERR and DECERR on memory reads become poison and a fault status.

The memory agents answer reads of one line with SLVERR and of another with DECERR. Checks:
the DATA beats arrive with poison set (doc/coherent_port.rst, DAT poison); HN_FLT_STATUS
bit MEM_RESP (7) is set (HN_FLT_EN all), irq_fault_o is high and fault_n_o stays high
(MEM_RESP is not in HN_FLT_FATAL's reset value 0x208); writing 1 clears the bit and
irq_fault_o falls. A read of a third line is good data again.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 1808


@pyuvm.test()
class MemReadError(EhnBaseTest):
    SEED = SEED

    async def body(self):
        env = self.env
        cache = env.ccp[0].cache
        bad = {0x1_0006_0000: D.AXI_RESP_SLVERR, 0x1_0006_0040: D.AXI_RESP_DECERR}
        for m in env.mem:
            for line, resp in bad.items():
                m.inject_error(line, line + 64, resp)
        bit = 1 << D.FLT_MEM_RESP
        for line, resp in bad.items():
            _, poison = await cache.read(line)
            self.check(poison, f"read of {line:#x} with RRESP {resp}: DATA not poisoned")
            await self.cycles(20)
            status = await env.apb.read(D.HN_FLT_STATUS)
            self.check(status is not None and status & bit,
                       f"HN_FLT_STATUS {status} lacks MEM_RESP after RRESP {resp}")
            self.check(int(env.dut.irq_fault.value) == 1, "irq_fault_o low with a fault set")
            self.check(int(env.dut.fault_n.value) == 1, "fault_n_o low for MEM_RESP")
            await env.apb.write(D.HN_FLT_STATUS, bit)
            await self.cycles(20)
            await env.apb.expect(D.HN_FLT_STATUS, 0, "HN_FLT_STATUS after clear")
            self.check(int(env.dut.irq_fault.value) == 0, "irq_fault_o high after clear")
            await cache.evict(line)
        good = 0x1_0006_0080
        data, poison = await cache.read(good)
        self.check(not poison and data == line_pattern(self.cfg.seed, good),
                   "read after the errors not good data")
