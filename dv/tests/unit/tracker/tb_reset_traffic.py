"""Reset in the middle of random traffic, then clean operation.

Random traffic with backpressure to 16 lines; rst_n is asserted for a few cycles while entries
are valid and chains are parked; afterwards the model restarts empty (the rest of the block is
reset with the tracker) and a second run of random traffic must behave exactly as from a fresh
reset (entry 0 first, no stale entry, response or read) and drain to idle with every request
answered.
"""

import random

import cocotb

from trk_env import new_env, seed_of
from trk_random import bp_knobs
from trk_traffic import RandomTraffic

SEED = 24


@cocotb.test()
async def reset_traffic(dut):
    seed = seed_of(SEED)
    env = await new_env(dut, seed, "reset_traffic", **bp_knobs(random.Random(seed)))
    await env.run(4)
    m = env.model
    for burst in range(3):
        env.source = RandomTraffic(env, 100000, 16)
        await env.run(env.rng.randint(300, 1500))
        assert m.n_live > 1, "reset should hit a busy tracker"
        busy = m.n_live
        await env.reset(env.rng.randint(1, 6))
        env.log.info(f"reset {burst} with {busy} live entries at cycle {env.t}")
    start = len(m.all_entries)
    traffic = RandomTraffic(env, 1500, 16)
    env.source = traffic
    await env.run_until(traffic.done, 100000)
    first = m.all_entries[start]
    assert first.idx == 0, f"first request after reset in entry {first.idx}"
    await env.drain(20000)
    assert all(e.free is not None for e in m.all_entries[start:])
    env.log.info(env.stats())
