"""iop_ar_latency_idle: cycles from the AXI AR handshake of a 64-byte read on an I/O port of an
idle home to ARVALID on a memory port (requirements: "A request reaches the memory AR channel
within 6 cycles of arrival at an idle home"; an I/O port's read arrives at the home with its
AR handshake; doc/units/iobridge.rst, Latency, and doc/architecture.rst, pipeline of a
request, give the stages it passes).

The test first waits until the snoop filter's clearing sweep after reset has ended; then, one
at a time with the home idle in between (memory ready, no other traffic), a 64-byte INCR read
of a line no client holds from the first and the last I/O port. A probe samples ARVALID and
ARREADY of the I/O port and every memory port's ARVALID at each rising edge
(ehn_latency_probe.py); a sample is the cycles from the first edge with the I/O AR handshake
to the first edge with a memory ARVALID, and the metric is the largest sample. The read data
must be the line's initial memory pattern, with OKAY; the bridge monitor feeds the scoreboard
(IobTest).
"""

import cocotb
import pyuvm

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_iob import LINE, IobTest
from dv.tests.top.ehn_latency_probe import edge_latency

SEED = 1608
TARGET = 6
REGION = 0x1_0006_0000


@pyuvm.test()
class IopArLatencyIdle(IobTest):
    SEED = SEED

    def probe(self, iop, out):
        dut = self.env.dut
        g = dut.g_iop[iop]
        arvalid = [dut.g_mem[m].mem_arvalid for m in range(self.cfg.n_mem)]
        return edge_latency(dut.clk,
                            lambda: int(g.iop_arvalid.value) and int(g.iop_arready.value),
                            lambda: any(int(a.value) for a in arvalid), out)

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        ports = sorted({0, self.cfg.n_iop - 1})
        samples = []
        for k, iop in enumerate(ports):
            line = REGION + k * LINE
            out = []
            task = cocotb.start_soon(self.probe(iop, out))
            res = await self.env.iop[iop].read(line, LINE)
            task.cancel()
            exp = line_pattern(self.cfg.seed, line)
            self.check(bytes(res.data) == exp and int(res.resp) == 0,
                       f"I/O port {iop}: read of line {line:#x}: {bytes(res.data).hex()} resp "
                       f"{int(res.resp)}, expected {exp.hex()} OKAY")
            if self.check(len(out) == 1, f"I/O port {iop}: no memory ARVALID seen for the "
                                         f"read"):
                samples.append(out[0])
                self.logger.info(f"I/O port {iop}: AR handshake to memory ARVALID {out[0]} "
                                 f"cycles")
            await self.cycles(50)
        if samples:
            ok = self.metric("iop_ar_latency_idle", max(samples), "cycles", "<=", TARGET)
            self.check(ok, f"iop_ar_latency_idle {max(samples)} cycles misses <= {TARGET}")
