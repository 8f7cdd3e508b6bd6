"""Read-modify-write bypass (doc/units/snoop_filter.rst, Read-modify-write bypass): lookups of
one set spaced d = 1 to 7 cycles apart, each with an update (allocate, change, empty), so that
every forwarding case of the page's table (producer accepted d cycles before the consumer)
occurs many times; then two and three sets interleaved. Every later lookup must see every
earlier update (hit fields exact); in the d = 1 and d = 2 cases the offered way and the PLRU
victim follow the page's rules (sf_bench.SfBench.check_miss)."""

import cocotb

from sf_bench import SfBench
from sf_traffic import SetPool

SEED = 1505


class Every:
    """A lookup every `d` cycles from the inner stream."""

    def __init__(self, d, inner):
        self.d = d
        self.n = 0
        self.inner = inner

    def __call__(self, bench):
        self.n += 1
        if self.n % self.d:
            return None
        return self.inner(bench)


@cocotb.test()
async def sf_same_set(dut):
    b = SfBench(dut, SEED, "sf_same_set", watchdog_cycles=200000)
    await b.start()
    await b.reset()
    p, rng = b.p, b.rng
    for d in range(1, 8):
        for probs in ((1.0, 0.5, 0.2), (0.6, 0.3, 0.6)):
            pool = SetPool(rng, p, [rng.randrange(p.sf_sets)], p.sf_ways + 3, valid_p=1.0)
            await b.run(1500 * d, Every(d, pool), p_alloc=probs[0], p_change=probs[1],
                        p_empty=probs[2])
            await b.drain()
    for n_sets in (2, 3):
        pool = SetPool(rng, p, rng.sample(range(p.sf_sets), n_sets), p.sf_ways + 2,
                       valid_p=1.0)
        await b.run(6000, pool, kill_p=0.05, p_alloc=0.9, p_change=0.4, p_empty=0.4)
        await b.drain()
    if b.n_stale_view < 1000:
        b.error(f"only {b.n_stale_view} results with a same-set update in flight")
    b.finish()
