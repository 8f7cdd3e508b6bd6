"""A late forwarded line of a port whose snoop timed out, and the transaction that reuses the
snoop's tracker entry (doc/units/snoop.rst, Faults: a forward answered "from a port other
than the forwarded one" is an illegal answer that changes no state; doc/units/safety.rst,
Timeouts: after the snoop timeout's report the answer is the late answer, dropped and
reported CCP_ILLEGAL; doc/units/tracker.rst, T1: a request takes the lowest free entry).

FwdStrayTest (MESI, HN_TMO_SNP = TMO_SNP) arranges, for the test files that subclass it:

1. the silent port A takes line L1 in M and stores to it; the owner O of line L2 (port B,
   or A itself in the same-port variant) takes L2 in M and stores to it;
2. A holds its SNP link not ready;
3. reader 1 reads L1: the Fwd-GetS of L1 (hid e) waits on A's SNP link, the snoop timeout
   fires and reader 1 is answered with an error (RSPH_ERR, or SLVERR on an I/O port);
4. once HN_STATUS.TRK_IDLE reads 1 (at most FREE_READS reads), reader 2 reads L2 and takes
   the freed entry e: its Fwd-GetS goes to O (B holds its SNP
   link for HOLD_B cycles; in the same-port variant it queues behind L1's at A);
5. A takes its SNP link again and answers the Fwd-GetS of L1 with SNP_DIRTY and L1's line,
   naming entry e, while entry e waits for L2's forward answer.

Readers: with at least four MESI-class ports, ports 2 and 3 (GetS); else the first I/O
port (a read of the line). Whether the entry was reused is checked from the snoops' hid (a
test that could not arrange it fails with that text).

Expected: reader 2 gets O's line of L2 (A's stray line is not taken as its data), and the
stray is reported CCP_ILLEGAL (HN_FLT_STATUS), besides SNP_TMO for the timeout.
"""

import cocotb

from dv.env.ehn_bringup import EhnBringup
from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_dtx_order import mesi_ports, wait_for

LINE = 64
TMO_SNP = 200
HOLD_B = 150
ANSWER = 2000
QUEUE_WAIT = 100    # cycles after reader 2's request for its snoop to be queued at A
AXI_OKAY = 0
FREE_READS = 40    # HN_STATUS reads for the tracker to hold nothing before reader 2


class FwdStrayTest(EhnBaseTest):
    SAME_PORT = False      # L2 is owned by A too (the reused entry forwards to A again)
    ISO_AUTO = False       # HN_CTRL.ISO_AUTO with SNP_TMO in HN_FLT_FATAL
    REGION = 0
    END_FAULTS = ("SNP_TMO", "CCP_ILLEGAL")

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000
        # HN_PORTCFGn.CLASS is writable (CCP_RC_MASK is its reset value): with one
        # MESI-class port the second owner is port 1 programmed MESI
        if not self.SAME_PORT and len(mesi_ports(cfg)) < 2 and cfg.n_ccp >= 2:
            cfg.mesi_extra = 1 << 1
        # I/O readers: their line requests go to the scoreboard's model too
        cfg.io_model = len(mesi_ports(cfg)) < 4

    async def bringup(self):
        await EhnBringup(self.env).coherent(self.cfg.proto)

    async def body(self):
        env = self.env
        cfg = self.cfg
        await self.wait_sweep()
        self.regs = regs = FaultRegs(env)
        await self.cycles(await regs.set_tmo(snp=TMO_SNP))
        if self.ISO_AUTO:
            await regs.set_fatal(regs.fatal | (1 << SRC["SNP_TMO"]))
            ctrl = MAP.field("HN_CTRL", "ISO_AUTO").put(MAP.field("HN_CTRL", "EN").put(0, 1),
                                                        1)
            await regs.write("HN_CTRL", ctrl)
        mesi = mesi_ports(cfg)
        need = 1 if self.SAME_PORT else 2
        if not self.check(len(mesi) >= need, f"{len(mesi)} MESI-class ports, the case needs "
                                             f"{need}"):
            return
        a = env.ccp[mesi[0]]
        o = a if self.SAME_PORT else env.ccp[mesi[1]]
        self.io = len(mesi) < 4
        readers = ([None, None] if self.io else
                   [env.ccp[mesi[2]].cache, env.ccp[mesi[3]].cache])
        l1, l2 = self.REGION, self.REGION + 0x40
        v1 = bytes([0x11] * 8) + bytes(range(0xA0, 0xB8))
        v2 = bytes([0x22] * 8) + bytes(range(0xC0, 0xD8))
        await a.cache.write(l1, v1)
        await o.cache.write(l2, v2)
        exp2 = bytearray(env.store.line(l2))
        exp2[:len(v2)] = v2
        exp2 = bytes(exp2)
        exp1 = bytearray(env.store.line(l1))
        exp1[:len(v1)] = v1
        exp1 = bytes(exp1)
        env.scoreboard.expect_fault_line(l1)
        a.cache.lost_lines.add(l1)
        for r in readers:
            if r is not None:
                r.expect_err = (lambda ln: lambda x: x == ln)(l1)
        a.driver.hold_ready("snp", True)
        t1 = env.engine.cycle
        # reader 1: the forward to A times out
        ans1 = {}
        task1 = cocotb.start_soon(self.read(readers[0], l1, ans1))
        snp1 = await self.offered_snoop(a.port, l1, 400)
        if not self.check(snp1 is not None, f"no Fwd-GetS of {l1:#x} offered to port "
                                            f"{a.port}"):
            a.driver.hold_ready("snp", False)
            return
        done = await wait_for(self, task1.done, ANSWER)
        self.check(done and ans1.get("err"), f"reader 1's read of {l1:#x}: answer {ans1} "
                   f"(expected an error: the Fwd-GetS to silent port {a.port} timed out)")
        if self.ISO_AUTO:
            iso = await regs.iso()
            self.check(iso == 1 << a.port, f"HN_ISO {iso:#x} after the fatal SNP_TMO of port "
                                           f"{a.port} with ISO_AUTO")
        # reader 2 takes the freed entry (the lowest free one, T1): HN_STATUS.TRK_IDLE is
        # read until the timed-out entry has freed (at most FREE_READS reads)
        for _ in range(FREE_READS):
            if await regs.status_field("TRK_IDLE"):
                break
        # its forward waits at O
        if not self.SAME_PORT:
            o.driver.hold_ready("snp", True)
            env.engine.at(env.engine.cycle + HOLD_B, o.driver.hold_ready, "snp", False)
        ans2 = {}
        t2 = env.engine.cycle
        task2 = cocotb.start_soon(self.read(readers[1], l2, ans2))
        if self.SAME_PORT:
            await self.cycles(QUEUE_WAIT)
        else:
            snp2 = await self.offered_snoop(o.port, l2, 400)
            if self.check(snp2 is not None, f"no Fwd-GetS of {l2:#x} offered to port "
                                            f"{o.port}"):
                self.check(snp2[1] == snp1[1], f"the case cannot be arranged: reader 2's "
                           f"Fwd-GetS of {l2:#x} carries hid {snp2[1]}, reader 1's (timed "
                           f"out) hid {snp1[1]}: the entry was not reused")
        # A answers its queued Fwd-GetS of L1 (and, same port, then L2's)
        t_rel = env.engine.cycle
        a.driver.hold_ready("snp", False)
        done = await wait_for(self, task2.done, ANSWER)
        self.check(done, f"reader 2's read of {l2:#x} not answered in {ANSWER} cycles")
        late = env.msg_log.find(port=a.port, link="cdat", since=t_rel)
        self.logger.info(f"A = port {a.port} released at {t_rel}; its answers "
                         f"{[(m.opcode, m.hid, m.cycle) for m in late]}; reader 2 {ans2}")
        if self.SAME_PORT:
            snps = [m for m in env.msg_log.find(port=a.port, link="snp", since=t1)
                    if m.opcode == D.SNP_FWD_GETS]
            got = [(m.addr, m.hid) for m in snps]
            self.check(len(snps) == 2 and snps[0].addr == l1 and snps[1].addr == l2
                       and snps[0].hid == snps[1].hid,
                       f"the case cannot be arranged: Fwd-GetS at port {a.port} (addr, hid) "
                       f"{[(hex(x), h) for x, h in got]}, expected L1 then L2 with one hid "
                       f"(the entry reused)")
        data = ans2.get("data")
        if data == exp1:
            self.check(False, f"reader 2's read of {l2:#x} returned line {l1:#x}'s value "
                              f"(port {a.port}'s late answer to the timed-out Fwd-GetS of "
                              f"{l1:#x}) as its data: answer {ans2}")
        else:
            self.check(not ans2.get("err") and not ans2.get("poison") and data == exp2,
                       f"reader 2's read of {l2:#x}: {ans2}, expected port {o.port}'s line "
                       f"{exp2.hex()} without error or poison")
        status = await regs.status()
        self.check(status & (1 << SRC["CCP_ILLEGAL"]), f"HN_FLT_STATUS {status:#x}: port "
                   f"{a.port}'s stray forwarded line of {l1:#x} not reported CCP_ILLEGAL")
        await self.cycles(200)
        await self.finish(a, o, readers, l1, l2)

    async def finish(self, a, o, readers, l1, l2):
        if self.ISO_AUTO:
            from dv.tests.top.ehn_iso_release import IsoRelease
            problems = await IsoRelease(self, self.regs).run([a.port], lost_lines=(l1,))
            self.check(not problems, f"leaving isolation: {problems}")
        else:
            await a.cache.evict(l1)
        for c in [o.cache] + [r for r in readers if r is not None]:
            await c.evict(l2)
        if self.SAME_PORT and not self.ISO_AUTO:
            await a.cache.evict(l2)

    async def read(self, cache, line, out):
        """One read of the line: out gets data, poison, err (and the I/O resp)."""
        if cache is None:
            resp = await self.env.iop[0].read(line, LINE)
            out.update(data=bytes(resp.data), poison=False, err=resp.resp != AXI_OKAY,
                       resp=int(resp.resp))
            return
        n = len(cache.err_answers)
        data, poison = await cache.read(line)
        err = len(cache.err_answers) > n
        out.update(data=None if err else data, poison=poison, err=err)

    async def offered_snoop(self, port, line, limit):
        """(opcode, hid) of the snoop of the line offered on the port's SNP link (valid high,
        ready held low), polled every cycle for `limit` cycles; None if none."""
        g = self.env.dut.g_ccp[port]
        for _ in range(limit):
            if int(g.snp_valid.value) and int(g.snp_addr.value) == line:
                return int(g.snp_opcode.value), int(g.snp_hid.value)
            await self.cycles(1)
        return None
