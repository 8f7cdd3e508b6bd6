"""The litmus runner on pure-Python agents: an SC memory passes every project file; a
store-buffer memory that lets stores be reordered and hides them from other ports (the
control of the reference document's Section VIII-B cross validation) is caught on every
unfenced shape, and passes the MFENCE variant."""

import asyncio
import random
from pathlib import Path

import pytest

from dv.litmus import (AsyncioSim, LitmusFailure, LitmusSchedule, line_addresses,
                       load_litmus, parse_litmus, run_litmus, sc_outcomes)
from fake_sc_port import FakeScPort
from fake_store_buffer_port import FakeStoreBufferPort

CASES = Path(__file__).resolve().parents[1] / "cases" / "litmus"
FILES = ["2_2W", "MP", "MP+mfences", "R", "S", "SB", "SB+mfences"]
UNFENCED = ["2_2W", "MP", "R", "S", "SB"]
BASE = 0x4_0000
LIMIT = 0x5_0000
REPS = 400


def load(name):
    return load_litmus(CASES / f"{name}.litmus")


def run_sc(test, reps, seed, n_ports=3, **kw):
    sim = AsyncioSim()
    memory = {}
    rng = random.Random(seed ^ 0x5C)
    agents = {p: FakeScPort(p, memory, sim, rng) for p in range(n_ports)}
    result = asyncio.run(run_litmus(test, agents, sim, reps, seed, BASE, LIMIT, **kw))
    return result, agents, memory


def run_store_buffer(test, reps, seed, n_ports=2, **kw):
    sim = AsyncioSim()
    memory = {}
    rng = random.Random(seed ^ 0x5B)
    agents = {p: FakeStoreBufferPort(p, memory, sim, rng) for p in range(n_ports)}

    async def main():
        drains = [asyncio.ensure_future(a.drain_loop()) for a in agents.values()]
        try:
            return await run_litmus(test, agents, sim, reps, seed, BASE, LIMIT, **kw)
        finally:
            for a in agents.values():
                a.stopped = True
            await asyncio.gather(*drains)

    return asyncio.run(main())


@pytest.mark.parametrize("name", FILES)
def test_sc_memory_passes_and_reaches_every_sc_state(name):
    t = load(name)
    result, _, _ = run_sc(t, REPS, seed=101)
    assert result.ok, result.summary()
    assert result.repetitions == REPS
    assert sum(result.histogram.values()) == REPS
    # The random delays reach every SC outcome over all keys, not one interleaving.
    assert set(result.histogram) == set(result.allowed), result.summary()
    assert result.cond_seen == 0
    assert not result.cond_holds_sc


@pytest.mark.parametrize("name", UNFENCED)
def test_store_buffer_memory_is_caught(name):
    t = load(name)
    with pytest.raises(LitmusFailure) as exc:
        run_store_buffer(t, REPS, seed=202)
    result = exc.value.result
    assert result.repetitions == REPS            # the run finishes before failing
    assert result.forbidden
    assert all(o not in result.allowed for _, o in result.forbidden)
    # The shape's own exists state is among the forbidden ones observed.
    assert result.cond_seen > 0, result.summary()
    assert "FORBIDDEN" in str(exc.value)


def test_store_buffer_memory_passes_with_mfences():
    result = run_store_buffer(load("SB+mfences"), REPS, seed=202)
    assert result.ok, result.summary()
    assert set(result.histogram) == set(result.allowed), result.summary()


def test_forbidden_reported_without_raising():
    result = run_store_buffer(load("SB"), REPS, seed=202, raise_on_forbidden=False)
    assert not result.ok
    sched, outcome = result.forbidden[0]
    assert dict(outcome)["0:EAX"] == 0 and dict(outcome)["1:EAX"] == 0
    # The repetition's schedule is kept for replay: drawing it again gives the same plan.
    again = LitmusSchedule.draw(load("SB"), sched.rep, sched.seed, [0, 1])
    assert again == sched


def test_fixed_placement_is_used():
    t = load("SB")
    result, agents, _ = run_sc(t, 20, seed=7, n_ports=3, placement={0: 2, 1: 0})
    addrs = line_addresses(t.locations, BASE, LIMIT)
    assert result.ok
    stores_of_one = {p: [(a, v) for op, a, v in ag.log if op == "store" and v == 1]
                     for p, ag in agents.items()}
    assert set(stores_of_one[2]) == {(addrs["x"], 1)}     # P0 stores x=1 on port 2
    assert set(stores_of_one[0]) == {(addrs["y"], 1)}     # P1 stores y=1 on port 0
    assert stores_of_one[1] == []                         # port 1 runs no thread
    assert len(stores_of_one[2]) == 20


def test_random_placement_uses_distinct_ports():
    t = load("MP")
    seen = set()
    for seed in range(50):
        s = LitmusSchedule.draw(t, 0, seed, [0, 1, 2, 3])
        assert s.placement[0] != s.placement[1]
        seen.add((s.placement[0], s.placement[1]))
    assert len(seen) == 12                                # every ordered pair of 4 ports


def test_one_port_carries_both_threads():
    result, _, _ = run_sc(load("SB"), 50, seed=9, n_ports=1)
    assert result.ok


def test_bad_placement_is_rejected():
    with pytest.raises(ValueError):
        LitmusSchedule.draw(load("SB"), 0, 1, [0, 1], placement={0: 0})
    with pytest.raises(ValueError):
        LitmusSchedule.draw(load("SB"), 0, 1, [0, 1], placement={0: 0, 1: 5})


def test_initial_values_are_stored_before_the_threads():
    # Memory starts with a non-zero pattern; the runner must store x=5 and y=0 first.
    t = parse_litmus("X86 init\n{ x=5; }\nP0 ;\nMOV EAX,[x] ;\nMOV EBX,[y] ;\n"
                     "exists (0:EAX=0)\n")
    result, _, memory = run_sc(t, 10, seed=3)
    assert result.ok
    assert dict(result.histogram) == {(("0:EAX", 5), ("0:EBX", 0), ("x", 5), ("y", 0)): 10}


def test_condition_on_an_unwritten_register():
    t = parse_litmus("X86 unw\n{ 0:ECX=4; }\nP0 ;\nMOV [x],$1 ;\n"
                     "exists (0:ECX=4 /\\ 0:EDX=0)\n")
    result, _, _ = run_sc(t, 5, seed=3)
    assert result.ok
    assert result.cond_seen == 5 and result.cond_holds_sc
    assert dict(result.histogram) == {(("0:ECX", 4), ("0:EDX", 0), ("x", 1)): 5}


def test_same_seed_same_result():
    a, _, _ = run_sc(load("MP"), 100, seed=55)
    b, _, _ = run_sc(load("MP"), 100, seed=55)
    assert a.histogram == b.histogram


def test_line_addresses():
    addrs = line_addresses(("y", "x", "z"), 0x1001, 0x2000)
    assert addrs == {"x": 0x1040, "y": 0x1080, "z": 0x10C0}
    assert line_addresses(("x", "y"), 0x1000, 0x3000, line_stride=0x1000) == {
        "x": 0x1000, "y": 0x2000}
    with pytest.raises(ValueError):
        line_addresses(("x", "y"), 0x1000, 0x1080 - 1)
    with pytest.raises(ValueError):
        line_addresses(("x",), 0x1000, 0x2000, line_stride=96)


def test_keys_default_to_every_register_and_location():
    result, _, _ = run_sc(load("MP"), 5, seed=1)
    assert result.keys == ("1:EAX", "1:EBX", "x", "y")
    assert result.allowed == sc_outcomes(load("MP"), result.keys)


def test_repetitions_must_be_positive():
    with pytest.raises(ValueError):
        run_sc(load("MP"), 0, seed=1)
