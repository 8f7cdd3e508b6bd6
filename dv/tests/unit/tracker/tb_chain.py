"""Three requests to one line in consecutive cycles: the worked example of doc/units/tracker.rst.

A (GetV, port 1) is the head: lookup in T1, read on mr_* in T1+2. B (GetS, port 0) and C (PutM,
port 0, after B made port 0 the owner) find the line valid: lk_kill_o in their T2, parked in
arrival order, no memory read while the earlier entry is valid. When A frees (cycle f) B is
woken and offers its re-lookup in f+3 with lk_spec_rd_o = 0; its action asks for the memory
read; when B frees (cycle g) C re-looks up in g+3, writes back and is answered PUT_ACK. Then a
fourth request to the line finds no entry (no kill).
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 12


@cocotb.test()
async def chain(dut):
    env = await new_env(dut, SEED, "chain", sf_lat=2, rd_lat=(8, 8), comp_lat=(2, 2),
                        wr_lat=(3, 3))
    await env.run(4)
    line = env.rng.getrandbits(env.line_w)
    a = env.new_req(1, D.REQ_GETV, line)
    b = env.new_req(0, D.REQ_GETS, line)
    c = env.new_req(0, D.REQ_PUTM, line)
    env.queue_source([a, b, c])
    m = env.model
    await env.run_until(lambda: len(m.all_entries) == 3 and all(
        e.free is not None for e in m.all_entries), 400)
    ea, eb, ec = m.all_entries
    assert [ea.idx, eb.idx, ec.idx] == [0, 1, 2], "entries 0, 1, 2 in an idle tracker"
    assert eb.t1 == ea.t1 + 1 and ec.t1 == eb.t1 + 1, "admitted in consecutive cycles"
    assert ea.kill is None and ea.mr == [ea.t1 + 2]
    assert eb.kill == eb.t1 + 1 and ec.kill == ec.t1 + 1, "lk_kill_o in T2 of B and C"
    assert eb.pred is ea and ec.pred is eb, "C is linked behind B (the tail), not A"
    assert eb.lookups[1] == (ea.free + 3, 0), (
        f"B re-lookup {eb.lookups[1:]}, expected (A free {ea.free} + 3, spec 0)")
    assert eb.act.mem_rd and eb.mr and eb.mr[0] > ea.free, "B reads after A frees"
    assert ec.lookups[1] == (eb.free + 3, 0), (
        f"C re-lookup {ec.lookups[1:]}, expected (B free {eb.free} + 3, spec 0)")
    assert ec.act.mem_wr and ec.act.rsp == D.RSPK_PUT_ACK, f"C action {ec.act}"
    assert not ec.mr, "a PutM reads nothing"
    assert ec.rsp_load > ec.mw_done, "PUT_ACK after the write is done"
    await env.run(3)
    d = env.new_req(1, D.REQ_GETV, line)
    env.queue_source([d])
    await env.run_until(lambda: len(m.all_entries) == 4, 50)
    await env.run(3)
    assert m.all_entries[3].kill is None, "the line has no entry after C freed"
    await env.drain(500)
    env.log.info(env.stats())
