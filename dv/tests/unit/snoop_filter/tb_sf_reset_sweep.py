"""Reset sweep (doc/units/snoop_filter.rst, Reset sweep): from the release of reset every row
is written with the encoded empty row, one row per bank per cycle, SF_SETS/banks cycles
(Storage: banks is 1 for a register-file store); lk_ready_o is low during the sweep and rises
in the next cycle; afterwards every lookup misses.

Counted: cycles with lk_ready_o low after the first rising edge with rst_n high. Accepted:
SF_SETS/banks - 1 or SF_SETS/banks (the page does not say whether the cycle that ends with
the first edge out of reset is the sweep's first cycle). While the sweep runs a lookup is held on
lk_valid_i (it must not be taken before lk_ready_o rises), and lk_ready_o is probed for any
dependence on lk_valid_i. The simulation starts from random flop and RAM contents.

Three resets: at start; in the middle of random traffic with lookups and updates in flight,
after the directory has been filled; and again right after a sweep. After each, every set is
looked up with the tag-0 line (the empty row holds tag 0 with DIR_I) and the lines the
directory held before the reset: all must miss and offer way 0 (no update is sent)."""

import cocotb

from sf_bench import SfBench
from sf_traffic import DistinctLines, SetPool, Mixed

SEED = 1202


async def sweep_and_check(b, held):
    p = b.p
    n = p.sweep_cycles
    low = await b.reset_holding(b.p.line_of(5, 3))
    b.dut._log.info(f"lk_ready_o low for {low} cycles after reset (SF_SETS/banks = {n})")
    if low not in (n - 1, n):
        b.error(f"lk_ready_o low for {low} cycles after reset; the sweep takes "
                f"SF_SETS/banks = {n} cycles")
    lines = [p.line_of(0, s) for s in range(p.sf_sets)] + sorted(held)
    it = iter(lines)
    none = lambda lk, hit, way, rw, ra: None
    before = (b.n_results, b.n_acc, b.n_killed)
    await b.run(len(lines) + 1, lambda bb: next(it, None), engine=none)
    await b.drain()
    got = b.n_results - before[0]
    if got != len(lines) + 1:
        b.error(f"{got} results after reset for {len(lines) + 1} lookups ("
                f"{b.n_acc - before[1]} accepted after the sweep, "
                f"{b.n_killed - before[2]} killed)")


@cocotb.test()
async def sf_reset_sweep(dut):
    b = SfBench(dut, SEED, "sf_reset_sweep", watchdog_cycles=400000)
    await b.start()
    await sweep_and_check(b, [])
    # Fill the directory, then reset with traffic in flight.
    p = b.p
    gen = Mixed(b.rng, [DistinctLines(b.rng, p, reuse_p=0.3),
                        SetPool(b.rng, p, b.rng.sample(range(p.sf_sets), 3),
                                p.sf_ways + 2)], phase=200)
    await b.run(max(3000, 3 * p.sf_sets), gen, kill_p=0.05, p_alloc=1.0, p_empty=0.05,
                engine=b.engine_default)
    held = [p.line_of(t, s) for s, row in b.model.sets.items()
            for (t, st, _, _) in row.ways if st]
    dut._log.info(f"{len(held)} lines held before the reset under traffic")
    dups = sorted(ln for ln in set(held) if held.count(ln) > 1)
    for ln in dups[:4]:
        row = b.model.row(p.set_of(ln))
        b.error(f"model holds line {ln:#x} twice: set {p.set_of(ln)} ways {row.ways}")
    if len(held) < p.sf_sets:
        b.error(f"only {len(held)} lines held before the reset: the fill did not work")
    await b.run(7, gen)  # lookups and an update in flight when reset asserts
    await sweep_and_check(b, held)
    await sweep_and_check(b, [])
    b.finish()
