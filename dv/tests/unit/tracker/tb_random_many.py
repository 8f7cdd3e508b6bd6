"""Random traffic to many lines with random backpressure: 4,000 requests on a fixed seed.

Lines: eight per entry (few same-line chains, many entries in parallel). Every cycle is
checked by the model (allocation, hazards, reads, writes, responses, valid/ready rules,
idle_o); the run ends with the tracker idle and every request answered.
"""

import random

import cocotb

from trk_env import params, seed_of
from trk_random import bp_knobs, random_run

SEED = 21


@cocotb.test()
async def random_many(dut):
    seed = seed_of(SEED)
    depth = params()["TRK_DEPTH"]
    await random_run(dut, seed, "random_many", 4000, 8 * depth,
                     **bp_knobs(random.Random(seed)))
