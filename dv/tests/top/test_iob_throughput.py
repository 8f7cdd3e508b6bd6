"""iob_throughput: full-line I/O writes, then full-line I/O reads, from every I/O port at once
(doc/units/iobridge.rst, Latency and Stalls: one W beat and one R beat per cycle per port;
read slots sized for the memory latency; a PutV completes when its line is in the
write-back buffer).

Per I/O port, LINES lines of its own (consecutive, distinct from every other port's), each
written with one full-line INCR burst at the full data width, issued from TASKS tasks
(task t uses ID t mod 16, each task a run of lines), so up to TASKS bursts are outstanding
per port (the bridge has 32 read slots per port); then the
same lines read back the same way. Memory: the agents' fixed 100-cycle latency, no
backpressure.

Rate: the cycles at which each burst's response completed (B for writes, the last R beat
for reads), over all I/O ports, sorted; the window runs from the first tenth to the last
tenth; lines in the window per cycle, as ``METRIC iop_write_throughput`` and
``METRIC iop_read_throughput``. Every read line is compared with the line written.

Target: the requirements state none. The project's aim is 0.9 of the lower of the I/O
ports' beat rate (N_IOP lines per 512 / IOP_DATA_W cycles) and the memory ports' (N_MEM x
one 256-bit beat per cycle, half a line per cycle each). As for the other bandwidth tests,
the test fails on it in soc-cluster only; edge-pair prints its figure against its own aim.
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.tests.top.ehn_iob import IobTest
from dv.tests.top.ehn_throughput import steady_rate

SEED = 5201
REGION = 0x7_5000_0000
LINES = {"edge-pair": 96, "soc-cluster": 64}
TASKS = 32
IDS = 16
AIM = 0.9
TARGET_CONFIG = "soc-cluster"


@pyuvm.test()
class IobThroughput(IobTest):
    SEED = SEED

    async def body(self):
        await self.wait_sweep()
        n = LINES.get(self.cfg.name, 64)
        db = self.data_bytes
        port_rate = self.cfg.n_iop * db / 64
        mem_rate = self.cfg.n_mem * 0.5
        aim = round(AIM * min(port_rate, mem_rate), 4)
        self.data = {}
        for kind in ("write", "read"):
            self.done = []
            tasks = []
            for i in range(self.cfg.n_iop):
                base = REGION + i * n * 64
                for t in range(TASKS):
                    lines = [base + k * 64 for k in range(t, n, TASKS)]
                    tasks.append(cocotb.start_soon(self.run(kind, i, t % IDS, lines)))
            await Combine(*tasks)
            rate, lo, hi = steady_rate(self.done)
            if rate is None:
                self.check(False, f"{kind}: no steady-state window")
                continue
            ok = self.metric(f"iop_{kind}_throughput", round(rate, 4), "lines/cycle", ">=",
                             aim)
            self.logger.info(f"{kind}: {len(self.done)} lines, window {lo}..{hi}")
            if self.cfg.name == TARGET_CONFIG:
                self.check(ok, f"iop_{kind}_throughput {rate:.4f} below the aim {aim}")

    async def run(self, kind, iop, tid, lines):
        master = self.env.iop[iop]
        for line in lines:
            if kind == "write":
                data = bytes(((line >> 6) * 7 + j) & 0xFF for j in range(64))
                self.data[line] = data
                res = await master.write(line, data, awid=tid)
                self.check(res.resp == 0, f"I/O port {iop} write {line:#x}: BRESP {res.resp}")
            else:
                res = await master.read(line, 64, arid=tid)
                self.check(res.resp == 0 and bytes(res.data) == self.data[line],
                           f"I/O port {iop} read {line:#x}: RRESP {res.resp}, data "
                           f"{bytes(res.data).hex()}, expected {self.data[line].hex()}")
            self.done.append(self.env.engine.cycle)
