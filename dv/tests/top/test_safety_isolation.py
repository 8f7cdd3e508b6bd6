"""safety_isolation: port isolation (HN_ISO) under traffic, from doc/units/safety.rst ("Port
isolation") and the tracker's and snoop unit's parts of it as the safety page states them.

The first MESI-class port I is isolated by software while every other port runs background
traffic on lines of its own (loads, stores, replacements against a data shadow) and I has:
a line A held in M (dirty), a line B held in E, and SLOW reads outstanding (their memory
answers come 2,000 cycles after AR, so they are not yet answered when HN_ISO is written).
Checked after the HN_ISO write (and HN_ISO read back):

- every outstanding request of I has exactly one answer within ANSWER cycles: its DATA or
  RSPH_ERR (doc/units/tracker.rst, Isolation: an entry whose lookup is done stops waiting
  for its COMP_ACK and its memory line still comes; a pending response becomes RSPH_ERR;
  an entry not yet looked up is answered RSPH_ERR), and the home is idle at the end (no
  entry left waiting);
- a new request of I (a read of a fresh line) is answered RSPH_ERR at the ingress and
  raises no fault event (no CCP_PARITY or CCP_ILLEGAL in HN_FLT_STATUS);
- no snoop reaches I while it is isolated (none is queued for it when HN_ISO is written);
  another port's read of A and of B is answered (the forward to the isolated owner meets the
  snoop timeout at once: RSPH_ERR) within ANSWER cycles, and A, the line I owned dirty, is
  written to memory poisoned ("the lines it owned are poisoned in memory", here by the
  snoop timeout's completion for a silent owner);
- the other ports' background traffic keeps completing: at least BG_MIN operations per
  port in the BG_WINDOW cycles after the HN_ISO write;
- leaving isolation (the page: the client is reset, software waits for the isolation sweep
  and HN_STATUS.IDLE, then releases the port with HN_ISO_CLR): I's client agent is reset, the
  other ports' background stopped, HN_ISO_SWEEP read until BUSY is 0 and HN_STATUS until IDLE,
  HN_ISO_CLR written with I's bit and HN_ISO read back 0, and I reads and writes back fresh
  lines normally.

The test ends with SNP_TMO set in HN_FLT_STATUS (END_FAULTS: the forwards to the isolated
owner, or the sweep's recalls of its lines, end in a snoop timeout).

Lines I touched before or while isolated are lost to the scoreboard's model
(expect_fault_line: any answer of theirs accepted, RSPH_ERR included). In edge-pair the
other port is the RC port 1 (GetV reads A and B: Fwd-GetS to I).
"""

import random

import cocotb
import pyuvm

from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 4202
LINE = 64
REGION = 0x6_E000_0000
BG_REGION = 0x6_F000_0000
SLOW = 2000
N_SLOW = 3
ANSWER = 3000
BG_WINDOW = 3000
BG_MIN = 5


@pyuvm.test()
class SafetyIsolation(EhnBaseTest):
    SEED = SEED
    END_FAULTS = ("SNP_TMO",)

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000

    async def body(self):
        env = self.env
        cfg = self.cfg
        await self.wait_sweep()
        regs = FaultRegs(env)
        sb = env.scoreboard
        iso = next(p for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        others = [p for p in range(cfg.n_ccp) if p != iso]
        self.lost = set()
        for a in env.ccp:
            a.cache.expect_err = lambda line: line in self.lost
        for m in env.mem:
            m.set_read_timing(latency=100, reorder=True)
        ic = env.ccp[iso].cache
        line_a, line_b = REGION, REGION + LINE
        slow = [REGION + (2 + k) * LINE for k in range(N_SLOW)]
        fresh = REGION + 16 * LINE
        for ln in [line_a, line_b, fresh] + slow:
            self.lost.add(ln)
            sb.expect_fault_line(ln)
        await ic.write(line_a, bytes([0x3C] * 8))
        await ic.read(line_b)
        for m in env.mem:
            for ln in slow:
                m.slow_reads(ln, ln + LINE, SLOW)
        t_pend = env.engine.cycle
        pend = [cocotb.start_soon(ic.read(ln)) for ln in slow]
        self.bg_done = {p: 0 for p in others}
        self.bg_stop = False
        self.shadow = {}
        bg = [cocotb.start_soon(self.background(p)) for p in others]
        await self.cycles(300)
        self.txnids = {}
        for m in env.msg_log.find(port=iso, link="req", since=t_pend):
            self.txnids.setdefault(m.addr & ~(LINE - 1), set()).add(m.txnid)
        n0 = len(env.msg_log.find(port=iso, link="snp"))
        since = dict(self.bg_done)
        t_iso = env.engine.cycle
        await regs.set_iso(1 << iso)
        got = await regs.iso()
        self.check(got == 1 << iso, f"HN_ISO reads {got:#x} after writing {1 << iso:#x}")
        # outstanding requests of the isolated port: RSPH_ERR
        await self.wait_tasks(pend, ANSWER, "the isolated port's outstanding reads")
        for ln in slow:
            # one answer each: DATA (its lookup was done: the COMP_ACK wait just ends) or
            # RSPH_ERR; never both, never none
            n_err = len([x for x in ic.err_answers if x[1] == ln and x[2] >= t_iso])
            n_dat = len([m for m in env.msg_log.find(port=iso, link="hdat", since=t_pend)
                         if m.txnid in self.txnids.get(ln, ())])
            self.check(n_err + n_dat == 1, f"outstanding read of {ln:#x} on isolated port "
                       f"{iso}: {n_err} RSPH_ERR and {n_dat} DATA (expected one answer)")
        # a new request of the isolated port: RSPH_ERR at the ingress
        t = cocotb.start_soon(ic.read(fresh))
        await self.wait_tasks([t], ANSWER, "the isolated port's new read")
        n = len([x for x in ic.err_answers if x[1] == fresh])
        self.check(n == 1, f"new read of {fresh:#x} on isolated port {iso}: {n} RSPH_ERR")
        status = await regs.status()
        self.check(not status & ((1 << SRC["CCP_PARITY"]) | (1 << SRC["CCP_ILLEGAL"])),
                   f"HN_FLT_STATUS {status:#x}: the fenced REQ of the isolated port raised a "
                   f"fault event")
        # another port reads the lines the isolated client held
        rd = others[0]
        rc = env.ccp[rd].cache
        t_rd = env.engine.cycle
        reads = [cocotb.start_soon(rc.read(ln)) for ln in (line_a, line_b)]
        await self.wait_tasks(reads, ANSWER, f"port {rd}'s reads of the isolated port's lines")
        for _ in range(100):
            if any(a == line_a and p for m in env.mem for a, p in m.write_log):
                break
            await self.cycles(10)
        else:
            self.check(False, f"line {line_a:#x}, held dirty by isolated port {iso}, was not "
                              f"written to memory poisoned")
        snoops = env.msg_log.find(port=iso, link="snp")[n0:]
        self.check(not snoops, f"{len(snoops)} snoops reached isolated port {iso}, first at "
                               f"cycle {snoops[0].cycle if snoops else 0}")
        await self.cycles(max(0, t_iso + BG_WINDOW - env.engine.cycle))
        for p in others:
            n = self.bg_done[p] - since[p]
            self.check(n >= BG_MIN, f"port {p} completed {n} background operations in the "
                                    f"{BG_WINDOW} cycles after port {iso} was isolated "
                                    f"(expected at least {BG_MIN})")
        self.logger.info(f"isolation: port {rd} reads answered at "
                         f"{env.engine.cycle - t_rd} cycles or less; background "
                         f"{ {p: self.bg_done[p] - since[p] for p in others} }")
        # leave isolation (the page): the client is reset, software waits until
        # HN_STATUS.IDLE (the other ports' background stopped first), then clears the bit
        env.ccp[iso].reset()
        env.ccp[iso].driver.start_ready()
        self.bg_stop = True
        for t in bg:
            await t
        left, done = await regs.wait_sweep_done()
        self.check(done, f"HN_ISO_SWEEP.BUSY still 1 after {len(left)} reads: the isolation "
                         f"sweep of port {iso} did not end")
        self.check(await regs.wait_idle(), "HN_STATUS.IDLE not 1 in 200 reads after the "
                   "isolated client's reset with the other ports stopped")
        await regs.iso_clr(1 << iso)
        got = await regs.iso()
        self.check(got == 0, f"HN_ISO reads {got:#x} after HN_ISO_CLR of port {iso}")
        for k in range(2):
            ln = REGION + (32 + k) * LINE
            data, _ = await ic.read(ln)
            self.check(data == env.store.line(ln), f"port {iso} after leaving isolation: read "
                                                   f"of {ln:#x} returned other data")
            await ic.write(ln, bytes([0x77] * 8))
            await ic.evict(ln)
        for p in others:
            c = env.ccp[p].cache
            for ln in (line_a, line_b):
                if c.rc:
                    await c.acquire()
                else:
                    await c.evict(ln)

    async def wait_tasks(self, tasks, cycles, what):
        for _ in range(cycles // 10):
            if all(t.done() for t in tasks):
                return True
            await self.cycles(10)
        self.check(False, f"{what}: not answered within {cycles} cycles")
        return False

    async def background(self, port):
        c = self.env.ccp[port].cache
        rng = random.Random(self.cfg.seed + port)
        lines = [BG_REGION + (port * 8 + k) * LINE for k in range(4)]
        while not self.bg_stop:
            ln = rng.choice(lines)
            if rng.random() < 0.5:
                data, _ = await c.read(ln)
                exp = bytes(self.shadow.get(ln, self.env.store.line(ln)))
                self.check(data == exp, f"background load of {ln:#x} on port {port}")
            else:
                val = bytes(rng.getrandbits(8) for _ in range(8))
                off = rng.randrange(0, LINE, 8)
                await c.write(ln + off, val)
                cur = bytearray(self.shadow.get(ln, self.env.store.line(ln)))
                cur[off:off + 8] = val
                self.shadow[ln] = bytes(cur)
                if c.rc:
                    await c.release()
                    await c.acquire()
                else:
                    await c.evict(ln)
            self.bg_done[port] += 1
