"""random_mix_shared: random_mix's traffic with shared lines, in every directory mode, with
random backpressure on every coherent-port link (client valid gaps, SNP, RSP and DAT ready)
and on every memory channel.

For each of MESI, MOESI and MESIF (HN_MODE.PROTO, programmed after a reset of the home, the
scoreboard's model started again for the mode), at once and on fresh lines of the mode:

- each port's own lines (ehn_traffic.py, as random_mix: loads, stores, replacements, GetV
  and PutV on the RC port), in sets apart from the shared lines;
- a pool of min(8, SF_WAYS) lines that every port loads, stores and replaces
  (ehn_share_traffic.py: each port stores its own slice of each line), so that lines move
  between owners and sharers through Fwd-GetS, Fwd-GetM and Inv.

Checked: every load against the test's own values (the shadow of the own lines, the slice
values of the shared ones), memory after a final flush of each mode, every message by the
scoreboard, and the home idle at the end of each mode; and in each mode at least one of
every snoop the page's rows can send with the configuration's clients (doc/protocol.rst):
Fwd-GetS (the RC port's GetV of an owned line, GV2 and GV3; with two MESI-class ports GS6
to GS8 too) and Fwd-GetM (the RC port's PutV of an owned line, PV3; GM5 with two MESI-class
ports) always; Inv with two MESI-class ports (GM2), or in MESI and MESIF with an RC port
(GV3 leaves the owner a sharer in S, and the RC port's PutV then invalidates it, PV2). In
MOESI with one MESI-class port no row sends Inv: GV2 keeps the line in O with the owner as
its only holder, so there is no sharer to invalidate (edge-pair).
"""

import cocotb
import pyuvm
from cocotb.triggers import Combine

from dv.env.ehn_bringup import EhnBringup
from dv.env.ehn_defs import D
from dv.tests.top.ehn_base_test import EhnBaseTest
from dv.tests.top.ehn_share_traffic import EhnShareTraffic
from dv.tests.top.ehn_traffic import EhnTraffic

SEED = 1431
MODES = ((D.PROTO_MESI, "MESI"), (D.PROTO_MOESI, "MOESI"), (D.PROTO_MESIF, "MESIF"))
OPS_OWN = 160           # per port and mode, own lines
OPS_SHARED = 160        # per port and mode, shared lines
OWN_REGION = 1 << 32
SHARED_REGION = 0x2_0000_0000
MODE_STRIDE = 0x1000_0000   # fresh lines per mode
SNOOPS = ((D.SNP_FWD_GETS, "Fwd-GetS"), (D.SNP_FWD_GETM, "Fwd-GetM"), (D.SNP_INV, "Inv"))


@pyuvm.test()
class RandomMixShared(EhnBaseTest):
    SEED = SEED

    def configure(self, cfg):
        cfg.backpressure = True
        cfg.proto = MODES[0][0]

    async def body(self):
        for k, (proto, name) in enumerate(MODES):
            if k:
                await self.switch_mode(proto)
            await self.wait_sweep()
            await self.one_mode(k, name)

    async def switch_mode(self, proto):
        sb = self.env.scoreboard
        if sb is not None:
            sb.on_reset(mem_line=self.env.store.line, proto=proto)
        await self.env.reset()
        self.cfg.proto = proto
        for a in self.env.ccp:
            a.cache.proto = proto
        await EhnBringup(self.env).coherent(proto)

    async def one_mode(self, k, name):
        cfg = self.cfg
        n_shared = min(8, cfg.sf_ways)
        seed = cfg.seed + 97 * k
        shared = EhnShareTraffic(self, seed, n_shared,
                                 region=SHARED_REGION + k * MODE_STRIDE)
        own = EhnTraffic(self, seed + 1, lines_per_port=8, set_base=n_shared,
                         region=OWN_REGION + k * MODE_STRIDE)
        t0 = self.env.engine.cycle
        await Combine(cocotb.start_soon(shared.run(OPS_SHARED)),
                      cocotb.start_soon(own.run(OPS_OWN)))
        await Combine(cocotb.start_soon(shared.flush()), cocotb.start_soon(own.flush()))
        await self.drain()
        shared.check_memory()
        own.check_memory()
        snoops = self.env.msg_log.find(link="snp", since=t0)
        counts = {what: sum(1 for m in snoops if m.opcode == op) for op, what in SNOOPS}
        self.logger.info(f"{name}: {shared.summary()}; own lines {own.ops} operations, "
                         f"{own.loads_checked} loads checked; snoops {counts}")
        self.check(shared.loads_checked > 0 and own.loads_checked > 0,
                   f"{name}: no load checked (shared {shared.loads_checked}, own "
                   f"{own.loads_checked})")
        for what in self.snoops_reachable():
            self.check(counts[what] > 0, f"{name}: no {what} on the SNP links")

    def snoops_reachable(self):
        cfg = self.cfg
        n_mesi = sum(1 for p in range(cfg.n_ccp) if not cfg.port_rc(p))
        n_rc = cfg.n_ccp - n_mesi
        kinds = ["Fwd-GetS", "Fwd-GetM"] if n_mesi > 1 or n_rc else []
        if n_mesi > 1 or (n_rc and cfg.proto != D.PROTO_MOESI):
            kinds.append("Inv")
        return kinds
