"""Requests to different lines proceed in parallel.

Twelve GetS (or as many as there are entries) to different lines, one per cycle into an idle
tracker: no lk_kill_o, entries 0, 1, 2, ... in order, each speculative read on mr_* two cycles
after its T1 (reads in consecutive cycles), all entries valid at once, and each entry frees on
its own completion, out of order (COMP_ACK latencies differ).
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 13


@cocotb.test()
async def parallel(dut):
    env = await new_env(dut, SEED, "parallel", sf_lat=3, rd_lat=(6, 6), comp_lat=(1, 30))
    await env.run(4)
    n = min(12, env.depth)
    lines = set()
    while len(lines) < n:
        lines.add(env.rng.getrandbits(env.line_w))
    reqs = [env.new_req(0, D.REQ_GETS, ln) for ln in sorted(lines)]
    env.queue_source(reqs)
    m = env.model
    await env.run_until(lambda: len(m.all_entries) == n and all(
        e.free is not None for e in m.all_entries), 500)
    es = m.all_entries
    for k, e in enumerate(es):
        assert e.idx == k, f"request {k} in entry {e.idx}"
        assert e.t1 == es[0].t1 + k, "one allocation per cycle"
        assert e.kill is None, f"entry {k} killed though its line has no other entry"
        assert e.mr == [e.t1 + 2], f"entry {k} read in {e.mr}, expected {e.t1 + 2}"
    assert max(e.t1 for e in es) < min(e.free for e in es), "all entries valid at once"
    order = [e.idx for e in sorted(es, key=lambda e: e.free)]
    assert order != sorted(order), "frees expected out of allocation order"
    await env.drain(500)
    env.log.info(env.stats())
