"""act_sf_full while the entry's speculative read still waits in the read selector.

X, Y and then A (GetS to lines 1, 2, 3) are admitted while mr_ready_i is low: X's read holds the
mr_* register and Y's the read selector's stage, so A's T2 read is left flagged as needed
(rd_need). The engine answers A's lookup with act_sf_full; A looks up again with
lk_spec_rd_o = 1 (its read is queued: doc/units/tracker.rst, ordering and stalls) and the
engine's second action therefore asks for no read (no act_mem_rd). Then mr_ready_i goes high.
Expected: three reads in all (X, Y and A's one read), A answered with DATA after its read has
returned, and the tracker idle at the end; a second read for A is an error.
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 26


@cocotb.test()
async def sf_full_rd_need(dut):
    env = await new_env(dut, SEED, "sf_full_rd_need", sf_lat=2, rd_lat=(6, 6),
                        comp_lat=(2, 2), wd_limit=400)
    await env.run(4)
    m = env.model
    l1, l2, l3 = (env.rng.getrandbits(env.line_w) for _ in range(3))
    x = env.new_req(0, D.REQ_GETS, l1)
    y = env.new_req(0, D.REQ_GETS, l2)
    a = env.new_req(0, D.REQ_GETS, l3)
    env.pe.force[a.seq] = ["sf_full"]
    env.p_mr = 0.0
    env.queue_source([x, y, a])
    await env.run_until(lambda: len(m.all_entries) == 3 and len(m.all_entries[2].acts) == 2,
                        200)
    ex, ey, ea = m.all_entries
    assert ea.full_rd == ["need"], f"A's read when act_sf_full arrived: {ea.full_rd}"
    assert ea.mr == [], f"no read taken while mr_ready_i is low: {ea.mr}"
    assert len(ea.lookups) == 2 and ea.lookups[1][1] == 1, (
        f"A's re-lookup {ea.lookups[1:]}: lk_spec_rd_o must be 1, its read is queued")
    assert not ea.act.mem_rd and ea.act.rsp == D.RSPK_DATA, (
        f"second action of A asks for no read: {ea.act}")
    env.p_mr = 1.0
    await env.drain(1000)
    assert len(ea.mr) == 1 and len(ea.rd_done) == 1 and ea.rd_done[0] < ea.free, (
        f"A owes one read: reads {ea.mr}, returned {ea.rd_done}, free {ea.free}")
    assert len(ex.mr) == 1 and len(ey.mr) == 1, f"X's reads {ex.mr}, Y's {ey.mr}"
    env.log.info(env.stats())
