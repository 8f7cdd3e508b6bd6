"""The DAT link rules and the one answer per request at a port isolated while its DATA is on
the way (doc/coherent_port.rst, Handshake rules: "once high, valid and the payload stay
unchanged until the transfer"; DAT beats "beat 0 first, beats contiguous"; ordering rule 9:
every request message is answered exactly once; doc/units/safety.rst, Port isolation).

IsoDatTest, for the test files that subclass it (CASE), in MESI on the first MESI-class
port P, one GetS of a fresh line L (memory answers after its default latency):

- "beat0": P's client holds its DAT (home to client) link not ready; once beat 0 of L's
  DATA is offered, HN_ISO bit P is written;
- "beat1": P's client takes beat 0 and holds the link not ready from the next edge on
  (the monitor's beat hook); once beat 1 is offered, HN_ISO bit P is written;
- "comp_ack": P's client takes both beats and holds its COMP_ACK (the driver's
  hold_comp_ack); then HN_ISO bit P is written.

For WATCH cycles after the HN_ISO write the test samples P's DAT link in every cycle: in the
beat cases the offered beat must stay offered with its payload unchanged (valid, beat,
txnid, hid, grant, data, poison, err); then the hold is released. Expected: the line
completes (both beats, in order), the GetS gets exactly one answer, the DATA (no RSPH_ERR
besides it; in "comp_ack" the DATA has left, so the isolation gives no second answer).
The project's link checkers (dv/assertions, bound on every port) check the same handshake
rules and stop the simulation when one fails.

P then leaves isolation as the safety page says (client reset, sweep, HN_ISO_CLR). L, held
by P in E, is recalled by the isolation sweep and its recall meets the isolated owner's
snoop timeout at once, so the test ends with SNP_TMO in HN_FLT_STATUS (END_FAULTS) and L is
lost to the model (expect_fault_line).
"""

import cocotb

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import FaultRegs
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_dtx_order import mesi_ports, wait_for
from dv.tests.top.ehn_iso_release import IsoRelease

WATCH = 300
ANSWER = 3000
HDAT_FIELDS = ("hdat_beat", "hdat_txnid", "hdat_hid", "hdat_grant", "hdat_ack_cnt",
               "hdat_data", "hdat_poison", "hdat_err")


class IsoDatTest(EhnBaseTest):
    CASE = None
    REGION = 0
    END_FAULTS = ("SNP_TMO",)

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000

    async def body(self):
        env = self.env
        await self.wait_sweep()
        regs = FaultRegs(env)
        p = mesi_ports(self.cfg)[0]
        agent = env.ccp[p]
        cache, drv = agent.cache, agent.driver
        g = env.dut.g_ccp[p]
        line = self.REGION
        env.scoreboard.expect_fault_line(line)
        cache.expect_err = lambda x: x == line
        case = self.CASE
        hooked = []
        if case == "beat0":
            drv.hold_ready("hdat", True)
        elif case == "beat1":
            def hook(link, beat, f, cycle):
                if link == "hdat" and beat == 0 and not hooked:
                    drv.hold_ready("hdat", True)
                    hooked.append(cycle)
            agent.monitor.beat_hook = hook
        elif case == "comp_ack":
            drv.hold_comp_ack(True)
        t0 = env.engine.cycle
        task = cocotb.start_soon(cache.read(line))
        want_beat = 0 if case == "beat0" else 1
        if case in ("beat0", "beat1"):
            ok = await self.wait_offer(g, want_beat, ANSWER)
            if not self.check(ok, f"{case}: beat {want_beat} of the DATA of {line:#x} not "
                                  f"offered to port {p} in {ANSWER} cycles"):
                drv.hold_ready("hdat", False)
                return
        else:
            ok = await wait_for(self, lambda: env.msg_log.first(
                port=p, link="hdat", since=t0) is not None, ANSWER, step=1)
            if not self.check(ok, f"{case}: no DATA of {line:#x} at port {p} in {ANSWER} "
                                  f"cycles"):
                drv.hold_comp_ack(False)
                return
            await self.cycles(4)
        snap = self.sample(g)
        t_iso = env.engine.cycle
        await regs.set_iso(1 << p)
        got = await regs.iso()
        self.check(got == 1 << p, f"{case}: HN_ISO reads {got:#x} after writing {1 << p:#x}")
        bad = None
        if case in ("beat0", "beat1"):
            for _ in range(WATCH):
                now = self.sample(g)
                if now != snap:
                    bad = (env.engine.cycle, now)
                    break
                await self.cycles(1)
            drv.hold_ready("hdat", False)
            if bad is not None:
                diff = {k: (snap[k], bad[1][k]) for k in snap if snap[k] != bad[1][k]}
                self.check(False, f"{case}: port {p}'s DAT link changed at cycle {bad[0]} while "
                                  f"the offered beat {want_beat} waited for ready (HN_ISO written "
                                  f"at cycle {t_iso}): {self.diff_text(diff)}; a beat on offer "
                                  f"stays until taken")
        else:
            await self.cycles(WATCH)
            drv.hold_comp_ack(False)
        agent.monitor.beat_hook = None
        done = await wait_for(self, task.done, ANSWER)
        self.check(done, f"{case}: port {p}'s GetS of {line:#x} not complete in {ANSWER} "
                         f"cycles after the hold was released")
        reqs = [m for m in env.msg_log.find(port=p, link="req", opcode=D.REQ_GETS, since=t0)
                if m.addr == line]
        if not self.check(len(reqs) == 1, f"{case}: {len(reqs)} GetS of {line:#x} sent"):
            return
        txnid = reqs[0].txnid
        lines = env.msg_log.find(port=p, link="hdat", since=t0, txnid=txnid)
        errs = env.msg_log.find(port=p, link="hrsp", since=t0, txnid=txnid,
                                opcode=D.RSPH_ERR)
        self.logger.info(f"{case}: HN_ISO at {t_iso}; DATA lines {[m.cycle for m in lines]}, "
                         f"RSPH_ERR {[m.cycle for m in errs]}")
        self.check(len(lines) == 1, f"{case}: {len(lines)} complete DATA lines for the GetS "
                                    f"(txnid {txnid}) at port {p}, expected one: the line "
                                    f"whose beat {want_beat} was on offer completes")
        self.check(len(lines) + len(errs) == 1,
                   f"{case}: the GetS (txnid {txnid}) at port {p} got {len(lines)} DATA and "
                   f"{len(errs)} RSPH_ERR (at cycles {[m.cycle for m in errs]}; HN_ISO at "
                   f"{t_iso}): every request is answered exactly once")
        problems = await IsoRelease(self, regs).run([p], lost_lines=(line,))
        self.check(not problems, f"{case}: leaving isolation: {problems}")

    async def wait_offer(self, g, beat, limit):
        for _ in range(limit):
            if int(g.hdat_valid.value) and int(g.hdat_beat.value) == beat:
                return True
            await self.cycles(1)
        return False

    @staticmethod
    def sample(g):
        out = {"hdat_valid": int(g.hdat_valid.value)}
        for nm in HDAT_FIELDS:
            out[nm] = int(getattr(g, nm).value)
        return out

    @staticmethod
    def diff_text(diff):
        return ", ".join(f"{k} {a:#x} -> {b:#x}" for k, (a, b) in diff.items())
