"""safety_tmo_race: a snoop timeout firing in the same cycle as the late answer arrives (a
corner case the requirements name), from doc/units/safety.rst (Timeouts: "Decision between
a timeout and a line", "Cancellation in the report stage").

The page: direct transfer decides every forwarded line in the line's first cycle of offer,
c. A report of the line's entry on ``tmo_err_valid`` in c or earlier wins: the line is not
delivered, the requester is answered RSPH_ERR, the line is the late answer (reported
CCP_ILLEGAL by the snoop unit and, dirty, written to memory poisoned). Otherwise the line
commits in c and restarts the entry's snoop timer, which cancels any report registered in c
or later: the requester gets the DATA and no error. In cycles of the forward: its beats on
the client-to-home DAT link in u, u+1 give sd beat 1 on direct transfer's input in t = u+2
(doc/units/direct_transfer.rst, Latency: DATA beat 0 at the requester in u+5 = t+3), and
c = t+2 = u+4. Exactly one outcome, no double completion, no lost or duplicated data.

Each trial: the first MESI-class port (the owner) takes a fresh line in M; another port
reads it (GetS or, on an RC port, GetV: Fwd-GetS to the owner); the owner's snoop for that
line is handed to its client D cycles after its handshake, and the client answers at once
(SNP_DIRTY). HN_TMO_SNP = 64, so the timer is due 66 to 84 cycles after its start; D sweeps
DELAYS, so that the answer falls before, into and after the decision cycle. The report
(``sm_tmo_err_valid`` with kind SNP and the entry, read through ehn_top's wires named by
the safety manager's page) is watched every cycle, in the monitors' cycle numbering. Checked
per trial:

- no report for the entry: the read's one answer is its DATA with the owner's bytes;
  HN_FLT_STATUS holds neither SNP_TMO nor CCP_ILLEGAL;
- a report in cycle e: it must be in the line's decision cycle u+4 or earlier (a report
  after the line committed is cancelled by the page); the read's one answer is RSPH_ERR (no
  DATA on its link); SNP_TMO and CCP_ILLEGAL are set (the owner's answer is the late
  answer), and the owner's line is written to memory poisoned;
- never two answers, never none within ANSWER cycles.

The test fails unless some trial's report fell in the very decision cycle of its line (the
corner: e = u+4), and some trials ended without a report (the line won). The lines of
trials with a report become lost to the scoreboard's model (expect_fault_line) from the
report's cycle; the others are checked by the model as in every test.
"""

import cocotb
import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_fault_regs import SRC, FaultRegs
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_tmo_watch import TmoReportWatch

SEED = 4203
LINE = 64
REGION = 0x6_D000_0000
TMO_SNP = 64
DELAYS = range(52, 100)
ANSWER = 2000
# doc/units/direct_transfer.rst, Latency: SNP_CLEAN/DIRTY beats taken on the client-to-home
# DAT link in u, u+1 give sd beat 1 on the input in t = u+2 (DATA beat 0 at the requester in
# u+5 = t+3); doc/units/safety.rst, Timeouts: the line is decided in c = t+2 = u+4.
DECIDE_LAG = 4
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
        self.lost = set()
        watch = TmoReportWatch(self, TMO_KIND_SNP, self.reported)
        if not watch.start():
            return
        self.reports = watch.reports    # (cycle, trk)
        regs = FaultRegs(env)
        await self.cycles(await regs.set_tmo(snp=TMO_SNP))
        await regs.clear_all()
        owner = next(p for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        reader = next(p for p in range(cfg.n_ccp) if p != owner)
        oc = env.ccp[owner].cache
        rc = env.ccp[reader].cache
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
                req = env.msg_log.first(port=reader, link="req", since=t0, addr=line)
                dats = [] if req is None else [
                    m for m in env.msg_log.find(port=reader, link="hdat", since=t0)
                    if m.txnid == req.txnid]
                self.check(len(errs) == 1 and not dats,
                           f"{where}: report at {e}, the read got {len(errs)} RSPH_ERR and "
                           f"{len(dats)} DATA (expected one RSPH_ERR)")
                self.check(tmo, f"{where}: report at {e}, HN_FLT_STATUS {status:#x} without "
                                f"SNP_TMO")
                if not self.check(ans, f"{where}: the owner's answer was not seen"):
                    continue
                first = ans[0].cycle - (D.EHN_BEATS - 1)
                c = first + DECIDE_LAG          # the line's decision cycle
                side = "same" if c == e else ("after" if c > e else "before")
                sides[side] += 1
                self.check(e <= c, f"{where}: report at {e}, after the line's decision "
                                   f"cycle {c} (beats from {first}): the committed line "
                                   f"cancels the report")
                self.check(ill, f"{where}: report at {e} won over the line decided in {c}: "
                                f"CCP_ILLEGAL not set for the late answer")
                poisoned = any(a == line and p for m in env.mem for a, p in m.write_log)
                self.check(poisoned, f"{where}: the late answer was dropped but the line "
                                     f"was not written to memory poisoned")
            await regs.clear_all()
            await oc.evict(line)
        self.logger.info(f"answers relative to the report: {sides}")
        self.check(sides["same"] > 0, f"no trial's report came in its line's decision cycle: "
                                      f"{sides}")
        self.check(sides["none"] > 0 and sides["same"] + sides["after"] > 0,
                   f"the sweep did not give both outcomes: {sides}")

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

    def reported(self, cycle, trk):
        """A report's line is lost to the model from the report's cycle."""
        for m in reversed(self.env.msg_log.msgs[-400:]):
            if m.link == "snp" and m.hid == trk:
                ln = m.addr & ~(LINE - 1)
                self.lost.add(ln)
                self.env.scoreboard.expect_fault_line(ln)
                break

    async def first(self, port, link, since, **kw):
        for _ in range(400):
            m = self.env.msg_log.first(port=port, link=link, since=since, **kw)
            if m is not None:
                return m
            await self.cycles(5)
        return None
