"""I/O bridge unit bench: random bursts of every type, size and strobe pattern on every
port, refused and exclusive bursts, against a home model with random latency, poison and
error answers (iob_bench.py, iob_home.py)."""

import cocotb

from iob_bench import IobBench
from iob_params import params

SEED = 5501


@cocotb.test()
async def iob_random(dut):
    bench = IobBench(dut, SEED, params(), threads=4, ops=60)
    await bench.start()
    await bench.run()
    dut._log.info(f"home: {bench.home.counts}; refused {bench.n_refused}, exclusive "
                  f"{bench.n_excl}")
    assert not bench.errors, "\n".join(bench.errors)
