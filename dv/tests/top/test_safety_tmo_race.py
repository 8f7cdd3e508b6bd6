"""safety_tmo_race: a snoop timeout firing in the same cycle as the late answer arrives (a
corner case the requirements name), from doc/units/safety.rst ("Timeouts", a late answer).

The page: the decision is taken in the timeout unit's report stage. A stop event up to and
including the cycle in which the report is registered cancels it (no report, no log); once
``tmo_err_valid`` is high the tracker carries out the error completion, and an answer to
that entry arriving in the same cycle or later is the late answer: dropped and reported
CCP_ILLEGAL. Exactly one outcome, no double completion, no lost or duplicated data.

Each trial: the first MESI-class port (the owner) takes a fresh line in M; another port
reads it (GetS or, on an RC port, GetV: Fwd-GetS to the owner); the owner's snoop for that
line is handed to its client D cycles after its handshake, and the client answers at once
(SNP_DIRTY). HN_TMO_SNP = 64, so the timer is due 66 to 84 cycles after its start; D sweeps
DELAYS, so that the answer falls before, into and after the report cycle. The report
(``sm_tmo_err_valid`` with kind SNP and the entry, read through ehn_top's wires named by
the safety manager's page) is watched every cycle. Checked per trial:

- no report for the entry: the read's one answer is its DATA with the owner's bytes;
  HN_FLT_STATUS holds neither SNP_TMO nor CCP_ILLEGAL;
- a report: the read's one answer is RSPH_ERR; SNP_TMO is set. The forward's answer event
  is its ``fwd_done``, FWD_DONE_LAG cycles after the answer's first beat on the port (the
  direct-transfer page's latency table). An event two or more cycles before the report's
  cycle cancels it (so no report may follow one); an event in the cycle before stays counted
  and is not reported; an event in the report's cycle or later is the late answer: dropped,
  CCP_ILLEGAL set, and the owner's line written to memory poisoned;
- never two answers, never none within ANSWER cycles.

The test fails unless some trial's answer event fell in the very cycle of the report (the
corner), and some trials fell on either side of it. The lines of trials with a report
become lost to the scoreboard's model (expect_fault_line) from the report's cycle; the
others are checked by the model as in every test.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 4203
LINE = 64
REGION = 0x6_D000_0000
TMO_SNP = 64
DELAYS = range(52, 100)
ANSWER = 2000
# doc/units/direct_transfer.rst, Latency: SNP_CLEAN/DIRTY beats taken on the client-to-home
# DAT link in u, u+1 reach the lane as sd beat 1 in t = u+2 (DATA beat 0 at the requester in
# u+5 = t+3), and fwd_done, the snoop unit's answer event (doc/units/snoop.rst, Collection),
# follows in t+3: u+5.
FWD_DONE_LAG = 5
TMO_KIND_SNP = 1        # doc/units/safety.rst, Ports: tmo_err_kind_o TMO_SNP 1


@pyuvm.test()
class SafetyTmoRace(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000

    async def body(self):
        env = self.env
        cfg = self.cfg
        await self.wait_sweep()
        top = env.dut.u_dut
        names = ("sm_tmo_err_valid", "sm_tmo_err_kind", "sm_tmo_err_trk")
        sig = {n: getattr(top, n, None) for n in names}
        missing = [n for n, h in sig.items() if h is None]
        if not self.check(not missing, f"ehn_top wires {missing} not found: the report "
                                       f"cycle cannot be observed"):
            return
        self.reports = []               # (cycle, trk)
        env.engine.at(env.engine.cycle + 1, self.watch, sig)
        regs = FaultRegs(env)
        await self.cycles(await regs.set_tmo(snp=TMO_SNP))
        await regs.clear_all()
        owner = next(p for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        reader = next(p for p in range(cfg.n_ccp) if p != owner)
        oc = env.ccp[owner].cache
        rc = env.ccp[reader].cache
        self.lost = set()
        rc.expect_err = lambda a: a in self.lost
        oa = env.ccp[owner]
        self.delay = {}
        oa.monitor.listener = self.delayed(oc.on_msg)
        sides = {"before": 0, "same": 0, "after": 0, "none": 0}
        for k, d in enumerate(DELAYS):
            line = REGION + k * LINE
            data = bytes((k + i) & 0xFF for i in range(LINE))
            await oc.write(line, data)
            self.delay[line] = d
            t0 = env.engine.cycle
            n_rep = len(self.reports)
            task = cocotb.start_soon(rc.read(line))
            snp = await self.first(owner, "snp", t0, addr=line)
            if not self.check(snp is not None, f"trial {k}: no snoop to port {owner}"):
                return
            for _ in range(ANSWER // 10):
                if task.done():
                    break
                await self.cycles(10)
            if not self.check(task.done(), f"trial {k} (D {d}): the read was not answered "
                                           f"within {ANSWER} cycles"):
                return
            await self.cycles(40)
            got, _ = task.result()
            errs = [x for x in rc.err_answers if x[1] == line]
            ans = [m for m in env.msg_log.find(port=owner, link="cdat", since=t0)
                   if m.hid == snp.hid and m.opcode in (D.DATC_SNP_CLEAN, D.DATC_SNP_DIRTY)]
            reps = [c for c, trk in self.reports[n_rep:] if trk == snp.hid]
            status = await regs.status()
            tmo = (status >> SRC["SNP_TMO"]) & 1
            ill = (status >> SRC["CCP_ILLEGAL"]) & 1
            where = f"trial {k} (D {d}, snoop at {snp.cycle})"
            if not reps:
                sides["none"] += 1
                self.check(not errs and got == data, f"{where}: no timeout report, but the "
                           f"read got {len(errs)} RSPH_ERR / other data")
                self.check(not tmo and not ill, f"{where}: no report, HN_FLT_STATUS "
                                                f"{status:#x}")
            else:
                e = reps[0]
                self.check(len(reps) == 1, f"{where}: {len(reps)} reports for entry "
                                           f"{snp.hid}")
                self.check(len(errs) == 1, f"{where}: report at {e}, the read got "
                                           f"{len(errs)} RSPH_ERR (expected 1)")
                self.check(tmo, f"{where}: report at {e}, HN_FLT_STATUS {status:#x} without "
                                f"SNP_TMO")
                if not self.check(ans, f"{where}: the owner's answer was not seen"):
                    continue
                first = ans[0].cycle - (D.EHN_BEATS - 1)
                f = first + FWD_DONE_LAG        # the snoop unit's answer event
                side = "same" if f == e else ("after" if f > e else "before")
                sides[side] += 1
                late = f >= e
                self.check(f >= e - 1, f"{where}: answer event {f} (beats from {first}), "
                           f"report {e}: a stop event up to the report's register cycle "
                           f"cancels it")
                self.check(bool(ill) == late, f"{where}: answer event {f} (beats from "
                           f"{first}), report {e}: CCP_ILLEGAL {ill}, expected {int(late)}")
                if late:
                    poisoned = any(a == line and p for m in env.mem for a, p in m.write_log)
                    self.check(poisoned, f"{where}: the late answer was dropped but the line "
                                         f"was not written to memory poisoned")
            await regs.clear_all()
            await oc.evict(line)
        self.logger.info(f"answers relative to the report: {sides}")
        self.check(sides["same"] > 0, f"no trial's answer came in the report's cycle: {sides}")
        self.check(sides["none"] + sides["before"] > 0 and sides["after"] > 0,
                   f"the sweep did not cover both sides of the report: {sides}")

    def delayed(self, forward):
        def take(msg):
            line = msg.addr & ~(LINE - 1)
            if msg.link == "snp" and line in self.delay:
                cocotb.start_soon(self.later(self.delay.pop(line), forward, msg))
                return
            forward(msg)
        return take

    async def later(self, d, forward, msg):
        await self.cycles(d)
        forward(msg)

    def watch(self, sig):
        """Each cycle, in the link engine's sampling step (the values the design sampled
        at that edge, numbered as the monitors number their messages)."""
        eng = self.env.engine
        if int(sig["sm_tmo_err_valid"].value) and \
                int(sig["sm_tmo_err_kind"].value) == TMO_KIND_SNP:
            trk = int(sig["sm_tmo_err_trk"].value)
            self.reports.append((eng.cycle, trk))
            for m in reversed(self.env.msg_log.msgs[-400:]):
                if m.link == "snp" and m.hid == trk:
                    ln = m.addr & ~(LINE - 1)
                    self.lost.add(ln)
                    self.env.scoreboard.expect_fault_line(ln)
                    break
        eng.at(eng.cycle + 1, self.watch, sig)

    async def first(self, port, link, since, **kw):
        for _ in range(400):
            m = self.env.msg_log.first(port=port, link=link, since=since, **kw)
            if m is not None:
                return m
            await self.cycles(5)
        return None
