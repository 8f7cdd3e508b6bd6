"""Result timing and sideband: every result comes exactly SF_LAT = 3 cycles after its lookup
was accepted (doc/units/snoop_filter.rst, Pipelining and Latency), in lookup order, with the
lookup's sideband unchanged, and no result appears in any other cycle. Lookups are spaced 0 to
5 cycles apart (isolated, back-to-back and in short bursts) to random lines of a few sets, with
random kills; the bench checks each result against the model."""

import cocotb

from sf_bench import SfBench
from sf_traffic import SetPool

SEED = 1101


class Spaced:
    def __init__(self, rng, inner):
        self.rng = rng
        self.inner = inner
        self.wait = 0

    def __call__(self, bench):
        if self.wait:
            self.wait -= 1
            return None
        self.wait = self.rng.choice((0, 0, 1, 2, 3, 4, 5))
        return self.inner(bench)


@cocotb.test()
async def sf_latency(dut):
    b = SfBench(dut, SEED, "sf_latency", watchdog_cycles=20000)
    await b.start()
    await b.reset()
    # Sidebands are random SIDE_W-bit values (sf_bench draws one per lookup).
    gen = Spaced(b.rng, SetPool(b.rng, b.p, b.rng.sample(range(b.p.sf_sets), 4),
                                b.p.sf_ways + 2, valid_p=1.0))
    await b.run(6000, gen, kill_p=0.1)
    await b.drain()
    assert b.n_results > 500, f"only {b.n_results} results"
    b.finish()
