"""act_err: an illegal request is answered with the error response and records no read, write
or completion (doc/units/tracker.rst, Answers with the error response).

An illegal opcode (no speculative read) and an illegal GetS (from the line's owner; row GS5)
each get RSPH_ERR on rsp_* (txnid; hid, grant and ack count 0; the model checks the payload)
and free once it is loaded; the GetS only after its speculative read has returned too.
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
    assert e0.act.err and e0.act.rsp == D.RSPK_ERR and not e0.mr
    assert e2.act.err and e2.act.row == "GS5" and e2.act.rsp == D.RSPK_ERR
    assert e2.mr and e2.rd_done[0] > e2.acts[0] and e2.free > e2.rd_done[0], (
        f"illegal GetS freed in {e2.free}; its read returned in {e2.rd_done}")
    assert len(e0.rsp_hs) == 1 and len(e2.rsp_hs) == 1, (
        f"one RSPH_ERR each: {e0.rsp_hs}, {e2.rsp_hs}")
    await env.drain(500)
    env.log.info(env.stats())
