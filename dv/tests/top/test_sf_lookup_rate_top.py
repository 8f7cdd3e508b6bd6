"""sf_lookup_rate_top: snoop-filter lookups accepted per cycle at the top level under random
non-conflicting traffic (requirements: the snoop filter accepts one lookup per cycle under
random non-conflicting traffic).

Each round picks fresh lines in random snoop-filter sets (set index: the low log2(SF_SETS)
bits of the line address, doc/units/snoop_filter.rst), never more than SF_WAYS lines of a
round in one set, so no lookup needs an eviction and no two requests share a line. Fill
(not measured): every MESI-class port reads its lines (GetS misses, granted E). Window
(measured): every MESI-class port gives all its lines up at once with PutE (rule PE1), so
each port's REQ link offers a request in every cycle, and every RC port reads as many fresh
lines of its own with GetV (rule GV1), at most RC_OUTSTANDING at a time. A probe counts the
cycles in which the filter accepts a lookup (its lk_valid_i and lk_ready_o, read through the
hierarchy) from the round's first accepted lookup to its last; the metric is the sum of the
rounds' lookups over the sum of their windows. No backpressure; MESI mode. The scoreboard
checks every grant and answer as in every test.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import Combine, RisingEdge

from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2711
TARGET = 1.0
LINE = 64
REGION = 0x3_0000_0000
ROUNDS = {"edge-pair": 4, "soc-cluster": 2}
LINES_PER_PORT = {"edge-pair": 128, "soc-cluster": 48}
RC_OUTSTANDING = 4


class LookupProbe:
    """Counts accepted lookups at the snoop filter's input while armed."""

    def __init__(self, dut):
        self.valid = dut.u_dut.u_sf.lk_valid_i
        self.ready = dut.u_dut.u_sf.lk_ready_o
        self.clk = dut.clk
        self.cycle = 0
        self.armed = False
        self.first = None
        self.last = None
        self.count = 0

    def arm(self):
        self.first = self.last = None
        self.count = 0
        self.armed = True

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            if self.armed and int(self.valid.value) and int(self.ready.value):
                self.count += 1
                if self.first is None:
                    self.first = self.cycle
                self.last = self.cycle


@pyuvm.test()
class SfLookupRateTop(EhnBaseTest):
    SEED = SEED

    def pick_lines(self, rng, n_ports, per_port, used):
        """Fresh distinct lines, at most SF_WAYS of this round per set."""
        cfg = self.cfg
        in_set = {}
        out = []
        for _ in range(n_ports):
            mine = []
            while len(mine) < per_port:
                s = rng.randrange(cfg.sf_sets)
                if in_set.get(s, 0) >= cfg.sf_ways:
                    continue
                tag = rng.randrange(1, 1 << 12)
                line = REGION + (tag * cfg.sf_sets + s) * LINE
                if line in used:
                    continue
                used.add(line)
                in_set[s] = in_set.get(s, 0) + 1
                mine.append(line)
            out.append(mine)
        return out

    async def rc_reads(self, port, lines):
        cache = self.env.ccp[port].cache
        for k in range(0, len(lines), RC_OUTSTANDING):
            batch = [cocotb.start_soon(cache.read(line)) for line in
                     lines[k:k + RC_OUTSTANDING]]
            await Combine(*batch)

    async def body(self):
        cfg = self.cfg
        rng = random.Random(cfg.seed)
        await self.wait_sweep()
        mesi = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        rc = [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]
        per_port = LINES_PER_PORT.get(cfg.name, 48)
        # a round's MESI lines must fit the filter without evictions (RC lines take no way)
        per_port = min(per_port, cfg.sf_sets * cfg.sf_ways // (2 * len(mesi)))
        probe = LookupProbe(self.env.dut)
        cocotb.start_soon(probe.run())
        used = set()
        total_lookups = total_cycles = 0
        for rnd in range(ROUNDS.get(cfg.name, 2)):
            groups = self.pick_lines(rng, len(mesi) + len(rc), per_port, used)
            mesi_lines = dict(zip(mesi, groups))
            rc_lines = dict(zip(rc, groups[len(mesi):]))
            fills = [cocotb.start_soon(self.env.ccp[p].cache.read(line))
                     for p, lines in mesi_lines.items() for line in lines]
            await Combine(*fills)
            for p, lines in mesi_lines.items():
                for line in lines:
                    st = self.env.ccp[p].cache.line_state(line)
                    self.check(st == "E", f"port {p} line {line:#x} in {st} after its GetS "
                                          f"miss (expected E, rule GS1)")
            await self.cycles(20)
            probe.arm()
            rc_work = [cocotb.start_soon(self.rc_reads(p, lines)) for p, lines in
                       rc_lines.items()]
            puts = [cocotb.start_soon(self.env.ccp[p].cache.evict(line))
                    for p, lines in mesi_lines.items() for line in lines]
            await Combine(*puts)
            probe.armed = False
            if rc_work:
                await Combine(*rc_work)
            expect = sum(len(v) for v in mesi_lines.values())
            if not self.check(probe.first is not None, f"round {rnd}: no lookup seen"):
                continue
            window = probe.last - probe.first + 1
            self.check(probe.count >= expect, f"round {rnd}: {probe.count} lookups accepted "
                                              f"for {expect} PutE requests")
            self.logger.info(f"round {rnd}: {probe.count} lookups in {window} cycles "
                             f"({expect} PutE requests and the RC ports' GetV)")
            total_lookups += probe.count
            total_cycles += window
            if rc_lines:
                for p, lines in rc_lines.items():
                    for line in lines:
                        await self.env.ccp[p].cache.evict(line)
        if total_cycles:
            rate = round(total_lookups / total_cycles, 3)
            ok = self.metric("sf_lookup_rate_top", rate, "lookups/cycle", ">=", TARGET)
            self.check(ok, f"sf_lookup_rate_top {rate} misses >={TARGET}")
