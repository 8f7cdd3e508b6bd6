"""Snoop-filter back-invalidation racing a new request from the evicted sharer
(requirements, corner cases; doc/protocol.rst, Back-invalidation and its race table),
written once and run per directory mode by the test files that subclass it.

Each variant uses a fresh snoop-filter set (set index: the low log2(SF_SETS) bits of the
line address, doc/units/snoop_filter.rst). The first MESI-class port E takes SF_WAYS lines
L0, L1, ... of the set one at a time (GetS misses, rule GS1; each fills the lowest empty way
and touches the tree PLRU). For the sharing variants another client reads L0 right after E
took it (soc-cluster: a second MESI-class port's GetS, rows GS6, GS7 or GS8 by mode;
edge-pair: the RC port's GetV, rows GV2 or GV3), so E holds L0 in S (or O in MOESI, or S
beside an F). By the page's PLRU rule (only updates touch the tree, each pointing every node
on its path away from the way) the victim of the next miss is then L0's way, way 0; the test
computes it with that rule and fails if the back-invalidation snoops another line. The
trigger is E's read of one more line of the set: the miss finds the set full and evicts L0.

Timings of E's new request R for L0 against the back-invalidation snoop (Inv, or the recall
Fwd-GetM when E owns the line), each checked from the messages seen:

- before: R (a store: GetM upgrade from S or O) is sent TRIGGER_GAP cycles after the
  trigger's REQ handshake, so R's REQ handshake comes before the snoop is sent (R's lookup
  is more than two cycles behind the trigger's, so L0 stays the victim);
- flight_upgrade: E's SNP ready is held low before the trigger; once the snoop is valid at
  E, R (a store: GetM from S or O) is sent; HOLD cycles later SNP ready is released. The
  client answers the snoop with R outstanding (SM_AD to IM_AD); R waits behind the EVICT
  and meets GM1 (DATA M with the whole line);
- flight_put: as flight_upgrade, E holding L0 in M (a store after its GetS; no sharing) and R
  its replacement PutM: the recall is answered SNP_DIRTY from M, the PutM meets ST3 (data
  dropped, memory holds the recalled line);
- after: no hold; once E has answered the snoop, R (a load: GetS from I) is sent; it meets
  GS1.

Expected values: the test's own stores over the initial pattern; after each variant the line
is read by another client and compared, and memory is compared after every holder gives the
set's lines up. The scoreboard checks every grant, snoop and memory write (the EVICT rows of
the reference model) as in every test; the rows a variant must reach are checked from its
counts.
"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.tests.top.ehn_race import HOLD, WAIT_LIMIT, EhnRaceBase

LINE = 64
REGION = 0x5_0000_0000
TRIGGER_GAP = 6
VARIANTS = ("before", "flight_upgrade", "flight_put", "after")
FIRST_SET = 5
SET_STRIDE = 8


def plru_victim_after(touches, ways):
    """Tree PLRU (doc/units/snoop_filter.rst, PLRU): node bits in heap order, node n has
    children 2n+1 and 2n+2, bit 0 points at the lower half; a touch points every node on the
    path away from the way; the victim is the leaf the bits lead to. Starts from all zero
    (the reset sweep writes the field 0)."""
    bits = [0] * (ways - 1)
    for way in touches:
        node, lo, hi = 0, 0, ways
        while hi - lo > 1:
            mid = (lo + hi) // 2
            upper = way >= mid
            bits[node] = 0 if upper else 1
            node = 2 * node + (2 if upper else 1)
            lo, hi = (mid, hi) if upper else (lo, mid)
    node, lo, hi = 0, 0, ways
    while hi - lo > 1:
        mid = (lo + hi) // 2
        upper = bits[node] == 1
        node = 2 * node + (2 if upper else 1)
        lo, hi = (mid, hi) if upper else (lo, mid)
    return lo


async def fill_set_l0_victim(test, ec, lines, sharer, put_data, what):
    """Fill a set so that L0 (lines[0], way 0) is the PLRU victim of the next miss, the
    last of lines left out as that miss: L0 read by ec's port, then its sharer's read of L0,
    or with put_data ec's store of put_data at byte 16 of L0 instead (E to M: silent, no
    update), then the other ways in order; checks the page's PLRU rule (plru_victim_after)
    and returns L0's expected line (test.pattern with the store)."""
    l0 = lines[0]
    exp = test.pattern(l0)
    touches = [0]
    await ec.read(l0)
    if put_data is not None:
        await ec.write(l0 + 16, put_data)
        exp[16:32] = put_data
    elif sharer is not None:
        await test.env.ccp[sharer].cache.read(l0)
        touches.append(0)
    for w, line in enumerate(lines[1:-1], start=1):
        await ec.read(line)
        touches.append(w)
    victim = plru_victim_after(touches, test.cfg.sf_ways)
    test.check(victim == 0, f"{what}: the page's PLRU rule gives victim way {victim}, "
                            f"not L0's way 0 (test construction)")
    return exp


class EvictRace(EhnRaceBase):
    """The back-invalidation race; PROTO is set by each test file."""

    def vic_base(self):
        depth = self.cfg.trk_depth
        return depth - max(2, depth // 32)

    def set_lines(self, s, n):
        cfg = self.cfg
        return [REGION + ((t + 1) * cfg.sf_sets + s) * LINE for t in range(n)]

    async def body(self):
        await self.wait_sweep()
        await self.cycles(20)
        for k, variant in enumerate(VARIANTS):
            s = (FIRST_SET + k * SET_STRIDE) % self.cfg.sf_sets
            await self.one(s, variant)
        self.logger.info(f"rows: EV1 {self.row_count('EV1')}, EV2 {self.row_count('EV2')}, "
                         f"EV3 {self.row_count('EV3')}, ST3 {self.row_count('ST3')}, GM1 "
                         f"{self.row_count('GM1')}")

    def victim_snoop(self, port, line, since):
        for m in self.log.find(port=port, link="snp", since=since):
            if m.addr == line and m.hid >= self.vic_base():
                return m
        return None

    async def wait_victim_valid(self, port, line):
        """Cycle at which a victim entry's snoop for line is valid at port (held or not)."""
        g = self.env.dut.g_ccp[port]
        for _ in range(WAIT_LIMIT):
            await RisingEdge(self.env.dut.clk)
            if int(g.snp_valid.value) and int(g.snp_addr.value) == line \
                    and int(g.snp_hid.value) >= self.vic_base():
                return self.env.engine.cycle
        self.check(False, f"race not reached: no back-invalidation snoop for line {line:#x} "
                          f"valid at port {port} within {WAIT_LIMIT} cycles")
        return None

    async def one(self, s, variant):
        cfg = self.cfg
        mesi = self.mesi_ports()
        e = mesi[0]
        sharer = mesi[1] if len(mesi) > 1 else (self.rc_ports() or [None])[0]
        ec = self.env.ccp[e].cache
        drv = self.env.ccp[e].driver
        lines = self.set_lines(s, cfg.sf_ways + 1)
        l0, trigger = lines[0], lines[-1]
        put = bytes((0xC0 + i) & 0xFF for i in range(16)) if variant == "flight_put" else None
        exp = await fill_set_l0_victim(self, ec, lines, sharer, put, f"set {s}")
        st0 = ec.line_state(l0)
        await self.cycles(30)
        since = self.env.engine.cycle
        st3, gm1, gs1 = self.row_count("ST3"), self.row_count("GM1"), self.row_count("GS1")
        r_data = bytes((0xD0 + i) & 0xFF for i in range(8))
        r_task = None
        if variant.startswith("flight"):
            drv.hold_ready("snp", True)
        trig = cocotb.start_soon(ec.read(trigger))
        if variant == "before":
            m = await self.wait_msg("trigger REQ", port=e, link="req", addr=trigger,
                                    since=since)
            if m is not None:
                await self.cycles(TRIGGER_GAP)
            r_task = cocotb.start_soon(ec.write(l0 + 40, r_data))
            exp[40:48] = r_data
        elif variant.startswith("flight"):
            valid_at = await self.wait_victim_valid(e, l0)
            if variant == "flight_upgrade":
                r_task = cocotb.start_soon(ec.write(l0 + 40, r_data))
                exp[40:48] = r_data
            else:
                r_task = cocotb.start_soon(ec.evict(l0))
            await self.wait_msg("R's REQ", port=e, link="req", addr=l0, since=since)
            await self.cycles(HOLD)
            drv.hold_ready("snp", False)
        await trig
        if variant == "after":
            sn = await self.wait_msg("back-invalidation snoop", port=e, link="snp", addr=l0,
                                     since=since)
            ans = None
            if sn is not None:
                for _ in range(WAIT_LIMIT):
                    ans = (self.log.first(port=e, link="crsp", hid=sn.hid, since=sn.cycle)
                           or self.log.first(port=e, link="cdat", hid=sn.hid, since=sn.cycle))
                    if ans is not None:
                        break
                    await RisingEdge(self.env.dut.clk)
            r_task = cocotb.start_soon(ec.read(l0))
        if r_task is not None:
            await r_task
        # what the messages show
        sn = self.victim_snoop(e, l0, since)
        req = self.log.first(port=e, link="req", addr=l0, since=since)
        self.check(sn is not None, f"race not reached ({variant}, set {s}, L0 in {st0}): no "
                                   f"back-invalidation snoop of L0 {l0:#x} at port {e}")
        if variant == "before":
            self.expect_order(req, sn, "before: R's REQ before the back-invalidation snoop")
        elif variant.startswith("flight"):
            ok = valid_at is not None and req is not None and sn is not None \
                and valid_at <= req.cycle < sn.cycle
            self.check(ok, f"race not reached ({variant}): snoop valid at {valid_at}, R's REQ "
                           f"{req.cycle if req else None}, snoop taken "
                           f"{sn.cycle if sn else None}")
            if variant == "flight_upgrade":
                self.check(self.row_count("GM1") > gm1, "flight_upgrade: R did not meet GM1")
            else:
                self.check(self.row_count("ST3") > st3, "flight_put: the PutM did not meet ST3")
        else:
            self.expect_order(ans, req, "after: E's answer before R's REQ")
            self.check(self.row_count("GS1") > gs1, "after: R did not meet GS1")
        self.logger.info(f"{variant}: set {s}, L0 {l0:#x} in {st0}, snoop "
                         f"{self.log.text(sn) if sn else None}, R "
                         f"{self.log.text(req) if req else None}")
        # the line's value from another client, then every line given up and memory
        reader = sharer if sharer is not None else e
        if reader != e:
            rcache = self.env.ccp[reader].cache
            if rcache.rc:
                await rcache.acquire()      # drop the V copy taken at the fill
            data, _ = await rcache.read(l0)
            self.check(data == bytes(exp), f"{variant}: port {reader} read {data.hex()}, "
                                           f"expected {bytes(exp).hex()}")
        for p in range(cfg.n_ccp):
            for line in lines:
                await self.env.ccp[p].cache.evict(line)
        await self.check_memory(l0, exp, f"{variant}: L0 after every holder gave it up")
