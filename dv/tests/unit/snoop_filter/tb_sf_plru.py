"""Tree pseudo-LRU replacement (doc/units/snoop_filter.rst, PLRU): a miss in a set with no
empty way returns the victim that the set's node bits lead to, with rs_alloc_ok_o low. The
model's tree (sf_model.plru_victim / plru_touch, written from the page) is touched by every
update, DIR_I included, and by nothing else. Directed part: lookups spaced 6 cycles apart (no
same-set update in flight, so exactly one victim is allowed) fill sets, then hit updates touch
random ways, and misses of new lines check the victim; a phase without updates checks that
lookups alone do not move the tree; emptied ways are re-offered (lowest empty way) and
refilled. Full-rate part: back-to-back lookups of full sets, victims checked against the
tree with or without the updates still in flight (the page allows either)."""

import cocotb

from sf_bench import SfBench
from sf_traffic import SetPool

SEED = 1909


class PlruStream:
    def __init__(self, rng, p, sets, space, hit_p):
        self.rng = rng
        self.p = p
        self.sets = sets
        self.space = space
        self.hit_p = hit_p
        self.n = 0
        self.next_tag = 1 << (p.tag_w - 1)

    def __call__(self, bench):
        self.n += 1
        if self.n % self.space:
            return None
        if self.hit_p == 0.0:  # fill: sets in turn
            s = self.sets[(self.n // self.space) % len(self.sets)]
        else:
            s = self.rng.choice(self.sets)
        row = bench.model.sets.get(s)
        if row is not None and self.rng.random() < self.hit_p:
            held = [t for (t, st, _, _) in row.ways if st]
            if held:
                return self.p.line_of(self.rng.choice(held), s)
        self.next_tag += 1
        return self.p.line_of(self.next_tag, s)


@cocotb.test()
async def sf_plru(dut):
    b = SfBench(dut, SEED, "sf_plru", watchdog_cycles=400000)
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    sets = rng.sample(range(p.sf_sets), 6)
    # Fill: misses only, every one allocated.
    await b.run(6 * p.sf_ways * len(sets) * 2, PlruStream(rng, p, sets, 6, 0.0), p_alloc=1.0)
    await b.drain()
    full = [s for s in sets if not b.model.row(s).empty_ways()]
    if len(full) != len(sets):
        b.error(f"sets {sorted(set(sets) - set(full))} not full after the fill")
    m0 = b.n_miss_full
    # Touch by hit updates, check victims by misses (no allocation possible: set full).
    await b.run(6 * 3000, PlruStream(rng, p, sets, 6, 0.75), p_alloc=1.0, p_change=1.0,
                p_empty=0.0)
    # Lookups without updates must not move the tree.
    await b.run(6 * 800, PlruStream(rng, p, sets, 6, 0.5), p_alloc=0.0, p_change=0.0,
                p_empty=0.0)
    # Empty ways now and then: empty-way choice (lowest) and refill, tree touched by DIR_I.
    await b.run(6 * 3000, PlruStream(rng, p, sets, 6, 0.7), p_alloc=1.0, p_change=0.8,
                p_empty=0.2)
    await b.drain()
    directed = b.n_miss_full - m0
    # Full rate over full sets.
    await b.run(20000, SetPool(rng, p, sets[:2], p.sf_ways + 4, valid_p=1.0), kill_p=0.05,
                p_alloc=1.0, p_change=0.8, p_empty=0.1)
    await b.drain()
    dut._log.info(f"victim checks: {directed} directed, {b.n_miss_full} in all")
    if directed < 500:
        b.error(f"only {directed} directed victim checks")
    b.finish()
