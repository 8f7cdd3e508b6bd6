"""fwd_gets_latency_idle: cycles from a read's REQ valid-and-ready at a coherent port to
Fwd-GetS valid on the owner's SNP link, on an idle home (requirements: a read to a line
owned by another client issues Fwd-GetS within 8 cycles; doc/architecture.rst, pipeline of a
request: Fwd-GetS valid at cycle 4+L, L the snoop-filter latency, at most 4).

After the snoop filter's clearing sweep (EhnBaseTest.wait_sweep), for each requester: the
first MESI-class port takes a fresh line in M (GetM done, COMP_ACK sent), the home is left
idle for 50 cycles, then the requester reads the line: GetS from a MESI-class port (row GS6),
GetV from an RC port (row GV3). Requesters: the second and the last MESI-class port and the
first RC port, where the configuration has them. A probe samples the requester's REQ valid
and ready and the owner's SNP valid at each rising edge; the metric is the largest sample.
MESI mode.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2411
TARGET = 8
LIMIT = 500


@pyuvm.test()
class FwdGetsLatencyIdle(EhnBaseTest):
    SEED = SEED

    async def probe(self, req_port, owner, out):
        dut = self.env.dut
        g = dut.g_ccp[req_port]
        snp = dut.g_ccp[owner]
        cyc = 0
        t_req = None
        while cyc < LIMIT:
            await RisingEdge(dut.clk)
            cyc += 1
            if t_req is None:
                if int(g.req_valid.value) and int(g.req_ready.value):
                    t_req = cyc
            elif int(snp.snp_valid.value):
                out.append((cyc - t_req, int(snp.snp_opcode.value)))
                return

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        mesi = [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]
        rc = [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)]
        owner = mesi[0]
        requesters = sorted(set(mesi[1:2] + mesi[-1:] + rc[:1]) - {owner})
        self.check(bool(requesters), "no second coherent port to read the owned line")
        samples = []
        for k, port in enumerate(requesters):
            line = 0x1_0006_0000 + k * 0x40
            await self.env.ccp[owner].cache.write(line, bytes(range(8)))
            self.check(self.env.ccp[owner].cache.line_state(line) == "M",
                       f"owner port {owner} not in M after its store")
            await self.cycles(50)
            out = []
            task = cocotb.start_soon(self.probe(port, owner, out))
            await self.env.ccp[port].cache.read(line)
            await self.cycles(5)
            task.cancel()
            if not self.check(len(out) == 1, f"port {port}: no snoop at owner port {owner} "
                                             f"after the read"):
                continue
            cycles, opc = out[0]
            self.check(opc == D.SNP_FWD_GETS, f"port {port}: first snoop at the owner has "
                                              f"opcode {opc}, expected Fwd-GetS")
            samples.append(cycles)
            self.logger.info(f"requester port {port}, owner port {owner}: REQ to Fwd-GetS "
                             f"valid {cycles} cycles")
            await self.cycles(50)
        if samples:
            ok = self.metric("fwd_gets_latency_idle", max(samples), "cycles", "<=", TARGET)
            self.check(ok, f"fwd_gets_latency_idle {max(samples)} cycles misses <= {TARGET}")
        else:
            self.check(False, "fwd_gets_latency_idle: no sample")
