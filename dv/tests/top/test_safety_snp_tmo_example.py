"""safety_snp_tmo_example: the requirements' fault example, exactly as they read it.

After the requirements' bring-up (HN_MODE.PROTO=MOESI; HN_PORTCFG5.CLASS=RC; HN_TMO_SNP=4096;
HN_TMO_REQ=65536; HN_FLT_EN=all; HN_CTRL.EN=1) a dead snoop target reads back as
HN_FLT_LOG0 = {class=UNCORR, src=SNP_TMO, port=3, trk=41, addr}, with irq_fault high
(doc/units/safety.rst, Timeouts and Fault collector; SNP_TMO is not in HN_FLT_FATAL's reset
value, so fault_n stays high).

How entry 41 comes to wait: the tracker takes the lowest free entry (doc/units/tracker.rst,
T1), so the test first fills entries 0 to 40 with reads whose memory answers come 3,000
cycles after AR (the reads' ARIDs, which are their tracker entries, must be 0 to 40: the
test fails if they are not). Port 3 holds a line in M and goes silent (its snoops never
reach its client, which never answers); port 0 reads the line: its entry is 41, the home
sends Fwd-GetS (hid 41) to port 3 and, HN_TMO_SNP = 4096 cycles later, the timeout
(irq_fault between 4098 and 4617 cycles after the snoop's handshake: the page's due window
4098 to 4609 for HN_TMO_SNP = 4096, plus 4 cycles to irq_fault, and 4 cycles either way
between the snoop unit's start event and the port's handshake). Port 0 is
answered RSPH_ERR, the silent owner's line is written to memory poisoned, and the filler
reads complete with their data.

soc-cluster runs it exactly so (port 5 RC as programmed). edge-pair has ports 0 and 1
(port 1 RC, programmed as the bring-up's "port 5") and 16 entries: there the silent target
is port 0 (its only MESI-class port), the requester port 1's GetV (Fwd-GetS, row GV2 in
MOESI), and entry 9 (41 mod 16) waits after 9 filler reads from port 1; the log must read
{UNCORR, SNP_TMO, port 0, trk 9, addr}.
"""

import cocotb
import pyuvm

from dv.env.ehn_bringup import EhnBringup
from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import CLS, SRC, FaultPins, FaultRegs, tmo_window
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 4201
LINE = 64
REGION = 0x6_C000_0000
FILL_LATENCY = 3000
TMO_SNP = 4096
SLACK = 4


@pyuvm.test()
class SafetySnpTmoExample(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.proto = D.PROTO_MOESI
        if cfg.n_ccp > 5:
            cfg.rc_extra = 1 << 5           # HN_PORTCFG5.CLASS = RC in the bring-up
        cfg.watchdog_cycles = 40000

    async def bringup(self):
        self.rc_port = await EhnBringup(self.env).requirements()

    async def body(self):
        env = self.env
        cfg = self.cfg
        await self.wait_sweep()
        regs = FaultRegs(env)
        pins = FaultPins(env.dut, lambda: env.engine.cycle)
        pins.start()
        big = cfg.trk_depth >= 64
        target = 3 if big else 0
        trk = 41 if big else 41 % cfg.trk_depth
        requester = 0 if big else 1
        fill_ports = [p for p in range(cfg.n_ccp) if p != target]
        line = REGION
        drop = set()
        tgt = env.ccp[target]
        tgt.monitor.listener = (lambda fwd: lambda m: None if (
            m.link == "snp" and (m.addr & ~(LINE - 1)) in drop) else fwd(m))(tgt.cache.on_msg)
        req_cache = env.ccp[requester].cache
        req_cache.expect_err = lambda a: a == line
        # the owner takes the line in M
        await tgt.cache.write(line, bytes(range(8)))
        # entries 0 .. trk-1: reads answered FILL_LATENCY cycles after AR
        fills = [REGION + (1 + k) * LINE for k in range(trk)]
        for m in env.mem:
            m.set_read_timing(latency=100, reorder=True)
            for f in fills:
                m.slow_reads(f, f + LINE, FILL_LATENCY)
        t0 = env.engine.cycle
        tasks = [cocotb.start_soon(env.ccp[fill_ports[k % len(fill_ports)]].cache.read(f))
                 for k, f in enumerate(fills)]
        ids = await self.fill_ids(fills, t0)
        if not self.check(ids == list(range(trk)), f"the filler reads took entries {ids}, "
                          f"expected 0 to {trk - 1}: entry {trk} cannot be arranged"):
            return
        # the owner goes silent; the requester's read takes entry trk
        drop.add(line)
        env.scoreboard.expect_fault_line(line)
        t1 = env.engine.cycle
        rd = cocotb.start_soon(req_cache.read(line))
        snp = await self.snoop(target, line, t1)
        if not self.check(snp is not None, f"no snoop to port {target} for {line:#x}"):
            return
        self.check(snp.hid == trk and snp.opcode == D.SNP_FWD_GETS,
                   f"snoop to port {target}: opcode {snp.opcode} hid {snp.hid}, expected "
                   f"Fwd-GetS with hid {trk}")
        lo, hi = (w + 4 + d for w, d in zip(tmo_window(TMO_SNP), (-SLACK, SLACK)))
        for _ in range((hi + 100) // 50):
            if pins.first_rise(t1) is not None:
                break
            await self.cycles(50)
        rise = pins.first_rise(t1)
        self.check(rise is not None and snp.cycle + lo <= rise <= snp.cycle + hi,
                   f"irq_fault rose at {rise}, snoop at {snp.cycle}: expected within "
                   f"{lo} to {hi} cycles")
        await self.cycles(4)
        log = await regs.read_log()
        want = (1, CLS["UNCORR"], SRC["SNP_TMO"], target, trk, line)
        got = (log.valid, log.cls, log.src, log.port, log.trk, log.addr)
        self.check(got == want, f"HN_FLT_LOG0-2 {log.text()}, expected {{valid 1, UNCORR, "
                                f"SNP_TMO, port {target}, trk {trk}, addr {line:#x}}}")
        self.check(int(env.dut.irq_fault.value) == 1, "irq_fault low with SNP_TMO logged")
        self.check(int(env.dut.fault_n.value) == 1, "fault_n low for SNP_TMO (not fatal)")
        status = await regs.status()
        self.check(status == 1 << SRC["SNP_TMO"], f"HN_FLT_STATUS {status:#x}, expected "
                                                  f"SNP_TMO only")
        for _ in range(200):
            if rd.done():
                break
            await self.cycles(10)
        errs = [x for x in req_cache.err_answers if x[1] == line]
        self.check(rd.done() and len(errs) == 1, f"port {requester}: {len(errs)} RSPH_ERR "
                   f"for the read of {line:#x} (expected one)")
        for _ in range(100):
            if any(a == line and p for m in env.mem for a, p in m.write_log):
                break
            await self.cycles(10)
        else:
            self.check(False, f"the silent owner's line {line:#x} was not written to memory "
                              f"poisoned")
        for t in tasks:
            await t
        await regs.clear_all()
        drop.discard(line)
        await tgt.cache.evict(line)
        for p in range(cfg.n_ccp):
            for f in fills:
                await env.ccp[p].cache.evict(f)
            if env.ccp[p].cache.rc:
                await env.ccp[p].cache.acquire()

    async def fill_ids(self, fills, since):
        want = set(fills)
        for _ in range(400):
            got = {}
            for m in self.env.mem:
                for cyc, arid, addr in m.ar_cycles:
                    if addr in want and cyc >= since:
                        got[addr] = arid
            if len(got) == len(want):
                return sorted(got.values())
            await self.cycles(5)
        return sorted(got.values())

    async def snoop(self, port, line, since):
        for _ in range(400):
            m = self.env.msg_log.first(port=port, link="snp", since=since, addr=line)
            if m is not None:
                return m
            await self.cycles(5)
        return None
