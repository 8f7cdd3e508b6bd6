"""lk_ready_o never depends on lk_valid_i (doc/units/snoop_filter.rst, Ordering and Stalls:
"a function of registers only"). In a third of the cycles, before the lookup is driven,
lk_valid_i is set to 1 and then 0 for 1 ns each inside the cycle and lk_ready_o re-read; it
must not move. Traffic: sustained one-bank lookups with updates (the write buffer fills and
lk_ready_o is low in some cycles; a register-file store has no write buffer, and lk_ready_o
must then stay high) mixed with random lookups. The reset-sweep cycles are
probed the same way in tb_sf_reset_sweep."""

import cocotb

from sf_bench import SfBench
from sf_traffic import DistinctLines, Mixed, SameBank

SEED = 1808


@cocotb.test()
async def sf_ready_indep(dut):
    b = SfBench(dut, SEED, "sf_ready_indep", watchdog_cycles=100000)
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    gen = Mixed(rng, [SameBank(rng, p, rng.randrange(p.banks), 8, p.sf_ways + 2),
                      DistinctLines(rng, p, valid_p=0.8)], phase=500)
    await b.run(8000, gen, probe_ready_p=0.33, kill_p=0.05, p_alloc=1.0, p_change=0.6)
    await b.drain()
    if p.has_wb and b.n_ready_low == 0:
        b.error("lk_ready_o was never low: its low value was not probed")
    if not p.has_wb and b.n_ready_low:
        b.error(f"lk_ready_o low in {b.n_ready_low} cycles after the sweep; a register-file "
                f"store never lowers it")
    if b.n_ready_probe < 2000:
        b.error(f"only {b.n_ready_probe} probes")
    b.finish()
