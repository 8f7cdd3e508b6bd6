"""Random traffic without backpressure and with slow clients: 4,000 requests, fixed seed.

Every ready is high, so the tracker runs at its full rate; COMP_ACKs come 20 to 200 cycles
after DATA, so the tracker stays full for long stretches (in_ready_o low, requests held by the
ingress and none lost). 64 lines. Ends idle with every request answered.
"""

import random

import cocotb

from trk_env import seed_of
from trk_random import bp_knobs, random_run

SEED = 23


@cocotb.test()
async def random_fast(dut):
    seed = seed_of(SEED)
    knobs = bp_knobs(random.Random(seed), heavy=False)
    knobs["comp_lat"] = (20, 200)
    await random_run(dut, seed, "random_fast", 4000, 64, **knobs)
