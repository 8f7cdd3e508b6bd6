"""safety_iso_sw_hw: software writes HN_ISO while the hardware isolates a port.

From doc/units/safety.rst (Port isolation, Fault collector: automatic isolation) and
doc/registers.rst (HN_ISO, HN_ISO_CLR, HN_ISO_SWEEP, HN_STATUS): HN_ISO is write-one-to-set,
a write of 0 releases nothing, a port leaves isolation only by an explicit HN_ISO_CLR write,
and an HN_ISO_CLR while the isolation sweep runs completes with PSLVERR and changes nothing;
HN_ISO_SWEEP.BUSY (and HN_STATUS.SWEEP_BUSY) reads 1 while the sweep runs; the sweep writes
every line the isolated port owned to memory poisoned.

Ports: I, the first MESI-class port, and O, another port (edge-pair: 0 and 1, the RC port).
HN_CTRL.ISO_AUTO = 1 and CCP_PARITY in HN_FLT_FATAL. I first takes N_OWN lines in M (two per
set in edge-pair, so the sweep has recalls in most sets; the lines it still holds in M at the
isolation, at least half, are the owned lines checked below). The memory's AW channel is then held
(a slow memory: the sweep's poisoned write-backs wait in the write-back buffer, which has room
for fewer than N_OWN lines, so the sweep cannot end while it is held; released after the
checks below, within AW_HOLD cycles, far below HN_TMO_MEM).

1. A read-modify-write of HN_ISO to isolate O (as software that keeps the field's other bits
   does; the driver's ehn_isolate did so before HN_ISO became write-one-to-set), with the
   hardware's isolation of I between its read and its write: HN_ISO read (0); a raw GetS with
   bad parity on I (answered RSPH_ERR; CCP_PARITY, fatal, names I: ISO_AUTO sets I's bit),
   irq_fault seen high; HN_ISO written with the read value plus O's bit. HN_ISO must read I
   and O: the automatic isolation stays.
2. HN_ISO_SWEEP.BUSY reads 1 and HN_STATUS.SWEEP_BUSY 1; SETS_LEFT at most SF_SETS.
3. HN_ISO written 0, then written with a read-modify-write release of I (the read value
   without I's bit): HN_ISO reads I and O after each (a write releases nothing).
4. HN_ISO_CLR of I: PSLVERR, HN_ISO unchanged; BUSY reads 1 again afterwards (so the write
   fell inside the sweep; otherwise the case is not shown and the test fails).
5. I's new read is fenced (one RSPH_ERR).
6. AW released; HN_ISO_SWEEP read until BUSY is 0: the SETS_LEFT values read while busy never
   rise and stay at most SF_SETS; then SETS_LEFT 0 and HN_STATUS.SWEEP_BUSY 0. Every line I
   owned reaches memory poisoned.
7. Leaving isolation (IsoRelease: clients reset, HN_STATUS.IDLE, HN_ISO_CLR of I then of O,
   each taken); I and O then read fresh lines with the memory's data, unpoisoned.
The faults raised (CCP_PARITY, the sweep's SNP_TMO for lines owned by the isolated port) are
cleared at the end.
"""

import cocotb
import pyuvm

from dv.env.ehn_fault_regs import SRC, FaultPins, FaultRegs
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_iso_release import IsoRelease
from dv.tests.top.ehn_raw_req import RawReqs

SEED = 4205
LINE = 64
REGION = 0x6_C000_0000
N_OWN = 128                 # lines I owns in M before its isolation (edge-pair: 64 sets)
BATCH = 8                   # writes in flight at a time while I takes them
AW_HOLD = 2500              # cycles the memory's AW may be held at most
POISON_WAIT = 4000          # cycles for the poisoned write-backs once AW is released
IRQ_WAIT = 200


@pyuvm.test()
class SafetyIsoSwHw(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.watchdog_cycles = 40000

    def now(self):
        return self.env.engine.cycle

    async def body(self):
        env, cfg = self.env, self.cfg
        await self.wait_sweep()
        regs = self.regs = FaultRegs(env)
        pins = FaultPins(env.dut, self.now)
        pins.start()
        iso = next(p for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        oth = next(p for p in range(cfg.n_ccp) if p != iso)
        both = (1 << iso) | (1 << oth)
        raw = RawReqs(self, [iso])
        sb = env.scoreboard
        ic = env.ccp[iso].cache
        own = [REGION + k * LINE for k in range(N_OWN)]
        fresh = [REGION + (N_OWN + k) * LINE for k in range(4)]
        lost = set(own) | set(fresh[:2])
        for ln in lost:
            sb.expect_fault_line(ln)
        for a in env.ccp:
            a.cache.expect_err = lambda line: line in lost
        await regs.set_fatal(regs.fatal | (1 << SRC["CCP_PARITY"]))
        ctrl = MAP.field("HN_CTRL", "ISO_AUTO").put(MAP.field("HN_CTRL", "EN").put(0, 1), 1)
        await regs.write("HN_CTRL", ctrl)
        await regs.clear_all()
        for k in range(0, N_OWN, BATCH):
            tasks = [cocotb.start_soon(ic.write(ln, bytes([0x5C] * 8)))
                     for ln in own[k:k + BATCH]]
            for t in tasks:
                await t
        # the lines I owns when it is isolated (a back-invalidation may have taken some)
        owned = [ln for ln in own if ic.line_state(ln) == "M"]
        self.check(len(owned) > N_OWN // 2, f"port {iso} holds only {len(owned)} of its "
                   f"{N_OWN} lines in M before the isolation")
        for m in env.mem:
            m.aw.pause = True
        t_hold = self.now()

        # 1. a read-modify-write with the hardware's isolation in between
        old = await regs.iso()
        self.check(old == 0, f"HN_ISO reads {old:#x} before any isolation")
        t = self.now()
        raw.send({iso: fresh[0]})
        for _ in range(IRQ_WAIT):
            if pins.first_rise(t) is not None:
                break
            await self.cycles(1)
        self.check(pins.first_rise(t) is not None, f"irq_fault did not rise within {IRQ_WAIT} "
                   f"cycles of port {iso}'s REQ with bad parity")
        await regs.set_iso(old | (1 << oth))
        got = await regs.iso()
        self.check(got == both, f"HN_ISO reads {got:#x} after the automatic isolation of port "
                   f"{iso} and the software write {old | (1 << oth):#x}, expected {both:#x} "
                   f"(the automatic isolation must stay)")

        # 2. the sweep runs
        busy, left = await regs.sweep()
        self.check(busy == 1, f"HN_ISO_SWEEP.BUSY {busy} with port {iso} isolated and its "
                   f"{N_OWN} owned lines' write-backs held")
        self.check(left <= cfg.sf_sets, f"HN_ISO_SWEEP.SETS_LEFT {left} above SF_SETS "
                   f"{cfg.sf_sets}")
        sb_busy = await regs.status_field("SWEEP_BUSY")
        self.check(sb_busy == 1, f"HN_STATUS.SWEEP_BUSY {sb_busy} while HN_ISO_SWEEP.BUSY is 1")

        # 3. writes release nothing
        for data, what in ((0, "a write of 0"),
                           (both & ~(1 << iso), f"a read-modify-write release of port {iso}")):
            await regs.set_iso(data)
            got = await regs.iso()
            self.check(got == both, f"HN_ISO reads {got:#x} after {what} ({data:#x}), expected "
                       f"{both:#x}")

        # 4. HN_ISO_CLR while the sweep runs: PSLVERR, nothing changes
        await regs.iso_clr(1 << iso, refused=True)
        got = await regs.iso()
        self.check(got == both, f"HN_ISO reads {got:#x} after an HN_ISO_CLR refused during the "
                   f"sweep, expected {both:#x}")
        busy2, left2 = await regs.sweep()
        self.check(busy2 == 1, "the sweep ended before the HN_ISO_CLR write was checked: the "
                   "refusal during the sweep is not shown (hold the write-backs longer)")

        # 5. the isolated port is fenced
        t = self.now()
        task = cocotb.start_soon(ic.read(fresh[1]))
        for _ in range(300):
            if task.done():
                break
            await self.cycles(10)
        hits = [x for x in ic.err_answers if x[1] == fresh[1] and x[2] >= t]
        self.check(task.done() and len(hits) == 1, f"isolated port {iso}'s new read: "
                   f"{len(hits)} RSPH_ERR, done {task.done()} (expected one RSPH_ERR)")
        self.check(self.now() - t_hold < AW_HOLD, f"AW held {self.now() - t_hold} cycles, more "
                   f"than the test allows ({AW_HOLD})")
        for m in env.mem:
            m.aw.pause = False

        # 6. the sweep ends; every owned line written poisoned
        seen, done = await regs.wait_sweep_done()
        seen = [left, left2] + seen
        self.check(done, f"HN_ISO_SWEEP.BUSY still 1 after {len(seen)} reads")
        rises = [(a, b) for a, b in zip(seen, seen[1:]) if b > a]
        self.check(not rises and max(seen) <= cfg.sf_sets, f"HN_ISO_SWEEP.SETS_LEFT read "
                   f"while busy: {seen} (must not rise, at most SF_SETS {cfg.sf_sets})")
        if done:
            busy, left = await regs.sweep()
            self.check(left == 0, f"HN_ISO_SWEEP.SETS_LEFT {left} with BUSY {busy} after the "
                       f"sweep ended")
            sb_busy = await regs.status_field("SWEEP_BUSY")
            self.check(sb_busy == 0, f"HN_STATUS.SWEEP_BUSY {sb_busy} after the sweep ended")
        missing = set(owned)
        for _ in range(POISON_WAIT // 20):
            missing -= {a for m in env.mem for a, p in m.write_log if p}
            if not missing:
                break
            await self.cycles(20)
        self.check(not missing, f"{len(missing)} of the {len(owned)} lines port {iso} owned "
                   f"were not written to memory poisoned by the isolation sweep (first "
                   f"{min(missing) if missing else 0:#x})")
        answer = raw.one_err(iso)
        self.check(answer is None, f"{answer}")

        # 7. leave isolation; both ports work again
        rel = IsoRelease(self, regs, raw)
        problems = await rel.run([iso, oth], lost_lines=own)
        problems += await rel.reads_ok({iso: fresh[2], oth: fresh[3]})
        for text in problems:
            self.check(False, f"leaving isolation: {text}")
        await regs.clear_all()
