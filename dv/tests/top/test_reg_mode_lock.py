"""reg_mode_lock: HN_MODE and HN_PORTCFGn.CLASS only while disabled and idle.

doc/registers.rst ("Errors"): a write of HN_MODE.PROTO = 3, or a write that would change
HN_MODE.PROTO or an HN_PORTCFGn.CLASS while HN_CTRL.EN is 1 or HN_STATUS.IDLE is 0,
completes with PSLVERR and changes nothing; a write that leaves them unchanged (an
HN_PORTCFGn.WEIGHT update) is taken. Every access is checked against the register model
(dv/env/ehn_regmodel.py), every refused write followed by a read of the register.

1. EN 0, idle: PROTO MESI -> MOESI -> MESIF -> MESI taken; PROTO 3 refused; each port's
   CLASS flipped and restored; CLASS and WEIGHT written together.
2. EN 1, idle (after the coherent bring-up): every PROTO change and each port's CLASS
   change refused (alone and with a WEIGHT change in the same write); PROTO 3 refused;
   PROTO and CLASS written with their current values taken; each port's WEIGHT updated.
3. Not idle: a GetS from port 0 with the memory answering after 3,000 cycles. Once
   HN_STATUS.IDLE reads 0: with EN 1 a PROTO and a CLASS change refused; EN written 0;
   IDLE read 0 again; a PROTO and a CLASS change refused (EN 0, not idle); a WEIGHT update
   taken; IDLE read 0 after them, so the home was busy throughout. After the read
   completes and IDLE reads 1 (EN still 0): the same PROTO and CLASS changes taken, then
   restored, and EN set again.
"""

import cocotb
import pyuvm

from dv.env.ehn_regbus import RegBus
from dv.env.ehn_regmodel import MAP
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2730
SLOW_READ = 3000        # memory read latency while the home is kept busy, cycles
IDLE_POLLS = 200

PROTO = MAP.enum("ehn_proto_e")
CLASS = MAP.enum("ehn_class_e")
F_PROTO = MAP.field("HN_MODE", "PROTO")
F_EN = MAP.field("HN_CTRL", "EN")
F_CLASS = MAP.field("HN_PORTCFG0", "CLASS")
F_WEIGHT = MAP.field("HN_PORTCFG0", "WEIGHT")
F_IDLE = MAP.field("HN_STATUS", "IDLE")
MODE = MAP.addr("HN_MODE")
CTRL = MAP.addr("HN_CTRL")
STATUS = MAP.addr("HN_STATUS")


def pc(cls, weight):
    return F_WEIGHT.put(F_CLASS.put(0, cls), weight)


@pyuvm.test()
class RegModeLock(EhnBaseTest):
    SEED = SEED

    async def bringup(self):
        pass

    async def body(self):
        self.bus = RegBus(self.env)
        self.m = self.bus.mirror
        await self.disabled_idle()
        await self.enabled_idle()
        await self.busy()
        self.logger.info(f"reg_mode_lock: {self.bus.checks} accesses checked against the model")

    def portcfg(self, p):
        return MAP.addr(f"HN_PORTCFG{p}")

    def cur(self, p):
        v = self.m.value(f"HN_PORTCFG{p}")
        return F_CLASS.get(v), F_WEIGHT.get(v)

    async def wr(self, addr, data, what, expect_err):
        """A checked write whose outcome the test also states (a second, explicit check
        that the model predicts what the test case is about)."""
        err_pred = self._predict(addr, data)
        self.check(err_pred == expect_err, f"{what}: the model predicts PSLVERR "
                   f"{int(err_pred)}, the test case expects {int(expect_err)}")
        await self.bus.check_write(addr, data, 0xF, what)
        await self.bus.check_read(addr, f"after {what}")

    def _predict(self, addr, data):
        reg = self.m.lookup(addr)
        return self.m.refused(reg, self.m.write_value(reg, data, 0xF)) is not None

    async def disabled_idle(self):
        for name in ("MOESI", "MESIF", "MESI"):
            await self.wr(MODE, F_PROTO.put(0, PROTO[name]), f"EN 0 idle: PROTO {name}", False)
        await self.wr(MODE, F_PROTO.put(0, 3), "EN 0 idle: PROTO 3", True)
        for p in range(self.cfg.n_ccp):
            cls, w = self.cur(p)
            await self.wr(self.portcfg(p), pc(1 - cls, w), f"EN 0 idle: port {p} CLASS flip",
                          False)
            await self.wr(self.portcfg(p), pc(cls, w + 1), f"EN 0 idle: port {p} CLASS back "
                          "with WEIGHT", False)

    async def coherent_bringup(self):
        await self.wr(MODE, F_PROTO.put(0, PROTO["MESI"]), "bring-up PROTO MESI", False)
        for p in range(self.cfg.n_ccp):
            cls = CLASS["RC"] if self.cfg.port_rc(p) else CLASS["MESI"]
            await self.wr(self.portcfg(p), pc(cls, 1), f"bring-up port {p}", False)
        await self.wr(CTRL, F_EN.put(0, 1), "bring-up EN 1", False)

    async def enabled_idle(self):
        await self.coherent_bringup()
        for name in ("MOESI", "MESIF"):
            await self.wr(MODE, F_PROTO.put(0, PROTO[name]), f"EN 1: PROTO {name}", True)
        await self.wr(MODE, F_PROTO.put(0, 3), "EN 1: PROTO 3", True)
        await self.wr(MODE, F_PROTO.put(0, PROTO["MESI"]), "EN 1: PROTO unchanged", False)
        for p in range(self.cfg.n_ccp):
            cls, w = self.cur(p)
            await self.wr(self.portcfg(p), pc(1 - cls, w), f"EN 1: port {p} CLASS", True)
            await self.wr(self.portcfg(p), pc(1 - cls, 3), f"EN 1: port {p} CLASS and WEIGHT",
                          True)
            await self.wr(self.portcfg(p), pc(cls, 5), f"EN 1: port {p} WEIGHT only", False)
            await self.wr(self.portcfg(p), pc(cls, w), f"EN 1: port {p} WEIGHT back", False)

    async def status_busy(self, what):
        self.m.set_idle(False)
        err, val = await self.bus.check_read(STATUS, what)
        return not err and val is not None and F_IDLE.get(val) == 0

    async def busy(self):
        env = self.env
        mem = env.mem[0]
        mem.read_latency = SLOW_READ
        line = 0x1_0008_0000
        task = cocotb.start_soon(env.ccp[0].cache.read(line))
        for _ in range(IDLE_POLLS):
            err, val = await self.bus.read(STATUS)
            if not err and val is not None and F_IDLE.get(val) == 0:
                break
        else:
            self.check(False, "HN_STATUS.IDLE never read 0 with a GetS outstanding")
        self.check(await self.status_busy("GetS outstanding"), "busy window not reached")
        cls0, w0 = self.cur(0)
        await self.wr(MODE, F_PROTO.put(0, PROTO["MOESI"]), "EN 1 busy: PROTO", True)
        await self.wr(self.portcfg(0), pc(1 - cls0, w0), "EN 1 busy: CLASS", True)
        await self.wr(CTRL, 0, "busy: EN 0", False)
        self.check(await self.status_busy("after EN 0"), "home idle right after EN 0")
        await self.wr(MODE, F_PROTO.put(0, PROTO["MOESI"]), "EN 0 busy: PROTO", True)
        await self.wr(self.portcfg(0), pc(1 - cls0, w0), "EN 0 busy: CLASS", True)
        await self.wr(self.portcfg(0), pc(cls0, 7), "EN 0 busy: WEIGHT only", False)
        self.check(await self.status_busy("after the refused writes"),
                   "the home became idle before the refused writes were all made: the "
                   "EN 0 busy case is not shown; raise SLOW_READ")
        await task
        mem.read_latency = 100
        await self.bus.wait_idle(IDLE_POLLS)
        await self.bus.check_read(STATUS, "after the read completed")
        await self.wr(MODE, F_PROTO.put(0, PROTO["MOESI"]), "EN 0 idle again: PROTO", False)
        await self.wr(MODE, F_PROTO.put(0, PROTO["MESI"]), "EN 0 idle again: PROTO back", False)
        await self.wr(self.portcfg(0), pc(1 - cls0, 7), "EN 0 idle again: CLASS", False)
        await self.wr(self.portcfg(0), pc(cls0, w0), "EN 0 idle again: CLASS back", False)
        await self.wr(CTRL, F_EN.put(0, 1), "EN 1 again", False)
        await env.ccp[0].cache.evict(line)
