"""The enumerator for threads on clients of different models (dv/litmus/litmus_rc.py) and
the runner with thread kinds: hand-worked outcome sets of MP and SB with a release-
consistency thread; the runner on a release-consistency fake agent beside SC fakes passes
every project file, sees an outcome SC forbids where the RC model allows it, and catches an
agent that loses a store at its fence."""

import asyncio
import random
from pathlib import Path

import pytest

from dv.litmus import AsyncioSim, LitmusFailure, kind_outcomes, load_litmus, run_litmus
from dv.litmus.litmus_parser import parse_litmus
from dv.litmus.litmus_sc import sc_outcomes
from fake_rc_port import FakeRcPort
from fake_sc_port import FakeScPort

CASES = Path(__file__).resolve().parents[1] / "cases" / "litmus"
FILES = ["2_2W", "MP", "MP+mfences", "R", "S", "SB", "SB+mfences"]
BASE = 0x4_0000
LIMIT = 0x5_0000


def load(name):
    return load_litmus(CASES / f"{name}.litmus")


def regs(outcomes):
    return {tuple(v for _, v in o) for o in outcomes}


def test_mp_sets_worked_by_hand():
    mp = load("MP")
    keys = ("1:EAX", "1:EBX")
    # both SC: every state but EAX=1, EBX=0 (the message seen without its data)
    assert regs(kind_outcomes(mp, ("SC", "SC"), (0, 1), keys)) == {(0, 0), (0, 1), (1, 1)}
    # the writer on an RC port: its plain stores may reach memory in either order
    assert regs(kind_outcomes(mp, ("RC", "SC"), (0, 1), keys)) == {(0, 0), (0, 1), (1, 0),
                                                                  (1, 1)}
    # the reader on an RC port: with no fence between them its plain loads may be
    # performed out of program order (x before y), so the message can be seen without
    # its data
    assert regs(kind_outcomes(mp, ("SC", "RC"), (0, 1), keys)) == {(0, 0), (0, 1), (1, 0),
                                                                  (1, 1)}
    # both threads on one RC port share its cache, but each thread's plain accesses may
    # still be performed out of order: every state
    assert regs(kind_outcomes(mp, ("RC", "RC"), (1, 1), keys)) == {(0, 0), (0, 1), (1, 0),
                                                                  (1, 1)}


MP_DEP = """X86 MP+dep
"Message passing whose reader stores the flag it read: the store waits for its load."
{ x=0; y=0; z=0; 1:EAX=0; 1:EBX=0; }
 P0          | P1          ;
 MOV [x],$1  | MOV EAX,[y] ;
 MFENCE      | MOV [z],EAX ;
 MOV [y],$1  | MOV EBX,[x] ;
exists (1:EAX=1 /\\ 1:EBX=0)
"""


def test_rc_fences_order_plain_accesses():
    """An MFENCE between them keeps an RC thread's accesses in program order: MP with
    fences on both sides forbids the message without its data for every placement."""
    mp = load("MP+mfences")
    keys = ("1:EAX", "1:EBX")
    for kinds, ports in ((("SC", "RC"), (0, 1)), (("RC", "SC"), (0, 1)),
                         (("RC", "RC"), (0, 1)), (("RC", "RC"), (1, 1))):
        assert regs(kind_outcomes(mp, kinds, ports, keys)) == {(0, 0), (0, 1), (1, 1)}, \
            (kinds, ports)


def test_rc_register_dependency_does_not_order_other_locations():
    """A store of the loaded register waits for its load, but the load of x does not
    depend on either: it may still be performed first (1:EAX=1, 1:EBX=0 allowed), and the
    store of z always carries the value EAX got."""
    mp = parse_litmus(MP_DEP)
    out = kind_outcomes(mp, ("SC", "RC"), (0, 1), ("1:EAX", "1:EBX", "z"))
    assert {(a, b) for a, b, _ in regs(out)} == {(0, 0), (0, 1), (1, 0), (1, 1)}
    assert all(a == z for a, _, z in regs(out))


def test_sb_sets_worked_by_hand():
    sb, sbf = load("SB"), load("SB+mfences")
    keys = ("0:EAX", "1:EAX")
    every = {(0, 0), (0, 1), (1, 0), (1, 1)}
    assert regs(kind_outcomes(sb, ("SC", "SC"), (0, 1), keys)) == every - {(0, 0)}
    # an RC store stays in its port's cache while the other thread loads
    assert regs(kind_outcomes(sb, ("RC", "SC"), (0, 1), keys)) == every
    # MFENCE is a release then an acquire: both stores are visible before the loads
    assert regs(kind_outcomes(sbf, ("RC", "RC"), (0, 1), keys)) == every - {(0, 0)}


@pytest.mark.parametrize("name", FILES)
def test_all_sc_kinds_equal_the_sc_enumeration(name):
    t = load(name)
    n = len(t.threads)
    assert kind_outcomes(t, ("SC",) * n, tuple(range(n))) == sc_outcomes(t, t.all_keys())


def run_mixed(test, reps, seed, lose=False):
    sim = AsyncioSim()
    memory = {}
    rng = random.Random(seed ^ 0x3C)
    agents = {0: FakeRcPort(0, memory, sim, rng, lose_on_fence=lose),
              1: FakeScPort(1, memory, sim, rng), 2: FakeScPort(2, memory, sim, rng)}
    kinds = {0: "RC", 1: "SC", 2: "SC"}
    return asyncio.run(run_litmus(test, agents, sim, reps, seed, BASE, LIMIT, kinds=kinds,
                                  raise_on_forbidden=False))


@pytest.mark.parametrize("name", FILES)
def test_rc_fake_passes_every_file_with_kinds(name):
    result = run_mixed(load(name), 300, 11)
    assert result.ok, result.summary()
    assert result.by_kinds


def test_rc_writer_shows_the_sc_forbidden_mp_state_as_allowed():
    mp = load("MP")
    result = run_mixed(mp, 400, 5)
    assert result.ok, result.summary()
    seen = [o for text, (allowed, hist) in result.by_kinds.items()
            if text.startswith("P0:RC") for o in hist]
    assert any(dict(o)["1:EAX"] == 1 and dict(o)["1:EBX"] == 0 for o in seen), \
        result.summary()


def test_store_lost_at_fence_is_caught():
    result = run_mixed(load("MP"), 300, 7, lose=True)
    assert not result.ok
    with pytest.raises(LitmusFailure):
        sim = AsyncioSim()
        memory = {}
        rng = random.Random(1)
        agents = {0: FakeRcPort(0, memory, sim, rng, lose_on_fence=True),
                  1: FakeScPort(1, memory, sim, rng)}
        asyncio.run(run_litmus(load("MP"), agents, sim, 300, 3, BASE, LIMIT,
                               kinds={0: "RC", 1: "SC"}))
