"""Responses on rsp_*: PUT_ACK after the write, stale Put, PutS, GRANT at once, PutV COMP.

Each flow runs alone (idle tracker, no backpressure) so the documented latencies are exact:
mw_valid_o from a+3 (a: action cycle), PUT_ACK or COMP from d+3 (d: mw_done cycle), GRANT and
PUT_ACK without a write from a+3, wd_rel pulse in a+1; the entry frees when the response is in
the rsp_* register (and COMP_ACK, for GRANT).
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 14


async def one(env, req):
    m = env.model
    n = len(m.all_entries)
    env.queue_source([req])
    await env.run_until(lambda: len(m.all_entries) > n and m.all_entries[n].free is not None
                        and not env.ev, 400)
    await env.run(4)
    return m.all_entries[n]


@cocotb.test()
async def writeback(dut):
    env = await new_env(dut, SEED, "writeback", sf_lat=1, wr_lat=(5, 5), comp_lat=(2, 2))
    await env.run(4)
    l1, l2, l3, l4 = (env.rng.getrandbits(env.line_w) for _ in range(4))
    e = await one(env, env.new_req(0, D.REQ_GETS, l1))
    assert e.act.row == "GS1"
    # PutM from the owner: write, then PUT_ACK after the write is done
    e = await one(env, env.new_req(0, D.REQ_PUTM, l1))
    a = e.acts[0]
    assert e.act.mem_wr and e.act.rsp == D.RSPK_PUT_ACK and not e.act.wd_drop
    assert e.mw == a + 3, f"mw_* in {e.mw}, expected a+3 = {a + 3}"
    assert e.mw_done == e.mw + 5
    assert e.rsp_load == e.mw_done + 3, f"PUT_ACK in {e.rsp_load}, expected d+3"
    assert e.free == e.rsp_load, "PutM frees when its PUT_ACK is in rsp_*"
    assert not e.mr, "no memory read for a PutM"
    # the same PutM again: stale (the line is untracked): data dropped, PUT_ACK at once
    e = await one(env, env.new_req(0, D.REQ_PUTM, l1))
    a = e.acts[0]
    assert e.act.row == "ST3" and e.act.wd_drop and not e.act.mem_wr
    assert e.wd_rel == a + 1, f"wd_rel in {e.wd_rel}, expected a+1 = {a + 1}"
    assert e.mw is None and e.rsp_load == a + 3
    # PutS to an untracked line: PUT_ACK, nothing written or dropped
    e = await one(env, env.new_req(0, D.REQ_PUTS, l2))
    assert e.rsp_load == e.acts[0] + 3 and e.wd_rel is None and e.mw is None
    # GRANT: port 0 owns l3, port 1 reads it (owner to O), port 0 upgrades with GetM
    await one(env, env.new_req(0, D.REQ_GETS, l3))
    await one(env, env.new_req(1, D.REQ_GETV, l3))
    e = await one(env, env.new_req(0, D.REQ_GETM, l3))
    assert e.act.row == "GM6" and e.act.rsp == D.RSPK_GRANT
    assert e.rsp_load == e.acts[0] + 3, f"GRANT in {e.rsp_load}, expected a+3"
    assert e.comp > e.rsp_hs[0] and e.free == max(e.comp, e.rd_done[-1]) + 1
    # PutV to an untracked line: write, then COMP after the write is done
    e = await one(env, env.new_req(1, D.REQ_PUTV, l4))
    assert e.act.rsp == D.RSPK_COMP and e.act.mem_wr
    assert e.mw == e.acts[0] + 3 and e.rsp_load == e.mw_done + 3
    await env.drain(500)
    env.log.info(env.stats())
