"""Random mixed traffic on a fixed seed: phases of heavy same-set reuse (a few sets, tags a
little more than the ways: hits, misses with an empty way, misses in a full set, back-to-back
same-set lookups), same-bank traffic (bank conflicts, write buffer full, lk_ready_o low),
distinct-line traffic, idle gaps (lk_valid_i 0.6 to 1.0), random kills (10%), updates in
cycles that follow no result (must be ignored), and lk_ready_o probes. Every result is checked
against the model; thousands of lookups."""

import cocotb

from sf_bench import SfBench
from sf_traffic import DistinctLines, Mixed, SameBank, SetPool

SEED = 1404


@cocotb.test()
async def sf_random_mix(dut):
    b = SfBench(dut, SEED, "sf_random_mix", watchdog_cycles=200000)
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    gens = [
        SetPool(rng, p, rng.sample(range(p.sf_sets), 1), p.sf_ways + 2, valid_p=1.0),
        SetPool(rng, p, rng.sample(range(p.sf_sets), 2), p.sf_ways + 3, valid_p=0.9),
        SetPool(rng, p, rng.sample(range(p.sf_sets), 4), p.sf_ways + 1, valid_p=0.8),
        SameBank(rng, p, rng.randrange(p.banks), 8, p.sf_ways + 2, valid_p=1.0),
        SameBank(rng, p, rng.randrange(p.banks), 3, p.sf_ways, valid_p=0.7),
        DistinctLines(rng, p, valid_p=0.6, reuse_p=0.6),
    ]
    gen = Mixed(rng, gens, phase=300)
    await b.run(40000, gen, kill_p=0.1, bogus_up_p=0.2, probe_ready_p=0.02,
                p_alloc=0.8, p_change=0.4, p_empty=0.3)
    await b.drain()
    if b.n_results < 20000 or b.n_miss_full == 0 or b.n_stale_view == 0 \
            or (p.has_wb and b.n_ready_low == 0) or (not p.has_wb and b.n_ready_low):
        b.error(f"traffic did not reach its cases: results {b.n_results}, full-set misses "
                f"{b.n_miss_full}, same-set producers in flight {b.n_stale_view}, "
                f"lk_ready_o low {b.n_ready_low}")
    b.finish()
