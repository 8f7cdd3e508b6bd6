"""act_err: an illegal request records no read, write, response or completion.

An illegal opcode (no speculative read) frees in the cycle after its action. An illegal GetS
(from the line's owner) frees only after its speculative read has returned. Neither gets a
response on rsp_*.
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 18


@cocotb.test()
async def error(dut):
    env = await new_env(dut, SEED, "error", sf_lat=4, rd_lat=(15, 15), comp_lat=(2, 2))
    await env.run(4)
    m = env.model
    x, y = env.rng.getrandbits(env.line_w), env.rng.getrandbits(env.line_w)
    env.queue_source([env.new_req(0, 9, x), env.new_req(0, D.REQ_GETS, y)])
    await env.run_until(lambda: len(m.all_entries) == 2 and all(
        e.free is not None for e in m.all_entries), 300)
    await env.run(3)
    env.queue_source([env.new_req(0, D.REQ_GETS, y)])
    await env.run_until(lambda: len(m.all_entries) == 3 and m.all_entries[2].free is not None,
                        300)
    e0, _, e2 = m.all_entries
    assert e0.act.err and not e0.mr and e0.free == e0.acts[0] + 1
    assert e2.act.err and e2.act.row == "GS5"
    assert e2.mr and e2.rd_done[0] > e2.acts[0] and e2.free == e2.rd_done[0] + 1, (
        f"illegal GetS freed in {e2.free}; its read returned in {e2.rd_done}")
    assert not e0.rsp_hs and not e2.rsp_hs
    await env.drain(500)
    env.log.info(env.stats())
