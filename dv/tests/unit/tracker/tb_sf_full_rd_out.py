"""act_sf_full while the entry's speculative read is outstanding at the memory.

A (GetS to an untracked line) has its speculative read on mr_* in T1+2; memory answers only 60
cycles later. The engine answers A's lookup with act_sf_full (WAIT_NOW); the full-set action
dropped the speculative data (doc/units/tracker.rst, Waits), so A looks up again with
lk_spec_rd_o = 0 and the second action asks for the read (act_mem_rd). Expected: A has two
reads, the second issued after the second action; A frees in the cycle after the latest of its
reads' returns and its COMP_ACK, and entry A is not reallocated while a read is outstanding
(the AXI read ID is the entry index).
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 27


@cocotb.test()
async def sf_full_rd_out(dut):
    env = await new_env(dut, SEED, "sf_full_rd_out", sf_lat=2, rd_lat=(60, 60),
                        comp_lat=(2, 2), wd_limit=400)
    await env.run(4)
    m = env.model
    a = env.new_req(0, D.REQ_GETS, env.rng.getrandbits(env.line_w))
    env.pe.force[a.seq] = ["sf_full"]
    env.queue_source([a])
    await env.run_until(lambda: m.all_entries and m.all_entries[0].free is not None, 400)
    ea = m.all_entries[0]
    assert ea.full_rd == ["out"], f"A's read when act_sf_full arrived: {ea.full_rd}"
    assert len(ea.lookups) == 2 and ea.lookups[1][1] == 0, (
        f"A's re-lookup {ea.lookups[1:]}: lk_spec_rd_o must be 0, the full-set action dropped "
        f"the speculative data")
    assert len(ea.acts) == 2 and ea.act.mem_rd and ea.act.rsp == D.RSPK_DATA, ea.act_list
    assert len(ea.mr) == 2 and ea.mr[0] == ea.t1 + 2 and len(ea.rd_done) == 2, ea.flags()
    assert ea.mr[1] > ea.acts[1], f"the second read after the second action: {ea.flags()}"
    assert ea.free == max(ea.rd_done + [ea.comp]) + 1, ea.flags()
    await env.drain(1000)
    env.log.info(env.stats())
