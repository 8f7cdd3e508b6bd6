"""Events for one entry in one cycle, and two wakes in one cycle.

1. COMP_ACK in the cycle of the action that expects it: not lost; the entry frees when its
   speculative read is done.
2. COMP_ACK and read done for one entry in the same cycle (GetV whose data comes from the owner,
   its speculative read still outstanding): the entry frees in the next cycle.
3. Two chain heads free in the same cycle: both successors are woken, and the wake selector
   offers their re-lookups one per cycle, the older first, from f+3.
"""

import cocotb

from dv.env.ehn_defs import D
from trk_env import new_env

SEED = 17


@cocotb.test()
async def same_cycle(dut):
    env = await new_env(dut, SEED, "same_cycle", sf_lat=2, rd_lat=(6, 6), comp_lat=(1, 1),
                        owner_lat=(4, 4))
    await env.run(4)
    m = env.model
    x, y, z = (env.rng.getrandbits(env.line_w) for _ in range(3))
    # 1: COMP_ACK with the action
    r = env.new_req(0, D.REQ_GETS, x)
    env.comp_with_act.add(r.seq)
    env.queue_source([r])
    await env.run_until(lambda: m.all_entries and m.all_entries[0].free is not None, 200)
    e = m.all_entries[0]
    assert e.comp == e.acts[0], "COMP_ACK driven with the action"
    assert e.free == max(e.comp, e.rd_done[0]) + 1
    # 2: port 0 owns x; port 1's GetV gets owner data (a+4), COMP_ACK a+5 = read done
    await env.run(3)
    r = env.new_req(1, D.REQ_GETV, x)
    env.queue_source([r])
    await env.run_until(lambda: len(m.all_entries) == 2 and m.all_entries[1].free is not None,
                        200)
    e = m.all_entries[1]
    assert e.act.data_src == D.DSRC_OWNER
    assert e.comp == e.rd_done[0], f"COMP_ACK {e.comp} and read done {e.rd_done} coincide"
    assert e.free == e.comp + 1
    # 3: heads on y and z, successors parked; both heads' COMP_ACKs released together
    await env.run(3)
    h1 = env.new_req(0, D.REQ_GETS, y)
    h2 = env.new_req(1, D.REQ_GETV, z)
    s1 = env.new_req(1, D.REQ_GETV, y)
    s2 = env.new_req(0, D.REQ_GETS, z)
    for q in (h1, h2):
        env.hold_comp.add(q.seq)
    env.queue_source([h1, h2, s1, s2])
    await env.run_until(lambda: len(env.held) == 2 and len(m.all_entries) == 6, 300)
    await env.run(10)
    env.release_comp(h1.seq, 2)
    env.release_comp(h2.seq, 2)
    await env.run_until(lambda: all(e.free is not None for e in m.all_entries), 400)
    eh1, eh2, es1, es2 = m.all_entries[2:]
    assert eh1.free == eh2.free, "both heads free in one cycle"
    f = eh1.free
    assert es1.lookups[1][0] == f + 3 and es2.lookups[1][0] == f + 4, (
        f"re-lookups in {es1.lookups[1][0]} and {es2.lookups[1][0]}, expected f+3 = {f + 3} "
        f"for the older and f+4 for the younger")
    await env.drain(500)
    env.log.info(env.stats())
