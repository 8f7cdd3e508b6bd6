"""Lookup rate under random non-conflicting traffic. Requirement: "The snoop filter accepts one
lookup per cycle under random non-conflicting traffic." Target: >= 1.0 lookups per cycle.

Traffic (sf_traffic.DistinctLines): lk_valid_i high in every cycle; every line differs from
the lines of the previous 8 lookups, so no lookup is killed; each set is drawn uniformly at
random; half of the lookups go to a line the directory holds (the engine then changes its
state or empties it), half to a line never looked up before (the engine allocates the offered
way while the set has one). Every result is checked against the model as in every other test.
Measured: lookups accepted at the input (lk_valid_i and lk_ready_o high) divided by cycles,
over a window of 12,000 cycles that starts 500 cycles after the reset sweep."""

import cocotb

from sf_bench import SfBench
from sf_traffic import DistinctLines

SEED = 1303
WARMUP = 500
WINDOW = 12000


@cocotb.test()
async def sf_rate(dut):
    b = SfBench(dut, SEED, "sf_rate", watchdog_cycles=40000)
    await b.start()
    await b.reset()
    gen = DistinctLines(b.rng, b.p, valid_p=1.0, reuse_p=0.5)
    await b.run(WARMUP, gen, p_alloc=1.0, p_change=0.6, p_empty=0.4)
    acc = await b.run(WINDOW, gen, p_alloc=1.0, p_change=0.6, p_empty=0.4)
    await b.drain()
    rate = acc / WINDOW
    met = rate >= 1.0
    b.metric(f"sf_lookup_rate {rate:.4f} lookups/cycle target >=1.0 "
             f"{'met' if met else 'MISSED'}")
    dut._log.info(f"window {WINDOW} cycles: {acc} lookups accepted, {b.n_updates} updates "
                  f"in the run, lk_ready_o low in {b.n_ready_low} cycles")
    if b.n_killed:
        b.error(f"{b.n_killed} lookups killed in non-conflicting traffic")
    for cyc, tr in b.ready_low_trace:
        dut._log.info(f"lk_ready_o low in cycle {cyc}; last lookups (cycle, bank, set, "
                      f"updated): {tr}")
    if not met:
        b.error(f"sf_lookup_rate {rate:.4f} below the requirement's 1.0 lookups/cycle: "
                f"lk_ready_o low in cycles {b.ready_low_cycles} (traffic with no conflict; "
                f"the page lets lk_ready_o fall only during the sweep and while all four "
                f"write-buffer entries are in use)")
    b.finish()
