"""act_sf_full while the entry's speculative read still waits in the read selector.

X, Y and then A (GetS to lines 1, 2, 3) are admitted while mr_ready_i is low: X's read holds the
mr_* register and Y's the read selector's stage, so A's T2 read is left flagged as needed
(rd_need). The engine answers A's lookup with act_sf_full. By doc/units/tracker.rst (Victim
entries and waits) the queued read is not cancelled: it is issued like any needed read and its
data dropped, and A requests its re-lookup only after that read's rd_done_valid_i, with
lk_spec_rd_o = 0 (the full-set action dropped the speculative data); the re-lookup's action
asks for a new read (act_mem_rd). Expected: no re-lookup of A while mr_ready_i is low; then
two reads for A, the re-lookup after the first read's return, the second read after the
second action, A answered with DATA and freed after both reads have returned; X and Y one read
each; the tracker idle at the end.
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
    await env.run_until(lambda: len(m.all_entries) == 3 and len(m.all_entries[2].acts) == 1,
                        200)
    # mr_ready_i stays low: A's queued read cannot be issued, so A must not look up again
    await env.run(40)
    ex, ey, ea = m.all_entries
    assert ea.full_rd == ["need"], f"A's read when act_sf_full arrived: {ea.full_rd}"
    assert ea.mr == [], f"no read taken while mr_ready_i is low: {ea.mr}"
    assert len(ea.lookups) == 1 and len(ea.acts) == 1, (
        f"A looked up again while its queued read was not yet returned: {ea.flags()}")
    env.p_mr = 1.0
    await env.drain(1000)
    assert len(ea.lookups) == 2 and ea.lookups[1][1] == 0, (
        f"A's re-lookup {ea.lookups[1:]}: lk_spec_rd_o must be 0, the full-set action "
        f"dropped the speculative data")
    assert len(ea.rd_done) == 2 and ea.lookups[1][0] > ea.rd_done[0], (
        f"A's re-lookup only after its queued read returned: {ea.flags()}")
    assert len(ea.acts) == 2 and ea.act.mem_rd and ea.act.rsp == D.RSPK_DATA, (
        f"second action of A asks for the read: {ea.act_list}")
    assert len(ea.mr) == 2 and ea.mr[1] > ea.acts[1], (
        f"A issues two reads, the second after its second action: {ea.flags()}")
    assert ea.free is not None and ea.free > max(ea.rd_done), (
        f"A frees after both reads returned: {ea.flags()}")
    assert len(ex.mr) == 1 and len(ey.mr) == 1, f"X's reads {ex.mr}, Y's {ey.mr}"
    env.log.info(env.stats())
