"""Killed lookups (doc/architecture.rst, lk_kill; doc/units/snoop_filter.rst, L1): lk_kill_i
in the cycle after acceptance drops the lookup: no result, and its update slot is unused. In
that slot (and in every cycle that follows no result) this test drives up_valid_i with random
way, state, owner and sharers, which the unit must ignore ("An up_valid_i in a cycle that
follows no result is ignored"); later lookups of the same sets would see a wrongly applied
update. Phases: kill every lookup (no result at all may appear), kill half of them, and kill
alternate lookups of one set."""

import cocotb

from sf_bench import SfBench
from sf_traffic import SetPool

SEED = 1707


@cocotb.test()
async def sf_kill(dut):
    b = SfBench(dut, SEED, "sf_kill", watchdog_cycles=200000)
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    sets = rng.sample(range(p.sf_sets), 3)
    pool = SetPool(rng, p, sets, p.sf_ways + 2, valid_p=1.0)
    # Fill the sets first, so that ignored updates would have something to break.
    await b.run(800, pool, p_alloc=1.0, p_change=0.5, p_empty=0.1)
    await b.drain()
    before = b.n_results
    await b.run(2000, pool, kill_p=1.0, bogus_up_p=1.0)
    await b.run(1, lambda bb: None, kill_p=1.0, bogus_up_p=1.0)  # kill the last one too
    await b.drain()
    if b.n_results != before:
        b.error(f"{b.n_results - before} results while every lookup was killed")
    await b.run(8000, pool, kill_p=0.5, bogus_up_p=1.0)
    await b.drain()
    one = SetPool(rng, p, sets[:1], p.sf_ways + 2, valid_p=1.0)
    await b.run(4000, one, kill_p=0.5, bogus_up_p=1.0, p_empty=0.4)
    await b.drain()
    # The directory must still match: look every tag of the pools up once more.
    lines = [p.line_of(t, s) for s in sets for t in pool.tags[s]]
    it = iter(lines)
    await b.run(len(lines) * 2, lambda bb: next(it, None))
    await b.drain()
    if b.n_bogus < 1000 or b.n_killed < 3000:
        b.error(f"too few ignored updates ({b.n_bogus}) or kills ({b.n_killed})")
    b.finish()
