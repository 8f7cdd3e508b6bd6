"""Random traffic to four lines with random backpressure: 4,000 requests on a fixed seed.

With four lines almost every request finds its line valid: long wait chains, kills, wakes
(several per cycle), re-lookups taking the lookup slot before new requests, and the full
tracker. Ends with the tracker idle and every request answered.
"""

import random

import cocotb

from trk_env import seed_of
from trk_random import bp_knobs, random_run

SEED = 22


@cocotb.test()
async def random_few(dut):
    seed = seed_of(SEED)
    await random_run(dut, seed, "random_few", 4000, 4, **bp_knobs(random.Random(seed)))
