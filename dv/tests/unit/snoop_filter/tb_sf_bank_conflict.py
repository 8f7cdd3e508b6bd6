"""Bank conflicts and the write buffer (doc/units/snoop_filter.rst, Ordering and Stalls; Write
buffer): lookups with updates to different sets of one bank, so that writes meet reads of
their bank and are buffered; buffered rows of one set replace each other; lk_ready_o falls
while all SF_WB_DEPTH = 8 entries are in use (Storage: no read is issued while the buffer is
full) and the buffer drains in cycles with no read. Streams:
bursts to 2, 4 and 8 sets of one bank with idle gaps, sustained one-bank traffic, and
two-bank alternation. Every result is checked against the model (a lookup must see a row
that is still in the write buffer). The sustained one-bank rate is logged (the page expects
about one lookup every two cycles; the requirement's target is for non-conflicting traffic
and is measured in tb_sf_rate). A register-file store (Storage: one bank, a read and a write
every cycle, no write buffer) gets the same streams to sets of its one bank, and lk_ready_o
must then stay high after the sweep."""

import cocotb

from sf_bench import SfBench
from sf_traffic import Mixed, SameBank

SEED = 1606


class Bursts:
    def __init__(self, rng, inner, burst, gap):
        self.rng = rng
        self.inner = inner
        self.burst = burst
        self.gap = gap
        self.n = 0

    def __call__(self, bench):
        self.n += 1
        if self.n % (self.burst + self.gap) >= self.burst:
            return None
        return self.inner(bench)


@cocotb.test()
async def sf_bank_conflict(dut):
    b = SfBench(dut, SEED, "sf_bank_conflict", watchdog_cycles=200000)
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    bank = rng.randrange(p.banks)
    master = SameBank(rng, p, bank, 8, p.sf_ways)
    for n_sets in (2, 4, 8):
        for burst, gap in ((4, 4), (6, 3), (12, 12)):
            gen = Bursts(rng, SameBank(rng, p, bank, n_sets, p.sf_ways, like=master), burst,
                         gap)
            await b.run(3000, gen, kill_p=0.05, p_alloc=1.0, p_change=0.7, p_empty=0.3)
    await b.drain()
    low0 = b.n_ready_low
    acc = await b.run(6000, master, p_alloc=1.0,
                      p_change=0.7, p_empty=0.3)
    dut._log.info(f"sustained one-bank traffic: {acc / 6000:.3f} lookups/cycle, "
                  f"lk_ready_o low in {b.n_ready_low - low0} of 6000 cycles")
    await b.drain()
    two = Mixed(rng, [SameBank(rng, p, bank, 4, p.sf_ways, like=master),
                      SameBank(rng, p, (bank + 1) % p.banks, 4, p.sf_ways)], phase=2)
    await b.run(6000, two, kill_p=0.05, bogus_up_p=0.3, p_alloc=1.0, p_change=0.7,
                p_empty=0.3)
    await b.drain()
    if p.has_wb and b.n_ready_low == 0:
        b.error("lk_ready_o never low: the write buffer never filled")
    if not p.has_wb and b.n_ready_low:
        b.error(f"lk_ready_o low in {b.n_ready_low} cycles after the sweep; a register-file "
                f"store has no write buffer and never lowers it")
    b.finish()
