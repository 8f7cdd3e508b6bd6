"""Full tracker: in_ready_o low while every request entry is in use, and no request lost.

Every request entry (all but the top max(2, TRK_DEPTH/32) victim entries, doc/units/tracker.rst,
Configuration) gets a GetS to its own line and the clients hold their COMP_ACKs, so no entry
can free. The next request is offered and must wait: in_ready_o and lk_valid_o stay low (the
model checks both every cycle). One COMP_ACK in the middle is released: that entry frees and
the waiting request takes exactly it (the only free request entry) two cycles after it frees,
once its free event is reported (Free event). Then all COMP_ACKs are released and the tracker
drains to idle.
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 15


@cocotb.test()
async def full(dut):
    env = await new_env(dut, SEED, "full", sf_lat=2, rd_lat=(3, 20), p_mr=0.6)
    await env.run(4)
    m = env.model
    ports = [p for p in range(env.n_ccp) if env.port_class(p) == D.CLASS_MESI]
    reqs = []
    lines = set()
    n_req = m.req_entries
    while len(lines) < n_req + 1:
        lines.add(env.rng.getrandbits(env.line_w))
    for k, ln in enumerate(sorted(lines)):
        r = env.new_req(ports[k % len(ports)], D.REQ_GETS, ln)
        env.hold_comp.add(r.seq)
        reqs.append(r)
    extra = reqs[-1]
    env.queue_source(reqs)
    await env.run_until(lambda: len(m.all_entries) == n_req and all(
        e.rd_out == 0 and e.rd_need == 0 for e in m.all_entries), 5000)
    assert sorted(e.idx for e in m.all_entries) == list(range(n_req))
    stalled = 0
    for _ in range(60):
        await env.step()
        if env.cur is extra and not env.last.in_ready:
            stalled += 1
    assert stalled == 60 and len(m.all_entries) == n_req, (
        f"full tracker: the extra request was stalled {stalled} of 60 cycles")
    freed = m.all_entries[n_req // 2]
    env.release_comp(freed.req.seq)
    await env.run_until(lambda: len(m.all_entries) == n_req + 1, 100)
    e = m.all_entries[-1]
    assert e.req is extra, "the waiting request is the one admitted"
    assert e.idx == freed.idx and e.t1 == freed.free + 2, (
        f"admitted into entry {e.idx} in cycle {e.t1}; expected entry {freed.idx} in "
        f"{freed.free + 2} (two cycles after it freed: its free event first)")
    for r in reqs:
        env.release_comp(r.seq, delay=env.rng.randint(1, 40))
    await env.drain(5000)
    env.log.info(env.stats())
