"""The eviction races of doc/protocol.rst (Back-invalidation, Races, and Full-rate eviction,
item 6: the same rows with the victim entry in place of the EVICT) at every crossing cycle: the
evicted holder's own request is sent at each delay of a sweep, so that it lands before the
eviction's lookup, inside the busy-way window, while the Inv or recall is in flight and after
the holder's answer. Written once and run per directory mode by the test files that subclass
it (the single-timing version with held snoops is ehn_evict_race.py).

Set up per point (kind, delay), in a set whose ways are all empty (each point gives every line
it used up before the next one starts; sets are reused in turn, every line is new): the first
MESI-class port E takes SF_WAYS lines L0, L1, ... of the set one at a time (GetS misses, each
into the lowest empty way); for the kinds with a sharer another client reads L0 right after E
took it (soc-cluster: the second MESI-class port's GetS; edge-pair: the RC port's GetV), so E
holds L0 in S (O in MOESI, S beside an F in MESIF); for "putm" E stores to L0 instead (M). Every
way is touched in that order, so the tree PLRU (doc/units/snoop_filter.rst, PLRU) leads to
L0's way 0 whatever its bits were before (ehn_evict_race.plru_victim_after). The trigger is
E's read of one more line of the set: the miss finds the set full and evicts L0, sending Inv
(or the recall Fwd-GetM for E's M or O copy) to E.

Kinds (the request R of E for L0) and the delay swept, every cycle from 0: for putm, puts
and upgrade until AFTER_RUN (3) points in a row are "after" (below), so that the sweep ends
past the crossing window whatever the configuration's latencies (at most MAX_DELAY, 40, a
sweep that reaches it fails); for gets 0 to GETS_DELAYS - 1 (7):

- putm: E holds L0 in M; R is its PutM, sent `delay` cycles after the trigger's REQ handshake;
- puts: E holds L0 in S (O in MOESI); R is its PutS (PutO), as for putm;
- upgrade: E holds L0 in S (O in MOESI); R is a store (GetM upgrade), as for putm;
- gets: E holds L0 in S (O in MOESI); R is a load sent `delay` cycles after E's answer to the
  eviction's snoop (the GetS from I right after its INV_ACK). Where the sharer is a second
  MESI-class port, its SNP ready is held HOLD cycles from the trigger, so its Inv is still in
  flight when R is sent.

Each point is classified from the messages seen (dv/env/ehn_msg_log.py): "other" (the
eviction chose another way: R's lookup closely behind the trigger's excludes L0, rule 1 of
Back-invalidation); "first" (R was answered before the eviction's snoop reached E, or no
snoop of L0 reached E: e.g. a Put that emptied the way first); "crossing" (R's REQ handshake
before E's answer to the snoop of L0; for gets, before the last answer of the eviction's
snoops); "after" (R's REQ after the answer, or no R: E was already in I). Checked per class,
from the reference model's rows: a crossing Put meets ST3 (PUT_ACK, data dropped, memory
holds the recalled line); a crossing upgrade meets GM1 (DATA M with the whole line); every
gets point's GetS meets GS1. Each of putm, puts and upgrade must have at least one
"crossing" point (the race is reached). gets: where the sharer is MESI-class (soc-cluster)
every point must be "crossing" (the GetS sent while the other holder's Inv is in flight);
where it is the RC port (edge-pair: no second tracked holder, so that window cannot be made)
every point must be "after" (the GetS from I sent 0 to 7 cycles after E's INV_ACK, while or
after the victim entry frees).

Values at every point: the test's own stores over the initial pattern; after the point
another client reads L0 and compares it, every holder gives up every line of the set, and
memory is compared with the expected L0. The scoreboard checks every grant, snoop and memory
write as in every test (SWMR, data value, the EVICT rows).

Memory reads take READ_LATENCY (20) cycles here, so that a point costs a few hundred cycles
(edge-pair about 380). Edge-pair: about 55 points, about 21,000 cycles per mode; soc-cluster
by estimate about 55 points of about 800 cycles (16 ways filled one line at a time), about
45,000 cycles per mode (not run).
"""

import cocotb
from cocotb.triggers import Combine, RisingEdge

from dv.env.ehn_defs import D
from dv.tests.top.ehn_evict_race import fill_set_l0_victim
from dv.tests.top.ehn_race import WAIT_LIMIT, EhnRaceBase

LINE = 64
REGION = 0x5_8000_0000
KINDS = ("putm", "puts", "upgrade", "gets")
MAX_DELAY = 40
AFTER_RUN = 3
GETS_DELAYS = 8
READ_LATENCY = 20
HOLD = 40
FIRST_SET = 3
SET_STRIDE = 5


class EvictSweep(EhnRaceBase):
    """The eviction races swept over the crossing cycle; PROTO is set by each test file."""

    async def body(self):
        await self.wait_sweep()
        for m in self.env.mem:
            m.set_read_timing(latency=READ_LATENCY)
        await self.cycles(20)
        self.classes = {k: {} for k in KINDS}
        point = 0
        for kind in KINDS:
            delay = 0
            after_run = 0
            limit = GETS_DELAYS if kind == "gets" else MAX_DELAY
            while delay < limit and (kind == "gets" or after_run < AFTER_RUN):
                s = (FIRST_SET + point * SET_STRIDE) % self.cfg.sf_sets
                cls = await self.one(kind, delay, s, point)
                self.classes[kind].setdefault(cls, []).append(delay)
                after_run = after_run + 1 if cls == "after" else 0
                point += 1
                delay += 1
            if kind != "gets":
                self.check(after_run >= AFTER_RUN,
                           f"{kind}: the sweep reached delay {MAX_DELAY - 1} without "
                           f"{AFTER_RUN} points in a row after the snoop's answer: the "
                           f"crossing window was not swept to its end")
        sharer = self.mesi_sharer()
        for kind in KINDS:
            self.logger.info(f"{kind}: delays per class {self.classes[kind]}")
            if kind == "gets" and sharer is None:
                bad = {c: d for c, d in self.classes[kind].items() if c != "after"}
                self.check(not bad, f"gets: the GetS was not sent after E's INV_ACK at "
                                    f"delays {bad}")
                continue
            self.check("crossing" in self.classes[kind],
                       f"race not reached: {kind}: no delay of the sweep put R across the "
                       f"eviction's snoop ({self.classes[kind]})")
        if sharer is not None:
            bad = {c: d for c, d in self.classes["gets"].items() if c != "crossing"}
            self.check(not bad, f"race not reached: gets: the GetS was not sent while the "
                                f"other sharer's Inv was in flight at delays {bad}")

    def mesi_sharer(self):
        mesi = self.mesi_ports()
        return mesi[1] if len(mesi) > 1 else None

    def lines_of(self, s, point):
        n = self.cfg.sf_ways + 1
        return [REGION + ((point * n + t + 1) * self.cfg.sf_sets + s) * LINE for t in range(n)]

    def answer_of(self, port, sn):
        """The client's answer to a snoop: INV_ACK or SNP_ACK on crsp, or its line on cdat."""
        for m in self.log.find(port=port, hid=sn.hid, since=sn.cycle):
            if (m.link == "crsp" and m.opcode in (D.RSPC_INV_ACK, D.RSPC_SNP_ACK)) or \
                    (m.link == "cdat" and m.opcode in (D.DATC_SNP_CLEAN, D.DATC_SNP_DIRTY)):
                return m
        return None

    def response_of(self, port, req):
        """The home's answer that closes a request (DATA, GRANT, PUT_ACK, COMP or ERR)."""
        for m in self.log.find(port=port, txnid=req.txnid, since=req.cycle):
            if m.link == "hdat" or (m.link == "hrsp" and m.opcode in (
                    D.RSPH_PUT_ACK, D.RSPH_COMP, D.RSPH_GRANT, D.RSPH_ERR)):
                return m
        return None

    async def wait_answer(self, port, sn):
        for _ in range(WAIT_LIMIT):
            ans = self.answer_of(port, sn)
            if ans is not None:
                return ans
            await RisingEdge(self.env.dut.clk)
        self.check(False, f"no answer of port {port} to {self.log.text(sn)} within "
                          f"{WAIT_LIMIT} cycles")
        return None

    async def one(self, kind, delay, s, point):
        cfg = self.cfg
        mesi = self.mesi_ports()
        e = mesi[0]
        sharer = mesi[1] if len(mesi) > 1 else (self.rc_ports() or [None])[0]
        ec = self.env.ccp[e].cache
        lines = self.lines_of(s, point)
        l0, trigger = lines[0], lines[-1]
        what = f"{kind} delay {delay} (set {s}, L0 {l0:#x})"
        put = bytes((0xC0 + delay + i) & 0xFF for i in range(16)) if kind == "putm" else None
        exp = await fill_set_l0_victim(self, ec, lines, sharer, put, what)
        st0 = ec.line_state(l0)
        await self.cycles(20)
        since = self.env.engine.cycle
        rows = {r: self.row_count(r) for r in ("ST3", "GM1", "GS1")}
        r_data = bytes((0xD0 + delay + i) & 0xFF for i in range(8))
        held = kind == "gets" and self.mesi_sharer() is not None
        if held:
            self.env.ccp[sharer].driver.hold_ready("snp", True)
        trig = cocotb.start_soon(ec.read(trigger))
        r_task = None
        sn = None
        if kind == "gets":
            sn = await self.wait_msg(f"{what}: the eviction's snoop", port=e, link="snp",
                                     addr=l0, since=since)
            ans = await self.wait_answer(e, sn) if sn is not None else None
            if ans is not None:
                await self.cycles(delay)
            r_task = cocotb.start_soon(ec.read(l0))
            if held:
                await self.cycles(HOLD)
                self.env.ccp[sharer].driver.hold_ready("snp", False)
        else:
            m = await self.wait_msg(f"{what}: the trigger's REQ", port=e, link="req",
                                    addr=trigger, since=since)
            if m is not None:
                await self.cycles(delay)
            if kind == "upgrade":
                exp[40:48] = r_data
                r_task = cocotb.start_soon(ec.write(l0 + 40, r_data))
            else:
                r_task = cocotb.start_soon(ec.evict(l0))
        await Combine(trig, r_task)
        cls = self.classify(kind, e, l0, lines, since, sharer if held else None)
        self.check_rows(kind, cls, rows, what)
        self.logger.info(f"{what}: L0 in {st0}, class {cls}")
        # the line's value from another client, then every line given up and memory
        reader = sharer if sharer is not None else e
        rcache = self.env.ccp[reader].cache
        if rcache.rc:
            await rcache.acquire()
        got, _ = await rcache.read(l0)
        self.check(got == bytes(exp), f"{what}: port {reader} read {got.hex()}, expected "
                                      f"{bytes(exp).hex()}")
        tasks = [cocotb.start_soon(self.env.ccp[p].cache.evict(line))
                 for p in range(cfg.n_ccp) for line in lines]
        await Combine(*tasks)
        await self.check_memory(l0, exp, f"{what}: L0 after every holder gave it up")
        return cls

    def classify(self, kind, e, l0, lines, since, held_sharer):
        snoops = self.log.find(port=e, link="snp", since=since)
        mine = [m for m in snoops if m.addr == l0]
        others = [m for m in snoops if m.addr != l0 and m.addr in lines]
        req = self.log.first(port=e, link="req", addr=l0, since=since)
        if not mine:
            return "other" if others else "first"
        sn = mine[0]
        ans = self.answer_of(e, sn)
        last = ans
        if held_sharer is not None:
            sh = [m for m in self.log.find(port=held_sharer, link="snp", since=since)
                  if m.addr == l0]
            sh_ans = self.answer_of(held_sharer, sh[0]) if sh else None
            if sh_ans is not None and (last is None or sh_ans.cycle > last.cycle):
                last = sh_ans
        if req is None:
            return "after"
        rsp = self.response_of(e, req)
        if kind != "gets" and rsp is not None and rsp.cycle < sn.cycle:
            return "first"
        if kind == "gets":
            return "crossing" if last is not None and req.cycle < last.cycle else "after"
        if ans is not None and req.cycle < ans.cycle:
            return "crossing"
        return "after"

    def check_rows(self, kind, cls, rows, what):
        grew = {r: self.row_count(r) - n for r, n in rows.items()}
        if kind in ("putm", "puts") and cls == "crossing":
            self.check(grew["ST3"] > 0, f"{what}: the Put crossed the eviction's snoop but "
                                        f"did not meet ST3 (rows {grew})")
        if kind == "upgrade" and cls == "crossing":
            self.check(grew["GM1"] > 0, f"{what}: the upgrade's S copy was invalidated but "
                                        f"the GetM did not meet GM1 (rows {grew})")
        if kind == "gets":
            self.check(grew["GS1"] > 0, f"{what}: the GetS after the INV_ACK did not meet GS1 "
                                        f"(rows {grew})")
