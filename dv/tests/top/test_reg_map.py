"""reg_map: every register of the map against the register model (doc/registers.rst).

Expected values come from the register model read from the register description
(dv/env/ehn_regmodel.py) and the configuration's parameters. Checks, each access's PSLVERR
and PRDATA against the model (PRDATA 0 for a write and for a refused read):

1. Out of reset, before any write: every register of the description read, the built ones
   with their reset values (HN_CFG_INFO0/1 from the parameters, HN_PORTCFGn.CLASS from
   CCP_RC_MASK, HN_STATUS.IDLE 1); the registers not built yet and HN_PORTCFGn with
   n >= N_CCP answer PSLVERR.
2. Every writable built register with HN_CTRL.EN 0: all ones and all zeros, then every PSTRB
   value 0 to 15 with a random word, each read back (a field bit changes only when its
   byte's strobe is set; bits outside the fields read zero; HN_MODE.PROTO 3 is refused).
   Then 300 random writes (100 in soc-cluster) over all of them, HN_CTRL included, so that
   PROTO and CLASS changes meet EN = 1 at random (refused) and EN = 0 (taken); each read
   back.
3. Every word of the 4 KiB window not in the map read and written (all ones; in
   soc-cluster every word below 0x200 and every 16th word above), every register's
   offset + 1, 2 and 3 read and written, every read-only register written, every
   register not built and HN_PORTCFGn with n >= N_CCP written: PSLVERR each; then the whole
   map read back unchanged.
4. HN_FLT_STATUS write-one-to-clear: after the coherent bring-up (through the model), writes
   of ones while no bit is set leave it zero; a memory read answered with SLVERR sets bit
   MEM_RESP (HN_FLT_EN all); a write of 0, a write of the bit with its byte's strobe clear,
   and a write of every other bit leave it set; a write of the bit with its strobe clears it.
"""

import random

import pyuvm

from dv.env.ehn_defs import D
from dv.env.ehn_regbus import RegBus
from dv.env.ehn_regmodel import MAP, NOT_BUILT, WINDOW, WORD
from dv.tests.top.ehn_base_test import EhnBaseTest

SEED = 2720
# By configuration: soc-cluster simulates about 30 times slower per cycle than edge-pair and
# every APB access takes about 35 core cycles, so there the random writes are fewer and the
# window sweep takes every word up to SWEEP_DENSE_END and every 16th word above it.
RANDOM_WRITES = {"edge-pair": 300, "soc-cluster": 100}
SWEEP_STRIDE = {"edge-pair": 1, "soc-cluster": 16}
SWEEP_DENSE_END = 0x200         # the map, the HN_PORTCFG array and the words after it


@pyuvm.test()
class RegMap(EhnBaseTest):
    SEED = SEED

    async def bringup(self):
        pass

    async def body(self):
        self.rng = random.Random(self.cfg.seed)
        self.bus = RegBus(self.env)
        await self.bus.check_map("reset value")
        await self.strobes()
        await self.random_writes()
        await self.unmapped()
        await self.w1c()
        self.logger.info(f"reg_map: {self.bus.checks} accesses checked against the model")

    def writable(self):
        return [r for r in self.bus.mirror.live_regs() if r.writable]

    async def strobes(self):
        bus = self.bus
        for reg in self.writable():
            if reg.name == "HN_CTRL":
                continue                    # EN stays 0 so that PROTO and CLASS are free
            for data in (0xFFFF_FFFF, 0):
                await bus.check_write(reg.offset, data, 0xF, "all ones / zeros")
                await bus.check_read(reg.offset, "after all ones / zeros")
            for strb in range(16):
                data = self.rng.getrandbits(32)
                await bus.check_write(reg.offset, data, strb, "strobe sweep")
                await bus.check_read(reg.offset, f"after a write with PSTRB {strb:#x}")
        await bus.check_map("after the strobe sweep")

    async def random_writes(self):
        bus = self.bus
        regs = self.writable()
        for _ in range(RANDOM_WRITES.get(self.cfg.name, min(RANDOM_WRITES.values()))):
            reg = self.rng.choice(regs)
            strb = self.rng.choice((0xF, 0xF, self.rng.randrange(16)))
            await bus.check_write(reg.offset, self.rng.getrandbits(32), strb, "random")
            await bus.check_read(reg.offset, "after a random write")
        await bus.check_write(MAP.addr("HN_CTRL"), 0, 0xF, "EN off")
        await bus.check_map("after the random writes")

    async def unmapped(self):
        bus = self.bus
        mirror = bus.mirror
        stride = WORD * SWEEP_STRIDE.get(self.cfg.name, max(SWEEP_STRIDE.values()))
        addrs = list(range(0, SWEEP_DENSE_END, WORD)) + list(range(SWEEP_DENSE_END, WINDOW,
                                                                    stride))
        for addr in addrs:
            if mirror.lookup(addr) is None:
                await bus.check_read(addr, "not in the map")
                await bus.check_write(addr, 0xFFFF_FFFF, 0xF, "not in the map")
        for reg in MAP.regs.values():
            for off in range(1, WORD):
                await bus.check_read(reg.offset + off, "misaligned")
                await bus.check_write(reg.offset + off, 0xFFFF_FFFF, 0xF, "misaligned")
            if not reg.writable or not mirror.built(reg):
                await bus.check_write(reg.offset, 0xFFFF_FFFF, 0xF, "read-only or not built")
                await bus.check_write(reg.offset, 0, 0xF, "read-only or not built")
        checked = sum(1 for r in MAP.regs.values() if r.name in NOT_BUILT)
        self.logger.info(f"unmapped: {checked} registers not built; {len(addrs)} words of "
                         f"the window swept")
        await bus.check_map("after the refused accesses")

    async def w1c(self):
        bus = self.bus
        env = self.env
        mirror = bus.mirror
        status = MAP.addr("HN_FLT_STATUS")
        bit = 1 << MAP.enum("ehn_flt_src_e")["MEM_RESP"]
        src_mask = MAP.field("HN_FLT_STATUS", "SRC").mask
        for strb in (0xF, 0x1, 0x2):
            await bus.check_write(status, 0xFFFF_FFFF, strb, "W1C with no bit set")
            await bus.check_read(status, "W1C with no bit set")
        # the coherent bring-up in MESI, through the model
        proto = MAP.field("HN_MODE", "PROTO")
        await bus.check_write(MAP.addr("HN_MODE"), proto.put(0, MAP.enum("ehn_proto_e")["MESI"]))
        cls_f = MAP.field("HN_PORTCFG0", "CLASS")
        w_f = MAP.field("HN_PORTCFG0", "WEIGHT")
        rc = MAP.enum("ehn_class_e")
        for p in range(self.cfg.n_ccp):
            cls = rc["RC"] if self.cfg.port_rc(p) else rc["MESI"]
            await bus.check_write(MAP.addr(f"HN_PORTCFG{p}"), w_f.put(cls_f.put(0, cls), 1))
        await bus.check_write(MAP.addr("HN_FLT_EN"), MAP.field("HN_FLT_EN", "SRC").mask)
        # The random writes may have left an injection armed (HN_ERRINJ) or a port isolated
        # (HN_ISO: released by HN_ISO_CLR, the isolation sweep having ended, which check_write
        # waits for); an armed injection is applied by the next lookup or message and an
        # isolated port's requests are answered RSPH_ERR (doc/units/safety.rst), which would
        # add to the single MEM_RESP this part checks, so neither is left for the traffic.
        await bus.check_write(MAP.addr("HN_ERRINJ"), 0, 0xF, "no injection during traffic")
        await bus.check_write(MAP.addr("HN_ISO_CLR"), (1 << self.cfg.n_ccp) - 1, 0xF,
                              "no port isolated during traffic")
        await bus.check_write(MAP.addr("HN_CTRL"), MAP.field("HN_CTRL", "EN").put(0, 1))
        line = 0x1_0007_0000
        for m in env.mem:
            m.inject_error(line, line + 64, D.AXI_RESP_SLVERR)
        cache = env.ccp[0].cache
        _, poison = await cache.read(line)
        self.check(poison, f"read of {line:#x} answered SLVERR: DATA not poisoned")
        await self.cycles(20)
        # The read's two beats both answer SLVERR: two MEM_RESP events (doc/units/
        # memory_interface.rst, fault events: one per R beat with an error response), so the
        # first is logged and the second sets HN_FLT_OVF. An R event's record has TRK = the
        # RID's tracker entry and ADDR = that entry's line, and no port (doc/units/safety.rst,
        # Fault sources and classes): the only request in flight takes entry 0.
        mirror.hw_fault(MAP.enum("ehn_flt_src_e")["MEM_RESP"], events=2, trk=0, addr=line)
        await bus.check_read(status, "after a memory read error")
        keep = [(0, 0xF, "write of 0"), (bit, 0xF & ~0x1, "the bit without its strobe"),
                (src_mask & ~bit, 0xF, "every other bit")]
        for data, strb, what in keep:
            await bus.check_write(status, data, strb, what)
            await bus.check_read(status, f"after {what}")
        await bus.check_write(status, bit, 0x1, "the bit with its strobe")
        await bus.check_read(status, "after the clearing write")
        await cache.evict(line)
        await bus.wait_idle()
        await bus.check_map("end")
