"""act_sf_full: a miss in a full snoop-filter set makes the entry look up again.

The engine answers the first lookup of A (GetS to an untracked line, its line's head, so its
speculative read is on mr_* in T1+2) with act_sf_full and nothing else (act_spec_rd = 0,
act_wait_i = WAIT_NOW). A must not free (it has no answer yet), must offer a second lookup of
its own with lk_spec_rd_o = 0 (the full-set action dropped the speculative data:
doc/units/tracker.rst, Waits), and is then answered normally: DATA from memory with
act_mem_rd, so A has two reads, the second after its second action, both returned before it
frees. B, a later request to A's line, stays parked until A
frees; C, to another line, proceeds at once (no kill, its read in T1+2, its action before
A's second one).

E (GetS) is parked behind D (GetV, same line, which leaves the line untracked). When D frees, E
is woken and looked up with lk_spec_rd_o = 0; the engine answers that lookup with act_sf_full,
E's re-lookup again carries lk_spec_rd_o = 0 (E had no read), and its action asks for the read
(act_mem_rd): E has exactly one read, issued after that action.
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 16


@cocotb.test()
async def sf_full(dut):
    env = await new_env(dut, SEED, "sf_full", sf_lat=2, rd_lat=(6, 6), comp_lat=(2, 2))
    await env.run(4)
    la, lc, ld = (env.rng.getrandbits(env.line_w) for _ in range(3))
    a = env.new_req(0, D.REQ_GETS, la)
    b = env.new_req(1, D.REQ_GETV, la)
    c = env.new_req(1, D.REQ_GETV, lc)
    d = env.new_req(1, D.REQ_GETV, ld)
    e = env.new_req(0, D.REQ_GETS, ld)
    env.pe.force[a.seq] = ["sf_full"]
    env.pe.force[e.seq] = ["sf_full"]
    env.queue_source([a, b, c, d, e])
    m = env.model
    await env.run_until(lambda: len(m.all_entries) == 5 and all(
        x.free is not None for x in m.all_entries), 800)
    ea, eb, ec, ed, ee = m.all_entries
    # A: head with its speculative read issued, then a full set
    assert ea.mr and ea.mr[0] == ea.t1 + 2, f"A's speculative read on mr_* in {ea.mr}"
    assert len(ea.acts) == 2, (
        f"A got {len(ea.acts)} actions; after act_sf_full it must look up again")
    full, final = ea.act_list
    assert full.sf_full and not full.spec_rd and not full.mem_rd, f"A's first action {full}"
    assert len(ea.lookups) == 2 and ea.lookups[1][0] > ea.acts[0]
    assert ea.lookups[1][1] == 0, (
        f"A's re-lookup {ea.lookups[1]}: lk_spec_rd_o must be 0, the full-set action dropped "
        f"the speculative data")
    assert final.rsp == D.RSPK_DATA and not final.spec_rd and final.mem_rd, final
    assert ea.answers == 1
    assert len(ea.mr) == 2 and ea.mr[0] == ea.t1 + 2 and ea.mr[1] > ea.acts[1], (
        f"A's reads {ea.mr}: the speculative one in T1+2, one after its second action "
        f"{ea.acts}")
    assert len(ea.rd_done) == 2 and max(ea.rd_done) < ea.free, (
        f"A's reads returned {ea.rd_done}, free {ea.free}")
    assert eb.kill is not None and eb.lookups[1][0] > ea.free, "B waits for A"
    assert ec.kill is None and len(ec.lookups) == 1 and ec.mr == [ec.t1 + 2], (
        f"C proceeds in parallel: kill {ec.kill}, lookups {ec.lookups}, reads {ec.mr}")
    assert ec.acts[0] < ea.acts[1], (
        f"C's action ({ec.acts[0]}) does not wait for A's re-lookup's ({ea.acts[1]})")
    # E: woken chain head (no read), then a full set
    assert ee.kill is not None and len(ee.lookups) == 3, f"E's lookups {ee.lookups}"
    assert ee.lookups[1][0] > ed.free and ee.lookups[1][1] == 0, (
        f"E's woken lookup {ee.lookups[1]} (D freed in {ed.free}): spec 0")
    assert ee.lookups[2][1] == 0, (
        f"E's re-lookup after act_sf_full {ee.lookups[2]}: lk_spec_rd_o must be 0, E had no "
        f"read")
    full, final = ee.act_list
    assert full.sf_full and final.rsp == D.RSPK_DATA and final.mem_rd, ee.act_list
    assert len(ee.mr) == 1 and ee.mr[0] > ee.acts[1] and len(ee.rd_done) == 1, (
        f"E owes one read, after its last action {ee.acts}: reads {ee.mr}")
    await env.drain(500)
    env.log.info(env.stats())
