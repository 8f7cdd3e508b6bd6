"""A GetS to an untracked line into an idle tracker: the pipeline of doc/architecture.rst.

T1 (cycle of in_valid_i & in_ready_o): the lookup is offered in the same cycle, in the lowest
free entry (0), with lk_spec_rd_o = 1; no lk_kill_o in T2; mr_valid_o two cycles after T1; the
engine answers DATA from memory with COMP_ACK expected; the entry frees in the cycle after the
last of read done and COMP_ACK and is allocatable (entry 0 again) in the cycle after that.
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 11


@cocotb.test()
async def read_idle(dut):
    env = await new_env(dut, SEED, "read_idle", sf_lat=2, rd_lat=(10, 10), comp_lat=(3, 3))
    await env.run(4)
    line = env.rng.getrandbits(env.line_w)
    reqs = [env.new_req(0, D.REQ_GETS, line), env.new_req(0, D.REQ_GETM, line ^ 1)]
    env.queue_source(reqs[:1])
    m = env.model
    await env.run_until(lambda: m.all_entries and m.all_entries[0].free is not None, 200)
    e = m.all_entries[0]
    assert e.idx == 0, f"first request in entry {e.idx}, expected 0 (lowest free index)"
    assert e.kill is None and e.head_at == e.t1 + 1, "no hazard expected"
    assert e.mr == [e.t1 + 2], (f"speculative read on mr_* in cycles {e.mr}, expected T1+2 = "
                                f"{e.t1 + 2} (idle budget)")
    assert e.acts == [e.t1 + 3], f"action cycles {e.acts}"
    assert e.act.rsp == D.RSPK_DATA and e.act.expect_comp and not e.act.mem_rd
    assert e.rd_done == [e.mr[0] + 10] and e.comp == e.rd_done[0] + 3
    assert e.free == e.comp + 1, f"free in {e.free}, expected COMP_ACK cycle + 1 = {e.comp + 1}"
    assert not e.rsp_hs, "DATA goes by direct transfer, not on rsp_*"
    await env.run_until(lambda: env.t > e.free + 1, 10)
    env.queue_source(reqs[1:])
    await env.run_until(lambda: len(m.all_entries) == 2, 50)
    e2 = m.all_entries[1]
    assert e2.idx == 0, f"entry 0 free again, but the next request took entry {e2.idx}"
    assert e2.t1 >= e.free + 1
    await env.drain(500)
    env.log.info(env.stats())
