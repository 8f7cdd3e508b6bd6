"""Random traffic with act_sf_full on 5% of the allocating misses, with backpressure.

As tb_random_many (many lines, 4,000 requests, fixed seed), but the engine stand-in answers
some GetS and GetM to untracked lines with act_sf_full, so those entries look up again while
their speculative read may still wait in the read selector, be on mr_* or be outstanding, and
some woken chain heads meet a full set too. The model checks every re-lookup's lk_spec_rd_o
exactly (0 after a full-set action, doc/units/tracker.rst, Waits), that an entry gets no read
it does not owe, and that no entry frees before every read it owes has been issued once and
has returned. The test fails unless full-set re-lookups and full-set actions with the
speculative read still queued and outstanding occurred.
"""

import random

import cocotb

from trk_env import params, seed_of
from trk_random import bp_knobs, random_run

SEED = 25


@cocotb.test()
async def random_sf_full(dut):
    seed = seed_of(SEED)
    depth = params()["TRK_DEPTH"]
    env = await random_run(dut, seed, "random_sf_full", 4000, 8 * depth,
                           **bp_knobs(random.Random(seed), p_sf_full=0.05))
    cov = env.model.cov
    # a full-set re-lookup always has lk_spec_rd_o = 0 (doc/units/tracker.rst, Waits): the
    # case full_relk_spec1 no longer exists and is not required
    missing = [k for k in ("full_relk_spec0", "full_rd_need", "full_rd_out") if cov[k] == 0]
    assert not missing, f"cases not reached with seed {seed}: {missing}; coverage {cov}"
