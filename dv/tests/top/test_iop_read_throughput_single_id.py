"""iop_read_throughput_single_id: I/O read bursts of 16 beats, all of one AXI ID, from every
I/O port at once (doc/units/iobridge.rst, Sizes: a port's bandwidth aim is 0.9 of its beat
rate; same-ID bursts answered in order; the pieces of one burst sent back to back).

Per I/O port, BURSTS INCR bursts of 16 beats at the full data width (16 x IOP_DATA_W / 8
bytes: two lines at 64 bits, four at 128), consecutive and distinct from every other port's,
all with ARID 0, issued from TASKS tasks at once, so up to TASKS bursts of the one ID are
outstanding per port (within the bridge's 32 read bursts and 32 read slots). Memory: the
agents' fixed 100-cycle latency, no backpressure; no line is written, so every beat is
compared with the initial memory pattern (and the scoreboard checks every GetV's data).

Rate: the cycles of every R handshake of every I/O port (RVALID and RREADY at the wrapper's
ports), sorted; the window runs from the first tenth of the beats to the last tenth; beats
in the window per cycle times IOP_DATA_W / 512, as ``METRIC iop_read_throughput_single_id``
in lines per cycle over all I/O ports. The idle cycles between the beats of one burst are
printed per port (not judged: a later piece's line may still be on its way from memory).
Aim (the iobridge page's, as iob_throughput computes it): 0.9 of the lower of the I/O
ports' beat rate (N_IOP x IOP_DATA_W / 512 lines per cycle) and the memory ports' (N_MEM x
0.5): 0.1125 in edge-pair, 0.9 in soc-cluster. Unlike iob_throughput the test fails on the
aim in both configurations: with one ID the bursts' line pieces must follow each other on R
without idle cycles. A limit found by reasoning and kept, not eased: a GetV holds its
tracker entry about 113 cycles (doc/units/iobridge.rst, Known weaknesses), so edge-pair's 14
request entries carry at most about 0.124 lines per cycle, and the I/O class's default
limit (HN_IOCFG.LIMIT 0: SHR - RSV_PUT = 11 entries) about 0.097, below the aim; the test
leaves HN_IOCFG at its reset value.

Cycle count: 2 x SF_SETS + 200 (sweep) plus the bursts: edge-pair 96 bursts (192 lines,
about 1,900 cycles at the aim); soc-cluster 4 x 48 bursts (768 lines, about 1,000 cycles at
the aim): about 2,500 and 5,500 cycles in all.
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine, RisingEdge

from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_iob import IobTest
from dv.tests.top.ehn_throughput import steady_rate

SEED = 5211
REGION = 0x7_6000_0000
BEATS = 16
BURSTS = {"edge-pair": 96, "soc-cluster": 48}
TASKS = 12
ARID = 0
AIM = 0.9
LINE = 64


class RBeats:
    """Cycle of every R handshake on the I/O ports, and per port the idle cycles between
    beats of one burst (from a burst's first beat to its RLAST)."""

    def __init__(self, test):
        self.t = test
        self.cycles = []
        self.gaps = [0] * test.cfg.n_iop
        self.on = True

    async def run(self):
        dut = self.t.env.dut
        g = [dut.g_iop[i] for i in range(self.t.cfg.n_iop)]
        last = [None] * len(g)          # cycle of the port's last beat inside a burst
        edge = RisingEdge(dut.clk)
        while self.on:
            await edge
            cyc = self.t.env.engine.cycle
            for i, p in enumerate(g):
                if int(p.iop_rvalid.value) and int(p.iop_rready.value):
                    self.cycles.append(cyc)
                    if last[i] is not None:
                        self.gaps[i] += cyc - last[i] - 1
                    last[i] = None if int(p.iop_rlast.value) else cyc


@pyuvm.test()
class IopReadThroughputSingleId(IobTest):
    SEED = SEED

    async def body(self):
        await self.wait_sweep()
        cfg = self.cfg
        db = self.data_bytes
        per = BURSTS.get(cfg.name, 48)
        size = BEATS * db
        port_rate = cfg.n_iop * db / LINE
        mem_rate = cfg.n_mem * 0.5
        aim = round(AIM * min(port_rate, mem_rate), 4)
        self.next = {i: 0 for i in range(cfg.n_iop)}
        probe = RBeats(self)
        cocotb.start_soon(probe.run())
        tasks = [cocotb.start_soon(self.run(i, per, size)) for i in range(cfg.n_iop)
                 for _ in range(TASKS)]
        await Combine(*tasks)
        probe.on = False
        beats = len(probe.cycles)
        want = cfg.n_iop * per * BEATS
        self.check(beats == want, f"{beats} R beats seen, expected {want}")
        rate, lo, hi = steady_rate(probe.cycles)
        if rate is None:
            self.check(False, "no steady-state window of R beats")
            return
        lines = round(rate * db / LINE, 4)
        self.logger.info(f"{beats} R beats, window cycles {lo}..{hi}: {rate:.4f} beats/cycle "
                         f"over {cfg.n_iop} I/O ports; idle cycles inside bursts per port "
                         f"{probe.gaps} over {per} bursts each")
        ok = self.metric("iop_read_throughput_single_id", lines, "lines/cycle", ">=", aim)
        self.check(ok, f"iop_read_throughput_single_id {lines:.4f} below the aim {aim}")

    async def run(self, iop, per, size):
        master = self.env.iop[iop]
        base = REGION + iop * (1 << 24)
        while self.next[iop] < per:
            k = self.next[iop]
            self.next[iop] = k + 1
            addr = base + k * size
            res = await master.read(addr, size, arid=ARID)
            exp = b"".join(line_pattern(self.cfg.seed, addr + j)
                           for j in range(0, size, LINE))
            self.check(res.resp == 0 and bytes(res.data) == exp,
                       f"I/O port {iop} burst at {addr:#x} (ARID {ARID}, {BEATS} beats): RRESP "
                       f"{res.resp}, data {'matches' if bytes(res.data) == exp else 'differs'}")
