"""safety_mem_tmo_race: a memory timeout firing in the cycle its late R arrives (a corner case
the requirements name: a timeout in the same cycle as the late response), from
doc/units/safety.rst (Timeouts: the report stage decides; a stop event up to and including
the report's register cycle cancels it; an answer in the cycle of ``tmo_err_valid`` or later
is the late answer, dropped and reported MEM_RESP as a stray R).

HN_TMO_MEM = 400 (step P = 50; due eight steps after the first tick). Each trial: a read of
a fresh line by the first port, whose memory R comes L cycles after its AR. The memory time
base ticks every P cycles with a fixed phase, so once one report has been seen the report
cycle of a later read is known in advance (the same phase modulo P, inside the page's
window); L is then chosen so that the R's last beat falls OFFSETS cycles from the predicted
report (-16 to +6, twice each: the R's path to its decision point is some cycles long, so the
crossing lies before the report);
the first trials (no phase known yet) use the page's window bounds. The report
(``sm_tmo_err_valid`` with kind MEM and the entry, ehn_top's wires named by the safety page)
is watched every cycle; the R last beats by a probe on the memory port. Checked per trial:

- exactly one answer: the read's DATA (the memory's bytes, not poisoned) or RSPH_ERR, never
  both, never none within ANSWER cycles;
- RSPH_ERR exactly when a report named the read's entry; then HN_FLT_STATUS holds MEM_TMO,
  and the late R, which arrives after the report, is dropped and reported: MEM_RESP set;
- DATA: no report, neither MEM_TMO nor MEM_RESP set;
- one decision point: the R travels a fixed path from the memory port to the point where
  it is decided (no other traffic), so over the trials with a known report cycle (seen, or
  predicted when no report came) every DATA trial's R came earlier, relative to its report
  cycle, than every RSPH_ERR trial's R (no offset gives both outcomes).

The test fails unless both outcomes appeared among those trials (the sweep crossed the
decision point: the corner where the timeout and the R meet). Every trial's line is lost to the
scoreboard's model (expect_fault_line): the test checks the answers itself.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dv.env.ehn_fault_regs import SRC, FaultRegs, tmo_step
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_tmo_watch import TmoReportWatch

SEED = 4204
LINE = 64
REGION = 0x6_C000_0000
TMO_MEM = 400
OFFSETS = range(-16, 7)
ROUNDS = 2
ANSWER = 3000
TMO_KIND_MEM = 2        # doc/units/safety.rst, Ports: tmo_err_kind_o TMO_MEM 2
R_LAG = 0               # cycles from the read becoming due at the memory agent to the R
                        # last beat of a two-beat line without backpressure (measured on
                        # the agent: due at AR + latency, last beat then)


@pyuvm.test()
class SafetyMemTmoRace(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000

    async def body(self):
        env = self.env
        await self.wait_sweep()
        watch = TmoReportWatch(self, TMO_KIND_MEM)
        if not watch.start():
            return
        self.reports = watch.reports    # (cycle, trk)
        self.r_last = []                # (cycle, rid)
        cocotb.start_soon(self.r_probe())
        regs = FaultRegs(env)
        await self.cycles(await regs.set_tmo(mem=TMO_MEM))
        await regs.clear_all()
        p_step = tmo_step(TMO_MEM)
        cache = env.ccp[0].cache
        self.lost = set()
        cache.expect_err = lambda a: a in self.lost
        plan = [None, None] + [o for _ in range(ROUNDS) for o in OFFSETS]
        phase = None
        sides = {"data": 0, "err": 0}
        rel = {"data": [], "err": []}       # R last beat minus report cycle, per outcome
        for k, off in enumerate(plan):
            line = REGION + k * LINE
            self.lost.add(line)
            env.scoreboard.expect_fault_line(line)
            t0 = env.engine.cycle
            # the AR follows the REQ by a few cycles at an idle home (ar_latency_idle);
            # the latency is chosen from the predicted AR cycle and checked against the
            # actual one below
            a_pred = t0 + 6
            if off is None or phase is None:
                lat = TMO_MEM + (k % 2) * (p_step + 40) - 20
                r_pred = None
            else:
                r_pred = a_pred + (phase - a_pred) % p_step + 8 * p_step
                while r_pred < a_pred + TMO_MEM + 2:
                    r_pred += p_step
                lat = r_pred + off - a_pred - R_LAG
            for m in env.mem:
                m.slow_reads(line, line + LINE, lat)
            n_rep = len(self.reports)
            task = cocotb.start_soon(cache.read(line))
            ar = None
            for _ in range(100):
                ar = next(((c, i) for m in env.mem for c, i, a in m.ar_cycles
                           if a == line and c >= t0), None)
                if ar is not None:
                    break
                await self.cycles(2)
            if not self.check(ar is not None, f"trial {k}: no AR for {line:#x}"):
                return
            for _ in range(ANSWER // 10):
                if task.done():
                    break
                await self.cycles(10)
            if not self.check(task.done(), f"trial {k}: the read was not answered within "
                                           f"{ANSWER} cycles"):
                return
            await self.cycles(ar[0] + lat + 60 - env.engine.cycle if
                              ar[0] + lat + 60 > env.engine.cycle else 20)
            data, poison = task.result()
            errs = [x for x in cache.err_answers if x[1] == line]
            req = env.msg_log.first(port=0, link="req", since=t0, addr=line)
            dats = [] if req is None else [
                m for m in env.msg_log.find(port=0, link="hdat", since=t0)
                if m.txnid == req.txnid]
            self.check(req is not None, f"trial {k}: the read's REQ was not seen")
            reps = [c for c, trk in self.reports[n_rep:] if trk == ar[1]]
            rl = [c for c, rid in self.r_last if rid == ar[1] and c > ar[0]]
            status = await regs.status()
            where = (f"trial {k} (offset {off}, AR {ar[0]}, latency {lat}, R last "
                     f"{rl[:1]}, report {reps[:1]}, predicted {r_pred})")
            if reps:
                phase = reps[0] % p_step
            rep = reps[0] if reps else r_pred
            if rl and rep is not None:
                rel["err" if reps else "data"].append(rl[0] - rep)
            if reps:
                sides["err"] += 1
                self.check(len(reps) == 1, f"{where}: {len(reps)} reports")
                self.check(len(errs) == 1 and not dats,
                           f"{where}: a report, and the read got {len(errs)} RSPH_ERR and "
                           f"{len(dats)} DATA (expected one RSPH_ERR)")
                self.check((status >> SRC["MEM_TMO"]) & 1,
                           f"{where}: HN_FLT_STATUS {status:#x} without MEM_TMO")
                self.check((status >> SRC["MEM_RESP"]) & 1,
                           f"{where}: the late R after the report was not reported "
                           f"(HN_FLT_STATUS {status:#x} without MEM_RESP)")
            else:
                sides["data"] += 1
                self.check(not errs and data == bytes(env.store.line(line)) and not poison,
                           f"{where}: no report, and the read got {len(errs)} RSPH_ERR / "
                           f"other data / poison {poison}")
                self.check(not status & ((1 << SRC["MEM_TMO"]) | (1 << SRC["MEM_RESP"])),
                           f"{where}: no report, HN_FLT_STATUS {status:#x}")
            await regs.clear_all()
            if not cache.rc:
                await cache.evict(line)
            else:
                await cache.acquire()
        self.logger.info(f"outcomes: {sides}; R minus report: DATA {sorted(rel['data'])}, "
                         f"RSPH_ERR {sorted(rel['err'])}")
        if rel["data"] and rel["err"]:
            self.check(max(rel["data"]) < min(rel["err"]),
                       f"DATA with the R up to {max(rel['data'])} cycles from the report and "
                       f"RSPH_ERR from {min(rel['err'])}: the outcomes overlap, so the R and "
                       f"the timeout are not decided at one point")
        self.check(rel["data"] and rel["err"],
                   f"the sweep did not give both outcomes among trials with a known report "
                   f"cycle: {sides}")

    async def r_probe(self):
        gs = [self.env.dut.g_mem[m] for m in range(self.cfg.n_mem)]
        while True:
            await RisingEdge(self.env.dut.clk)
            for g in gs:
                if int(g.mem_rvalid.value) and int(g.mem_rready.value) and \
                        int(g.mem_rlast.value):
                    self.r_last.append((self.env.engine.cycle, int(g.mem_rid.value)))
