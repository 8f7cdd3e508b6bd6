"""Directed race tests of doc/coherent_port.rst (flows "Write-back crossing a forward" and
"Upgrade with an earlier invalidation"), written once and run per directory mode by the
test files that subclass them.

Timing is arranged with backpressure on the owner's links, as the flows show, and every
hold is released after a fixed number of cycles (the client may stall the home's links
only for a bounded time and never waits for its own requests):

- snp hold: the owner's SNP ready is held low; the other client's request is sent; once the
  snoop is valid at the owner (held), the owner sends its own request (PutM, or GetM for the
  upgrade) and HOLD cycles later SNP ready is released. The owner's request handshake thus
  comes before the snoop's handshake at the same port.
- wr hold (write-back only): the owner sends PutM with its WR_DATA held back, so the PutM
  waits in its port's request queue (a request with data is admitted only with its data);
  the other client's request is sent and serialized first; HOLD cycles later the WR_DATA
  goes. The forward reaches the owner while its PutM is outstanding.

Each test then checks from the messages seen (dv/env/ehn_msg_log.py) that the race really
happened, and fails when it did not: a test that does not reach its race fails. Values are
checked against the test's own stores, memory after a final flush, everything else by the
scoreboard (the stale Put's data must not reach memory: the model's ST3 row).

The requester: in soc-cluster a second MESI-class port (GetM by a store); in edge-pair the
RC port, whose PutV (release of a store to a V copy taken before the owner's GetM) sends
Fwd-GetM to the owner (row PV3) or Inv to a sharer (row PV2).
"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.tests.top.ehn_base_test import EhnBaseTest

HOLD = 40               # cycles a hold lasts after the event that starts its count
WAIT_LIMIT = 400        # cycles to wait for a snoop or handshake before failing


class EhnRaceBase(EhnBaseTest):
    PROTO = D.PROTO_MESI

    def configure(self, cfg):
        cfg.proto = self.PROTO

    # -- helpers ------------------------------------------------------------------------
    @property
    def log(self):
        return self.env.msg_log

    def mesi_ports(self):
        return [p for p in range(self.cfg.n_ccp) if not self.cfg.port_rc(p)]

    def rc_ports(self):
        return [p for p in range(self.cfg.n_ccp) if self.cfg.port_rc(p)]

    async def wait_valid(self, port, link, what):
        """Cycle at which <link>_valid of a port is first high, or None after WAIT_LIMIT."""
        sig = getattr(self.env.dut.g_ccp[port], f"{link}_valid")
        for _ in range(WAIT_LIMIT):
            await RisingEdge(self.env.dut.clk)
            if int(sig.value):
                return self.env.engine.cycle
        self.check(False, f"{what}: no {link} valid at port {port} within {WAIT_LIMIT} "
                          f"cycles")
        return None

    async def wait_msg(self, what, **kw):
        for _ in range(WAIT_LIMIT):
            m = self.log.first(**kw)
            if m is not None:
                return m
            await RisingEdge(self.env.dut.clk)
        self.check(False, f"{what}: not seen within {WAIT_LIMIT} cycles ({kw})")
        return None

    def expect_order(self, first, second, text):
        """first and second are messages (or None); first must come strictly earlier."""
        ok = first is not None and second is not None and first.cycle < second.cycle
        self.check(ok, f"race not reached: {text}: "
                       f"{self.log.text(first) if first else 'missing'} then "
                       f"{self.log.text(second) if second else 'missing'}")
        return ok

    def row_count(self, name):
        sb = self.env.scoreboard
        if sb is None or sb.model is None:
            self.check(False, "no scoreboard model to read the rows applied from")
            return 0
        return sb.model.stats[f"row.{name}"]

    def check_line(self, port, line, exp, what):
        got = self.env.ccp[port].cache.line_data(line)
        self.check(got == bytes(exp), f"{what}: port {port} holds "
                                      f"{got.hex() if got else None}, expected "
                                      f"{bytes(exp).hex()}")

    async def check_memory(self, line, exp, what):
        await self.cycles(max(m.write_latency for m in self.env.mem) + 50)
        got = self.env.store.line(line)
        self.check(got == bytes(exp), f"{what}: memory line {line:#x} holds {got.hex()}, "
                                      f"expected {bytes(exp).hex()}")

    def pattern(self, line):
        return bytearray(line_pattern(self.cfg.seed, line))


class PutmFwdGetmRace(EhnRaceBase):
    """A PutM crossing a Fwd-GetM: the stale Put acknowledged, the data taken from the
    forward (doc/coherent_port.rst, "Write-back crossing a forward"; rows GM5 or PV3, ST3)."""

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        for k, variant in enumerate(("snp_hold", "wr_hold")):
            await self.one(0x3_0000_0000 + k * 0x40, variant)

    async def one(self, line, variant):
        owner = self.mesi_ports()[0]
        others = self.mesi_ports()[1:]
        req_port = others[-1] if others else self.rc_ports()[0]
        rc = self.env.ccp[req_port].cache.rc
        oc = self.env.ccp[owner].cache
        rcache = self.env.ccp[req_port].cache
        exp = self.pattern(line)
        if rc:
            await rcache.read(line)          # V copy before the owner's GetM (GV1)
        a_bytes = bytes((0xA0 + i) & 0xFF for i in range(16))
        await oc.write(line + 8, a_bytes)    # owner: GetM (GM1), store, M
        exp[8:24] = a_bytes
        await self.cycles(40)                # home idle
        st3_before = self.row_count("ST3")
        since = self.env.engine.cycle
        b_bytes = bytes((0xB0 + i) & 0xFF for i in range(8))
        drv = self.env.ccp[owner].driver

        async def requester():
            if rc:
                await rcache.write(line + 40, b_bytes)   # store to the V copy
                await rcache.release()                   # PutV: Fwd-GetM to the owner
            else:
                await rcache.write(line + 40, b_bytes)   # GetM: Fwd-GetM to the owner

        if variant == "snp_hold":
            drv.hold_ready("snp", True)
            rtask = cocotb.start_soon(requester())
            seen = await self.wait_valid(owner, "snp", f"{variant}: Fwd-GetM at the owner")
            ptask = cocotb.start_soon(oc.evict(line))   # PutM while the forward waits
            await self.cycles(HOLD)
            drv.hold_ready("snp", False)
        else:
            drv.hold_wr_data(True)
            ptask = cocotb.start_soon(oc.evict(line))   # PutM, WR_DATA held back
            put = await self.wait_msg(f"{variant}: PutM REQ", port=owner, link="req",
                                      opcode=D.REQ_PUTM, since=since)
            rtask = cocotb.start_soon(requester())
            seen = put
            await self.cycles(HOLD)
            drv.hold_wr_data(False)
        await rtask
        await ptask
        exp[40:48] = b_bytes
        if seen is None:
            return
        # -- the race, from the messages seen -------------------------------------------
        put = self.log.first(port=owner, link="req", opcode=D.REQ_PUTM, since=since)
        fwd = self.log.first(port=owner, link="snp", opcode=D.SNP_FWD_GETM, since=since)
        ack = self.log.first(port=owner, link="hrsp", opcode=D.RSPH_PUT_ACK, since=since)
        ans = self.log.first(port=owner, link="cdat", opcode=D.DATC_SNP_DIRTY, since=since)
        what = f"{variant} line {line:#x}"
        self.expect_order(put, fwd, f"{what}: the owner's PutM REQ before the Fwd-GetM")
        self.expect_order(fwd, ack, f"{what}: the Fwd-GetM before the PUT_ACK")
        self.check(ans is not None and fwd is not None and ans.hid == fwd.hid,
                   f"race not reached: {what}: no SNP_DIRTY answering the Fwd-GetM")
        if variant == "wr_hold":
            req = self.log.first(port=req_port, link="req", since=since)
            self.expect_order(put, req, f"{what}: the PutM REQ before the requester's "
                                        f"request")
            wr = self.log.first(port=owner, link="cdat", opcode=D.DATC_WR_DATA, since=since)
            self.expect_order(fwd, wr, f"{what}: the Fwd-GetM before the PutM's WR_DATA")
        if not rc:
            data = self.log.first(port=req_port, link="hdat", since=since)
            self.check(data is not None and fwd is not None and data.hid == fwd.hid,
                       f"{what}: the requester's DATA does not belong to the Fwd-GetM")
        self.check(self.row_count("ST3") > st3_before,
                   f"race not reached: {what}: the reference model applied no stale Put "
                   f"(row ST3) for the PutM")
        self.check(oc.line_state(line) == "I", f"{what}: owner in {oc.line_state(line)}")
        # -- values: the requester's copy (GetM) and memory after it gives the line up ----
        if not rc:
            self.check_line(req_port, line, exp, f"{what}: requester after its store")
            await rcache.evict(line)
        await self.check_memory(line, exp, what)


class InvUpgradeRace(EhnRaceBase):
    """Inv arriving before data on an S-to-M upgrade: the GetM continues as from I and gets
    the whole line (doc/coherent_port.rst, "Upgrade with an earlier invalidation")."""

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        await self.one(0x3_1000_0000)

    async def setup_sharers(self, line):
        """Two holders of the line, one of them (the upgrader) in S. -> (upgrader, other)."""
        mesi = self.mesi_ports()
        if len(mesi) >= 2:
            x, y = mesi[0], mesi[-1]
            await self.env.ccp[x].cache.read(line)        # E (GS1)
            await self.env.ccp[y].cache.read(line)        # GS6, GS7 or GS8
            for c, o in ((x, y), (y, x)):
                if self.env.ccp[c].cache.line_state(line) == "S":
                    return c, o
            self.check(False, f"no holder in S after two reads: "
                              f"{[self.env.ccp[p].cache.line_state(line) for p in (x, y)]}")
            return None, None
        c, o = mesi[0], self.rc_ports()[0]
        await self.env.ccp[c].cache.read(line)            # E (GS1)
        await self.env.ccp[o].cache.read(line)            # GetV: Fwd-GetS, E to S (GV3)
        if not self.check(self.env.ccp[c].cache.line_state(line) == "S",
                          f"port {c} in {self.env.ccp[c].cache.line_state(line)} after "
                          f"the RC port's GetV, expected S (the race needs it)"):
            return None, None
        return c, o

    async def one(self, line):
        exp = self.pattern(line)
        up, other = await self.setup_sharers(line)
        if up is None:
            return
        await self.cycles(40)
        ucache = self.env.ccp[up].cache
        ocache = self.env.ccp[other].cache
        since = self.env.engine.cycle
        d_bytes = bytes((0xD0 + i) & 0xFF for i in range(8))
        c_bytes = bytes((0xC0 + i) & 0xFF for i in range(8))

        async def other_store():
            await ocache.write(line + 16, d_bytes)   # GetM (GM2, GM3, GM6) or V store
            if ocache.rc:
                await ocache.release()                 # PutV: Inv to the sharer (PV2)

        drv = self.env.ccp[up].driver
        drv.hold_ready("snp", True)
        otask = cocotb.start_soon(other_store())
        seen = await self.wait_valid(up, "snp", "Inv at the upgrader")
        utask = cocotb.start_soon(ucache.write(line + 48, c_bytes))   # GetM from S
        await self.cycles(HOLD)
        drv.hold_ready("snp", False)
        await otask
        await utask
        exp[16:24] = d_bytes
        exp[48:56] = c_bytes
        if seen is None:
            return
        what = f"upgrade line {line:#x} port {up}"
        getm = self.log.first(port=up, link="req", opcode=D.REQ_GETM, since=since)
        inv = self.log.first(port=up, link="snp", opcode=D.SNP_INV, since=since)
        data = self.log.first(port=up, link="hdat", since=since)
        grant = self.log.first(port=up, link="hrsp", opcode=D.RSPH_GRANT, since=since)
        self.expect_order(getm, inv, f"{what}: the upgrader's GetM before the Inv")
        self.expect_order(inv, data, f"{what}: the Inv before the upgrader's DATA")
        self.check(grant is None, f"{what}: GRANT after the line was invalidated")
        self.check(data is None or inv is None or data.hid != inv.hid,
                   f"{what}: the Inv belongs to the upgrader's own transaction")
        self.check(data is not None and data.grant == D.GRANT_M,
                   f"{what}: DATA with grant M expected, got "
                   f"{data.grant if data else 'none'}")
        self.check(ucache.grant_cover.get(("DATA after Inv", D.GRANT_M), 0) > 0,
                   f"race not reached: {what}: the client saw no Inv while its GetM was "
                   f"outstanding")
        self.check(ucache.line_state(line) == "M", f"{what}: upgrader in "
                                                   f"{ucache.line_state(line)}")
        self.check_line(up, line, exp, f"{what}: upgrader after its store")
        await ucache.evict(line)
        await ocache.evict(line)
        await self.check_memory(line, exp, what)
