"""Background scrubber (doc/units/snoop_filter.rst, Background scrubber): stored bits are
flipped through the simulator's hierarchy (sf_ram.RowStore) with the lookup input idle.

Period: the page gives one full pass in SF_SETS cycles at zero load, a scrub's report in the
first cycle without a result from cycle 5 after its read, and one report per completed scrub.
- One bit of a way's code word (sets of banks 0-3) or of the PLRU code word (banks 4-7): in
  2 * SF_SETS + 8 idle cycles flt_corr_o pulses exactly once, within SF_SETS + 6 cycles of the
  flip, flt_uncorr_o never; the stored row is then the row before the flip (read back through
  the hierarchy), and a lookup of the way's line hits with the model's fields and no fault.
- Two bits of one way's state word (banks 0-3) or of the PLRU code word (banks 4-5): in 2 * SF_SETS + 8
  idle cycles flt_uncorr_o pulses once a pass (SF_SETS cycles apart), flt_corr_o never, the
  stored row is unchanged; a lookup of a poisoned way's line misses with rs_rec_o and
  flt_uncorr_o.
- One bit in way a and two in way b's state word of one set (banks 6-7): flt_corr_o once, flt_uncorr_o
  once a pass; the row is written back with way a corrected, way b still uncorrectable and
  every other code word unchanged; a lookup of way a's line hits and reports rs_rec_o.
The row is restored (and the model's poison mark cleared) after each case.
- Random traffic with idle slots, kills and ignored updates (sf_traffic.Mixed) after a new
  reset: every result is checked against the model as in every test; no fault pulse at all;
  afterwards every set's stored row equals the model's encoding in the code words the model
  knows (valid ways and PLRU).
- Single-bit errors flipped, one every 300 cycles, into 10 sets that the traffic does not
  touch, under traffic of a few sets (SetPool, SameBank; about half the slots idle, so a
  pass takes about 2 * SF_SETS cycles): flt_corr_o pulses once per set within 4 * SF_SETS +
  4000 further traffic cycles, never with a result, and every row is corrected. (Length
  bounded by the 100,000-cycle watchdog of sf_ecc.setup in the soc-cluster shape.)
Not checked here: the abandonment rule (a same-set lookup racing a scrub write) is exercised
only as far as random traffic reaches it; no probe shows which scrubs were abandoned."""

import cocotb
from cocotb.triggers import FallingEdge

from sf_ecc import no_update, one, plru_bits, setup, state_bits, way_bits
from sf_traffic import DistinctLines, Mixed, SameBank, SetPool

SEED = 2313


class FaultCounter:
    """Counts flt_corr_o / flt_uncorr_o pulses at every falling edge since clear()."""

    def __init__(self, dut):
        self.dut = dut
        self.clear()

    def clear(self):
        self.cycles = 0
        self.corr = []  # cycle index of each pulse
        self.uncorr = []

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            self.cycles += 1
            if int(d.flt_corr_o.value):
                self.corr.append(self.cycles)
            if int(d.flt_uncorr_o.value):
                self.uncorr.append(self.cycles)


@cocotb.test()
async def sf_scrub(dut):
    b, store, sets, tags = await setup(dut, SEED, "sf_scrub")
    b.check_flt_idle = False  # scrub reports come without rs_valid_o
    p, rng, m = b.p, b.rng, b.model
    period = p.sf_sets
    mon = FaultCounter(dut)
    cocotb.start_soon(mon.run())
    await b.drain()

    async def window(s, what, n_corr, uncorr):
        """2 * period + 8 idle cycles after a flip. flt_corr_o: exactly n_corr pulses.
        uncorr: flt_uncorr_o pulses once a pass, SF_SETS cycles apart (2 or 3 of them in the
        window, by where the set falls in the pass); otherwise none."""
        mon.clear()
        await b.idle(2 * period + 8)
        ok_u = (len(mon.uncorr) in (2, 3) and
                all(y - x == period for x, y in zip(mon.uncorr, mon.uncorr[1:]))) \
            if uncorr else not mon.uncorr
        if len(mon.corr) != n_corr or not ok_u:
            b.error(f"set {s} ({what}): flt_corr_o pulses at {mon.corr}, flt_uncorr_o at "
                    f"{mon.uncorr} in {2 * period + 8} idle cycles; expected {n_corr} "
                    f"flt_corr_o and {'one flt_uncorr_o a pass' if uncorr else 'none'}")
        first = (mon.corr + mon.uncorr)
        if first and min(first) > period + 6:
            b.error(f"set {s} ({what}): first report {min(first)} cycles after the flip, "
                    f"one pass is {period}")

    # Single-bit errors
    for i, s in enumerate(sets):
        clean = store.read(s)
        w = rng.randrange(p.sf_ways)
        bit = rng.choice(way_bits(p, w) if i < 4 else plru_bits(p))
        what = f"{'way %d' % w if i < 4 else 'PLRU'} bit {bit}"
        store.flip(s, [bit])
        dut._log.info(f"set {s}: {what} flipped")
        await window(s, what, 1, False)
        if store.read(s) != clean:
            b.error(f"set {s} ({what}): stored row not corrected (differs in bits "
                    f"{store.read(s) ^ clean:#x})")
        await one(b, p.line_of(m.row(s).ways[w][0], s), (0, 0, 0), no_update)
        await b.drain()

    # Double-bit errors: nothing is rewritten
    for i, s in enumerate(sets[:6]):
        clean = store.read(s)
        w = rng.randrange(p.sf_ways)
        if i < 4:
            bits = rng.sample(state_bits(p, w), 2)
            m.poisoned.setdefault(s, set()).add(w)
        else:
            bits = rng.sample(plru_bits(p), 2)
        what = f"{'way %d' % w if i < 4 else 'PLRU'} bits {bits}"
        store.flip(s, bits)
        # The flip's write is applied at the end of this time step: the flipped row from bits.
        flipped = clean ^ sum(1 << x for x in bits)
        dut._log.info(f"set {s}: {what} flipped")
        await window(s, what, 0, True)
        if store.read(s) != flipped:
            b.error(f"set {s} ({what}): stored row changed by the scrubber (bits "
                    f"{store.read(s) ^ flipped:#x})")
        if i < 4:
            await one(b, p.line_of(m.row(s).ways[w][0], s), (0, 1, 1), no_update)
        await b.drain()
        store.write(s, clean)
        m.poisoned.pop(s, None)
        await b.drain()

    # One way correctable, another uncorrectable: corrected way written back, other kept bad
    for s in sets[6:]:
        clean = store.read(s)
        wa, wb = rng.sample(range(p.sf_ways), 2)
        store.flip(s, [rng.choice(way_bits(p, wa))] + rng.sample(state_bits(p, wb), 2))
        m.poisoned.setdefault(s, set()).add(wb)
        what = f"way {wa} one bit, way {wb} two bits"
        dut._log.info(f"set {s}: {what} flipped")
        await window(s, what, 1, True)
        stored = store.read(s)
        cw = (stored >> (p.ent_cw * wb)) & ((1 << p.ent_cw) - 1)
        if p.way_classify(cw) != ("uncorr", "ok"):
            b.error(f"set {s}: way {wb} written back as {cw:#x} "
                    f"({p.way_classify(cw)}), not (state word uncorrectable, tag word good)")
        mask = ((1 << p.row_w) - 1) & ~(((1 << p.ent_cw) - 1) << (p.ent_cw * wb))
        if (stored ^ clean) & mask:
            b.error(f"set {s} ({what}): stored row differs from the corrected row in bits "
                    f"{(stored ^ clean) & mask:#x}")
        await one(b, p.line_of(m.row(s).ways[wa][0], s), (0, 1, 1), no_update)
        await b.drain()
        store.write(s, clean)
        m.poisoned.pop(s, None)
        await b.drain()

    # Random traffic with idle slots: the scrubber runs in every slot no lookup takes
    await b.reset()
    mon.clear()
    gens = [
        SetPool(rng, p, rng.sample(range(p.sf_sets), 2), p.sf_ways + 2, valid_p=0.7),
        SetPool(rng, p, rng.sample(range(p.sf_sets), 4), p.sf_ways + 1, valid_p=0.5),
        SameBank(rng, p, rng.randrange(p.banks), 4, p.sf_ways + 1, valid_p=0.6),
        DistinctLines(rng, p, valid_p=0.5, reuse_p=0.6),
    ]
    await b.run(6000, Mixed(rng, gens, phase=300), kill_p=0.1, bogus_up_p=0.2,
                p_alloc=0.8, p_change=0.4, p_empty=0.3, engine=b.engine_default)
    await b.drain()
    await b.idle(16)
    if mon.corr or mon.uncorr:
        b.error(f"fault pulses under error-free traffic: flt_corr_o {len(mon.corr)}, "
                f"flt_uncorr_o {len(mon.uncorr)}")
    bad = [s for s in range(p.sf_sets)
           if (store.read(s) ^ m.encoded_row(s)) & m.valid_mask(s)]
    if bad:
        b.error(f"stored rows differ from the model after traffic in sets {bad[:8]}")
    # Errors flipped under traffic, in sets the traffic does not touch: each corrected once
    pool_sets = sorted({x for g in gens[:3] for x in (g.sets if hasattr(g, "sets")
                                                     else g.pool.sets)})
    others = [x for x in range(p.sf_sets) if x not in pool_sets]
    targets = rng.sample(others, 10)
    cleans = {}
    mon.clear()
    n_before = b.n_results

    class Inject:
        def __init__(self):
            self.count = 0

        def __call__(self, bench):
            self.count += 1
            if self.count % 300 == 0 and self.count // 300 <= len(targets):
                t = targets[self.count // 300 - 1]
                cleans[t] = store.read(t)
                w = rng.randrange(p.sf_ways + 1)
                store.flip(t, [rng.choice(way_bits(p, w) if w < p.sf_ways else plru_bits(p))])
            return gens[0](bench) if (self.count // 500) % 2 else gens[2](bench)

    await b.run(3000, Inject())
    await b.run(4 * period + 4000, Mixed(rng, gens[:3], phase=300))
    await b.drain()
    if len(mon.corr) != len(targets) or mon.uncorr:
        b.error(f"errors flipped under traffic in {len(targets)} sets: {len(mon.corr)} "
                f"flt_corr_o and {len(mon.uncorr)} flt_uncorr_o pulses")
    for t in targets:
        if store.read(t) != cleans[t]:
            b.error(f"set {t}: error flipped under traffic not corrected")
    if b.n_results - n_before < 3000:
        b.error(f"traffic with flipped errors too thin: {b.n_results - n_before} results")
    if b.n_results < 4000 or b.n_hits < 1000 or b.n_updates < 2000 or b.n_stale_view == 0:
        b.error(f"traffic did not reach its cases: results {b.n_results}, hits {b.n_hits}, "
                f"updates {b.n_updates}, same-set producers in flight {b.n_stale_view}")
    b.finish()
