"""Shared body of the random-traffic tests: a RandomTraffic source, random backpressure on
every ready input, a snoop-filter latency drawn from 1 to 4, then a drain to idle with every
request answered."""

from trk_env import new_env
from trk_traffic import RandomTraffic


async def random_run(dut, seed, name, n_req, n_lines, **knobs):
    env = await new_env(dut, seed, name, **knobs)
    await env.run(4)
    traffic = RandomTraffic(env, n_req, n_lines)
    env.source = traffic
    await env.run_until(traffic.done, 60 * n_req)
    await env.drain(20000)
    m = env.model
    assert len(m.all_entries) == n_req, (
        f"{n_req} requests made, {len(m.all_entries)} admitted")
    assert all(e.free is not None for e in m.all_entries)
    env.log.info(env.stats())
    return env


def bp_knobs(rng, heavy=True, p_sf_full=0.0):
    """Backpressure and latency knobs for one random test (drawn from the test's seed).
    act_sf_full is off unless asked for: tb_random_sf_full runs it on its own, so that a fault
    in the re-lookup after act_sf_full does not hide the other checks of the random tests."""
    return dict(sf_lat=rng.randint(1, 4), p_lk=0.75 if heavy else 1.0,
                p_mr=0.6 if heavy else 1.0, p_mw=0.6 if heavy else 1.0,
                p_rsp=0.6 if heavy else 1.0, p_burst=0.004 if heavy else 0.0,
                rd_lat=(3, 40), wr_lat=(1, 20), comp_lat=(1, 12), owner_lat=(3, 25),
                p_sf_full=p_sf_full)
