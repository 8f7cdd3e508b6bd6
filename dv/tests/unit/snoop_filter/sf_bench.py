"""Snoop-filter unit bench: plays the tracker (lookups, lk_kill_i one cycle after some) and the
protocol engine (an update exactly one cycle after each result), and checks every result
against the reference model (sf_model.py). Written from doc/architecture.rst (lookup, result,
update) and doc/units/snoop_filter.rst; nothing here is taken from the RTL.

Timing: inputs are driven and outputs sampled at the falling edge. "Cycle c" is the clock
period whose closing rising edge samples what was driven at its falling edge. A lookup driven
with lk_ready_o high in cycle c is accepted in c; its lk_kill_i is driven in c + 1; its result
must be visible in c + SF_LAT; its update is driven in c + SF_LAT + 1.

Checks on every result: it comes exactly SF_LAT cycles after acceptance, with the lookup's
sideband; hit, way, state, owner and sharers equal the model's directory with every earlier
update applied; a miss's rs_alloc_ok_o / rs_way_o follow the page's rules (below, check_miss);
the fault outputs are those the test expects (none unless it flipped a stored bit). A result
in a cycle with no live lookup due, or a missing result, is an error.

With check_flt_idle set (the ECC tests), the fault outputs are checked against the scrubber
and planted-error model (sf_scrub_model.py, from the page's ECC handling and Background
scrubber): every result's flt_corr_o / flt_uncorr_o / rs_rec_o is what its read finds, and
in every cycle without a result flt_corr_o / flt_uncorr_o equal the model's scrub reports due
in that cycle, so no pulse is left unexplained by a planted error. The model follows the scrub
counter in every run; only check_flt_idle turns the checks on.
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from sf_model import DIR_EM, DIR_F, DIR_I, DIR_O, DIR_S, SF_LAT, SfModel, SfParams, plru_victim
from sf_scrub_model import ScrubModel

MAX_ERRORS = 10
# cfg_proto_i driven by the bench (HN_MODE.PROTO: MOESI) and the valid state codes of that mode
# (doc/protocol.rst, Directory states: DIR_F exists only in MESIF)
PROTO_MOESI = 1
MODE_STATES = (DIR_S, DIR_EM, DIR_O)


class Lookup:
    __slots__ = ("cycle", "line", "side", "set", "killed", "prev", "offered", "before",
                 "expect_flt", "res_way")

    def __init__(self, cycle, line, side, set_idx, prev):
        self.cycle = cycle
        self.line = line
        self.side = side
        self.set = set_idx
        self.killed = False
        self.prev = prev  # live lookups accepted in cycles cycle-2 and cycle-1, oldest first
        self.offered = None  # way offered for allocation (miss with rs_alloc_ok_o)
        self.res_way = None  # rs_way_o of its result (hit way, offered way or victim)
        self.before = None  # the set's model row before this lookup's update
        self.expect_flt = (0, 0, 0)  # (flt_corr_o, flt_uncorr_o, rs_rec_o)


class SfBench:
    def __init__(self, dut, seed, name, watchdog_cycles):
        self.dut = dut
        self.name = name
        self.seed = seed
        self.p = SfParams.from_string(os.environ["EHN_SF_PARAMS"])
        self.rng = random.Random(seed)
        self.model = SfModel(self.p)
        self.scrub = ScrubModel(self.p.sf_sets)
        self.watchdog_cycles = watchdog_cycles
        self.cycle = 0
        self.errors = []
        self.inflight = deque()
        self.last_acc = None  # live lookup accepted in the previous cycle
        self.acc_hist = deque(maxlen=6)  # (cycle, Lookup) of the last accepted live lookups
        self.pending_req = None  # (line, side) driven and not yet accepted
        self.pending_up = None
        self.up_driven = False
        self.kill_driven = False
        self.valid_driven = False
        self.results_prev = False  # a result was out in the previous cycle
        self.next_flt = (0, 0, 0)
        self.on_result = None  # optional hook(lookup, hit, way, res_way, res_alloc)
        # ECC tests: fault outputs from the scrubber and planted-error model (self.scrub),
        # in result cycles and in cycles without a result
        self.check_flt_idle = False
        self.last_lookup = None  # the last accepted lookup
        self.engine = self.engine_default
        self.p_alloc, self.p_change, self.p_empty = 0.9, 0.4, 0.3
        # statistics
        self.n_acc = 0
        self.n_killed = 0
        self.n_results = 0
        self.n_hits = 0
        self.n_miss_alloc = 0
        self.n_miss_full = 0
        self.n_updates = 0
        self.n_bogus = 0
        self.n_stale_view = 0
        self.n_ready_probe = 0
        self.n_ready_low = 0
        self.ready_low_cycles = []  # first cycles with lk_ready_o low outside reset
        # The last 12 accepted lookups (cycle, bank, set, updated) at the first three of them.
        self.ready_low_trace = []
        self.trace = deque(maxlen=12)
        self.side_mask = (1 << self.p.side_w) - 1

    # -----------------------------------------------------------------------
    def error(self, msg):
        text = f"{self.name} seed {self.seed} cycle {self.cycle}: {msg}"
        self.dut._log.error(text)
        self.errors.append(text)
        if len(self.errors) >= MAX_ERRORS:
            raise AssertionError("too many errors; first: " + self.errors[0])

    def finish(self):
        self.dut._log.info(
            f"stats: cycles {self.cycle} accepted {self.n_acc} killed {self.n_killed} "
            f"results {self.n_results} hits {self.n_hits} miss-alloc {self.n_miss_alloc} "
            f"miss-no-empty {self.n_miss_full} updates {self.n_updates} ignored-updates "
            f"{self.n_bogus} stale-view results {self.n_stale_view} ready probes "
            f"{self.n_ready_probe} ready-low cycles {self.n_ready_low}; {self.scrub.stats()}")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors; first: {self.errors[0]}")

    def metric(self, text):
        """Log (and append to EHN_METRICS_FILE) 'METRIC <text> config <set>': text is
        '<name> <value> <unit> target <op><target> <met|MISSED>', the set this bench's
        parameter set as named in README.md's known issues (EHN_UNIT_CONFIG, unit-sf-<n>)."""
        line = f"METRIC {text} config {os.environ['EHN_UNIT_CONFIG']}"
        self.dut._log.info(line)
        path = os.environ.get("EHN_METRICS_FILE")
        if path:
            with open(path, "a") as fh:
                fh.write(line + "\n")

    # -----------------------------------------------------------------------
    async def start(self):
        d = self.dut
        d.rst_n.value = 0
        self.drive_idle()
        Clock(d.clk, 10, unit="ns").start()
        cocotb.start_soon(self._watchdog())

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, self.watchdog_cycles)
        self.errors.append(f"{self.name} seed {self.seed}: cycle watchdog expired after "
                           f"{self.watchdog_cycles} cycles")
        raise AssertionError(self.errors[-1])

    def drive_idle(self):
        d = self.dut
        d.lk_valid_i.value = 0
        d.lk_line_i.value = 0
        d.lk_side_i.value = 0
        d.lk_kill_i.value = 0
        d.up_valid_i.value = 0
        d.up_way_i.value = 0
        d.up_evict_i.value = 0    # the bench never marks a victim busy
        d.up_recover_i.value = 0  # ... nor rewrites an uncorrectable way
        d.inj_sf_sgl_i.value = 0  # no error injection
        d.inj_sf_dbl_i.value = 0
        d.inj_way_i.value = 0
        d.inj_tag_i.value = 0
        d.clr_valid_i.value = 0   # no software clear
        d.clr_set_i.value = 0
        d.clr_way_i.value = 0
        # the directory mode (doc/units/snoop_filter.rst, Entry and row layout: a way whose
        # state code the mode lacks is not good): MOESI, and the bench writes only its codes
        d.cfg_proto_i.value = PROTO_MOESI
        d.iso_i.value = 0         # no port isolated: the isolation sweep never runs
        d.vic_room2_i.value = 0
        d.up_state_i.value = 0
        d.up_owner_i.value = 0
        d.up_sharers_i.value = 0
        self.valid_driven = self.up_driven = self.kill_driven = False

    async def reset_holding(self, line, low_cycles=4):
        """reset() with a lookup of line held on lk_valid_i during the sweep, and lk_ready_o
        probed for dependence on lk_valid_i in every sweep cycle. The lookup stays pending
        and is issued by the next run()."""
        return await self.reset(low_cycles, hold=(line, 0x5A5A5 & self.side_mask))

    async def reset(self, low_cycles=4, hold=None):
        """Assert rst_n (asynchronously, mid-cycle), drop every lookup in flight, release it
        at a falling edge. Returns the number of cycles, counted from the first rising edge
        with rst_n high, in which lk_ready_o is low (doc/units/snoop_filter.rst, Reset
        sweep: the sweep takes SF_SETS/banks cycles, lk_ready_o low during it)."""
        d = self.dut
        await FallingEdge(d.clk)
        await Timer(2, unit="ns")
        d.rst_n.value = 0
        self.drive_idle()
        self.inflight.clear()
        self.acc_hist.clear()
        self.last_acc = None
        self.pending_req = None
        self.pending_up = None
        self.model.reset()
        self.scrub.reset()
        for _ in range(low_cycles):
            await FallingEdge(d.clk)
            self.cycle += 1
            if int(d.rs_valid_o.value):
                self.error("rs_valid_o high during reset")
        d.rst_n.value = 1
        low = 0
        limit = self.p.sweep_cycles + 64
        # Cycle of the release: its closing edge is the first with rst_n high. Observed at
        # the following falling edges.
        while True:
            await FallingEdge(d.clk)
            self.cycle += 1
            if int(d.rs_valid_o.value):
                self.error("rs_valid_o high during the reset sweep")
            ready = int(d.lk_ready_o.value)
            if hold is not None:
                await self.probe_ready(ready)
                d.lk_valid_i.value = 1
                d.lk_line_i.value = hold[0]
                d.lk_side_i.value = hold[1]
            if ready:
                if hold is None:
                    self.scrub.read(self.cycle)  # first cycle with lk_ready_o and no lookup
                break
            low += 1
            if low > limit:
                self.error(f"lk_ready_o still low {low} cycles after reset release")
                break
        # The release cycle itself (lk_ready_o low, registers still in reset before its
        # closing edge) is not counted; the count is of cycles after that edge.
        if hold is not None:
            # lk_valid_i is high with lk_ready_o in this cycle: the held lookup is taken
            # at this cycle's closing edge.
            lk = Lookup(self.cycle, hold[0], hold[1], self.p.set_of(hold[0]), [])
            self.set_expect_flt(lk)
            self.scrub.accept(self.cycle, lk.set, lk)
            self.last_lookup = lk
            self.inflight.append(lk)
            self.acc_hist.append((self.cycle, lk))
            self.last_acc = lk
            self.n_acc += 1
            self.valid_driven = True
        return low

    # -----------------------------------------------------------------------
    def check_result(self, lk, res_way, res_alloc):
        """Expected values of one result; returns the model's (hit, way, st, ow, sh)."""
        d = self.dut
        m = self.model
        hit, way, st, ow, sh = m.lookup(lk.line)
        side = int(d.rs_side_o.value)
        if side != lk.side:
            self.error(f"line {lk.line:#x}: rs_side_o {side:#x}, lookup sideband {lk.side:#x}")
        r_hit = int(d.rs_hit_o.value)
        r_st = int(d.rs_state_o.value)
        r_ow = int(d.rs_owner_o.value)
        r_sh = int(d.rs_sharers_o.value)
        fc, fu, ru = lk.expect_flt
        r_fc = int(d.flt_corr_o.value)
        r_fu = int(d.flt_uncorr_o.value)
        r_ru = int(d.rs_rec_o.value)
        if (r_fc, r_fu, r_ru) != (fc, fu, ru):
            self.error(f"line {lk.line:#x}: flt_corr_o/flt_uncorr_o/rs_rec_o "
                       f"{r_fc}/{r_fu}/{r_ru}, expected {fc}/{fu}/{ru}")
        if r_hit != int(hit):
            self.error(f"line {lk.line:#x} set {lk.set}: rs_hit_o {r_hit}, model "
                       f"{'hit way %d' % way if hit else 'miss'}")
            return hit, way, st, ow, sh
        if hit:
            self.n_hits += 1
            if (res_way, r_st, r_ow, r_sh) != (way, st, ow, sh):
                self.error(f"line {lk.line:#x} set {lk.set}: hit way/state/owner/sharers "
                           f"{res_way}/{r_st}/{r_ow}/{r_sh:#x}, model {way}/{st}/{ow}/{sh:#x}")
            if res_alloc:
                self.error(f"line {lk.line:#x}: rs_alloc_ok_o high on a hit")
        else:
            if (r_st, r_ow, r_sh) != (DIR_I, 0, 0):
                self.error(f"line {lk.line:#x}: miss with state/owner/sharers "
                           f"{r_st}/{r_ow}/{r_sh:#x}, expected DIR_I/0/0")
            self.check_miss(lk, res_way, res_alloc)
        return hit, way, st, ow, sh

    def check_miss(self, lk, res_way, res_alloc):
        """doc/units/snoop_filter.rst (Read-modify-write bypass, Back-invalidation victim): L2
        chooses the lowest empty way; a same-set producer P accepted 1 or 2 cycles earlier may
        be missing from the row the result is computed from (a way P empties may still be seen
        as full; P's PLRU touch may be missing from the victim), and P's result way (hit,
        offered or victim) is never offered nor chosen as victim. rs_alloc_ok_o high: rs_way_o
        is empty in the model, is no producer's result way, and no lower way is empty in the
        view without the producers' updates (other than a producer's way). rs_alloc_ok_o low:
        that view has no such empty way; a way is an eligible victim when it is valid and not
        busy (DIR_S, DIR_EM, DIR_O, DIR_F), not poisoned, no producer's result way, and its tag
        differs from every same-set lookup accepted 1 or 2 cycles later; rs_vic_ok_o is high
        exactly when one is eligible, and then rs_way_o is the PLRU leaf if eligible, else the
        lowest eligible way; with rs_vic_ok_o low rs_way_o is the PLRU leaf. Poisoned ways are
        neither empty nor hit. Either view (with or without the producers' updates) and, for
        the later lookups, with or without those killed one cycle after acceptance, may
        explain the result."""
        m = self.model
        p = self.p
        cur = m.row(lk.set)
        prods = [q for q in lk.prev if q.set == lk.set and not q.killed]
        stale = None
        for q in prods:
            if q.before is not None:
                stale = q.before
                break
        if stale is None:
            stale = cur
        else:
            self.n_stale_view += 1
        excluded = {q.res_way for q in prods if q.res_way is not None}
        poisoned = m.poisoned.get(lk.set, ())
        stale_empty = [w for w in stale.empty_ways() if w not in poisoned and w not in excluded]
        if res_alloc:
            self.n_miss_alloc += 1
            if cur.ways[res_way][1] != DIR_I or res_way in poisoned:
                self.error(f"line {lk.line:#x} set {lk.set}: miss offers way {res_way}, which "
                           f"the model holds occupied ({cur.ways[res_way]}"
                           f"{', poisoned' if res_way in poisoned else ''})")
            elif res_way in excluded:
                self.error(f"line {lk.line:#x} set {lk.set}: miss offers way {res_way}, the "
                           f"result way of a same-set lookup 1 or 2 cycles earlier")
            elif stale_empty and min(stale_empty) < res_way:
                self.error(f"line {lk.line:#x} set {lk.set}: miss offers way {res_way}; the "
                           f"lowest empty way is {min(stale_empty)}")
            return
        self.n_miss_full += 1
        if stale_empty:
            self.error(f"line {lk.line:#x} set {lk.set}: miss with rs_alloc_ok_o low but "
                       f"ways {stale_empty} are empty (model)")
        later = [q for (cy, q) in self.acc_hist
                 if lk.cycle < cy <= lk.cycle + 2 and q.set == lk.set]
        vic_ok = int(self.dut.rs_vic_ok_o.value)
        allowed = set()
        for row in (cur, stale):
            leaf = plru_victim(row.plru, p.sf_ways)
            for behind in (later, [q for q in later if not q.killed]):
                tags = {p.tag_of(q.line) for q in behind}
                elig = [w for w, (t, st, _, _) in enumerate(row.ways)
                        if st in (DIR_S, DIR_EM, DIR_O, DIR_F) and w not in poisoned
                        and w not in excluded and t not in tags]
                if not elig:
                    allowed.add((0, leaf))
                else:
                    allowed.add((1, leaf if leaf in elig else min(elig)))
        if (vic_ok, res_way) not in allowed:
            self.error(f"line {lk.line:#x} set {lk.set}: rs_vic_ok_o {vic_ok}, victim way "
                       f"{res_way}; the page allows (rs_vic_ok_o, way) in {sorted(allowed)} "
                       f"(node bits {cur.plru:#x})")

    # -----------------------------------------------------------------------
    def engine_default(self, lk, hit, way, res_way, res_alloc):
        """Protocol-engine choice: allocate the offered way on a miss, change a hit way's
        state/owner/sharers or empty it, or send no update."""
        rng = self.rng
        r = rng.random()
        if hit:
            if r < self.p_empty:
                return way, DIR_I, 0, 0
            if r < self.p_empty + self.p_change:
                return (way,) + self.random_entry()
            return None
        if res_alloc and r < self.p_alloc:
            cur = self.model.row(lk.set)
            if cur.ways[res_way][1] == DIR_I:
                return (res_way,) + self.random_entry()
        return None

    def random_entry(self):
        rng = self.rng
        n = self.p.n_ccp
        st = rng.choice(MODE_STATES)
        owner = rng.randrange(n)
        if st == DIR_EM:
            sh = 1 << owner
        elif st == DIR_S:
            sh = rng.randrange(1, 1 << n)
            owner = 0
        else:
            sh = rng.randrange(1 << n) | (1 << owner)
        return st, owner, sh

    # -----------------------------------------------------------------------
    async def run(self, cycles, gen, kill_p=0.0, bogus_up_p=0.0, probe_ready_p=0.0,
                  p_alloc=None, p_change=None, p_empty=None, engine=None):
        """cycles clock cycles of traffic. gen(bench) returns a line to look up or None; a
        lookup not taken is held (valid and payload) until lk_ready_o. kill_p: chance that a
        lookup is killed in the next cycle (a lookup of a line that a live lookup of the
        previous 4 cycles holds is always killed: two lookups of one line are never both
        live). bogus_up_p: chance of an up_valid_i in a cycle that follows no result (must be
        ignored). probe_ready_p: chance per cycle of toggling lk_valid_i before the decision
        and checking that lk_ready_o does not move. The engine and its probabilities, when
        given, stay in force for later calls (idle and drain answer the results still in
        flight as the traffic's engine would)."""
        d = self.dut
        if p_alloc is not None:
            self.p_alloc = p_alloc
        if p_change is not None:
            self.p_change = p_change
        if p_empty is not None:
            self.p_empty = p_empty
        if engine is not None:
            self.engine = engine
        engine = self.engine
        rng = self.rng
        m = self.model
        fe = FallingEdge(d.clk)
        rs_valid = d.rs_valid_o
        lk_ready = d.lk_ready_o
        acc_in_window = 0
        for _ in range(cycles):
            await fe
            self.cycle += 1
            c = self.cycle
            # --- result of the lookup accepted SF_LAT cycles ago
            rv = int(rs_valid.value)
            due = self.inflight[0] if self.inflight and \
                self.inflight[0].cycle + SF_LAT == c else None
            up = None
            if rv:
                if due is None:
                    self.error("rs_valid_o with no live lookup accepted SF_LAT cycles earlier")
                else:
                    self.inflight.popleft()
                    self.n_results += 1
                    res_way = int(d.rs_way_o.value)
                    res_alloc = int(d.rs_alloc_ok_o.value)
                    hit, way, _, _, _ = self.check_result(due, res_way, res_alloc)
                    due.res_way = res_way
                    if not hit and res_alloc:
                        due.offered = res_way
                    up = engine(due, hit, way, res_way, res_alloc)
                    if self.on_result:
                        self.on_result(due, hit, way, res_way, res_alloc)
                    if up is not None:
                        due.before = m.update(due.line, *up)
                        self.n_updates += 1
                        # driven in c + 1 (U), written by W in c + 2
                        self.scrub.update_written(due.set, c + 2)
            else:
                if due is not None:
                    self.inflight.popleft()
                    self.error(f"no result for line {due.line:#x} accepted in cycle "
                               f"{due.cycle}")
                # doc/units/snoop_filter.rst, Background scrubber: scrub reports go out only
                # in cycles without a result, in the first one from the scrub's W cycle on.
                e_fc, e_fu = self.scrub.pulse(c)
                if self.check_flt_idle:
                    r_fc = int(d.flt_corr_o.value)
                    r_fu = int(d.flt_uncorr_o.value)
                    if (r_fc, r_fu) != (e_fc, e_fu):
                        self.error(f"flt_corr_o/flt_uncorr_o {r_fc}/{r_fu} in a cycle with no "
                                   f"result; scrub reports due (model): {e_fc}/{e_fu}")
            # --- update answering last cycle's result (or an ignored one)
            if self.pending_up is not None:
                w, st, ow, sh = self.pending_up
                d.up_valid_i.value = 1
                d.up_way_i.value = w
                d.up_state_i.value = st
                d.up_owner_i.value = ow
                d.up_sharers_i.value = sh
                self.up_driven = True
            elif not self.results_prev and bogus_up_p and rng.random() < bogus_up_p:
                d.up_valid_i.value = 1
                d.up_way_i.value = rng.randrange(self.p.sf_ways)
                d.up_state_i.value = rng.choice(MODE_STATES + (DIR_I,))
                d.up_owner_i.value = rng.randrange(self.p.n_ccp)
                d.up_sharers_i.value = rng.randrange(1 << self.p.n_ccp)
                self.up_driven = True
                self.n_bogus += 1
            elif self.up_driven:
                d.up_valid_i.value = 0
                self.up_driven = False
            self.pending_up = up
            self.results_prev = bool(rv)
            # --- kill of the lookup accepted last cycle
            kill = 0
            lk = self.last_acc
            if lk is not None:
                must = any(q.line == lk.line for (cy, q) in self.acc_hist
                           if q is not lk and not q.killed and cy >= lk.cycle - 4)
                if must or (kill_p and rng.random() < kill_p):
                    kill = 1
                    lk.killed = True
                    self.n_killed += 1
                    self.inflight.remove(lk)
            if kill or self.kill_driven:
                d.lk_kill_i.value = kill
                self.kill_driven = bool(kill)
            self.last_acc = None
            # --- lookup
            ready = int(lk_ready.value)
            if not ready:
                self.n_ready_low += 1
                if len(self.ready_low_cycles) < 20:
                    self.ready_low_cycles.append(c)
                    if len(self.ready_low_cycles) <= 3:
                        self.ready_low_trace.append(
                            (c, [(q.cycle, self.p.bank_of(q.set), q.set, q.before is not None)
                                 for q in self.trace]))
            if probe_ready_p and rng.random() < probe_ready_p:
                await self.probe_ready(ready)
            req = self.pending_req
            if req is None:
                line = gen(self)
                if line is not None:
                    req = (line, rng.getrandbits(self.p.side_w))
            if req is not None:
                if not self.valid_driven or req is not self.pending_req:
                    d.lk_valid_i.value = 1
                    d.lk_line_i.value = req[0]
                    d.lk_side_i.value = req[1]
                    self.valid_driven = True
                if ready:
                    lk = Lookup(c, req[0], req[1], m.p.set_of(req[0]),
                                [q for (cy, q) in self.acc_hist if cy >= c - 2])
                    self.set_expect_flt(lk)
                    self.scrub.accept(c, lk.set, lk)
                    self.last_lookup = lk
                    self.inflight.append(lk)
                    self.acc_hist.append((c, lk))
                    self.last_acc = lk
                    self.trace.append(lk)
                    self.n_acc += 1
                    acc_in_window += 1
                    self.pending_req = None
                else:
                    self.pending_req = req
            elif self.valid_driven:
                d.lk_valid_i.value = 0
                self.valid_driven = False
            if ready and req is None:
                self.scrub.read(c)  # lk_ready_o high, lk_valid_i low: a scrub slot
            self.scrub.tick(c)
        return acc_in_window

    def set_expect_flt(self, lk):
        """Expected fault outputs of a lookup accepted in lk.cycle: from the planted-error
        model when check_flt_idle is set, else what the test set in next_flt."""
        if self.check_flt_idle:
            lk.expect_flt = self.scrub.expect(lk.set, lk.cycle,
                                              bool(self.model.poisoned.get(lk.set)))
        else:
            lk.expect_flt = self.next_flt

    async def probe_ready(self, ready):
        """lk_ready_o must not depend on lk_valid_i: drive both values of lk_valid_i for 1 ns
        each (inside the cycle, before its closing edge) and re-read lk_ready_o."""
        d = self.dut
        self.n_ready_probe += 1
        for v in (1, 0):
            d.lk_valid_i.value = v
            await Timer(1, unit="ns")
            r = int(d.lk_ready_o.value)
            if r != ready:
                self.error(f"lk_ready_o changed from {ready} to {r} with lk_valid_i = {v}")
        self.valid_driven = False  # the caller drives lk_valid_i again in this cycle
        d.lk_valid_i.value = 0

    async def idle(self, cycles):
        """Cycles with no new lookup; results and updates of lookups in flight go on."""
        await self.run(cycles, lambda b: None)

    async def drain(self, extra=8):
        await self.idle(SF_LAT + 2 + extra)
