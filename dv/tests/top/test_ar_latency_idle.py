"""ar_latency_idle: cycles from a request's REQ valid-and-ready at a coherent port of an
idle home to ARVALID on the memory port (requirements: within 6 cycles of arrival at an
idle home; doc/architecture.rst, pipeline of a request: ARVALID at cycle 5).

The test first waits until the snoop filter's
clearing sweep after reset has ended; then, one at a time with the home idle in between,
GetS misses from the first and the last MESI-class port. A probe samples REQ valid & ready
and every ARVALID at each rising edge; the metric is the largest of the samples.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 1606
TARGET = 6


@pyuvm.test()
class ArLatencyIdle(EhnBaseTest):
    SEED = SEED

    async def probe(self, port, out):
        dut = self.env.dut
        g = dut.g_ccp[port]
        arvalid = [dut.g_mem[m].mem_arvalid for m in range(self.cfg.n_mem)]
        cyc = 0
        t_req = None
        while True:
            await RisingEdge(dut.clk)
            cyc += 1
            if t_req is None:
                if int(g.req_valid.value) and int(g.req_ready.value):
                    t_req = cyc
            elif any(int(a.value) for a in arvalid):
                out.append(cyc - t_req)
                return

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        ports = sorted({mesi[0], mesi[-1]})
        samples = []
        for k, port in enumerate(ports):
            line = 0x1_0004_0000 + k * 0x40
            out = []
            task = cocotb.start_soon(self.probe(port, out))
            await self.env.ccp[port].cache.read(line)
            task.cancel()
            if self.check(len(out) == 1, f"port {port}: no ARVALID seen for the read"):
                samples.append(out[0])
                self.logger.info(f"port {port}: REQ to ARVALID {out[0]} cycles")
            await self.cycles(50)
        if samples:
            ok = self.metric("ar_latency_idle", max(samples), "cycles", "<=", TARGET)
            self.check(ok, f"ar_latency_idle {max(samples)} cycles misses <= {TARGET}")
