"""SC enumerator: outcome sets of the project's litmus files against sets worked out by
hand from the six interleavings of two two-instruction threads, and the verdict of each
final condition under SC."""

from pathlib import Path

import pytest

from dv.litmus import load_litmus, parse_litmus, sc_final_states, sc_outcomes, sc_verdict

CASES = Path(__file__).resolve().parents[1] / "cases" / "litmus"


def load(name):
    return load_litmus(CASES / f"{name}.litmus")


def states(keys, rows):
    return frozenset(tuple(zip(keys, row)) for row in rows)


# Worked by hand. Threads a1 a2 | b1 b2; the six interleavings are a1a2b1b2, a1b1a2b2,
# a1b1b2a2, b1a1a2b2, b1a1b2a2, b1b2a1a2.
# MP: a1 x=1, a2 y=1 | b1 EAX=y, b2 EBX=x -> (1,1) (0,1) (0,1) (0,1) (0,1) (0,0).
MP_SC = states(("1:EAX", "1:EBX"), [(0, 0), (0, 1), (1, 1)])
# SB: a1 x=1, a2 EAX=y | b1 y=1, b2 EAX=x -> (0:EAX,1:EAX) (0,1) (1,1) (1,1) (1,1) (1,1)
# (1,0).
SB_SC = states(("0:EAX", "1:EAX"), [(0, 1), (1, 0), (1, 1)])
# 2_2W: a1 x=2, a2 y=1 | b1 y=2, b2 x=1 -> (x,y) (1,2) (1,1) (1,1) (1,1) (1,1) (2,1).
W22_SC = states(("x", "y"), [(1, 1), (1, 2), (2, 1)])
# R: a1 x=1, a2 y=1 | b1 y=2, b2 EAX=x -> (1:EAX,y) (1,2) (1,1) (1,1) (1,1) (1,1) (0,1).
R_SC = states(("1:EAX", "y"), [(0, 1), (1, 1), (1, 2)])
# S: a1 x=2, a2 y=1 | b1 EAX=y, b2 x=1 -> (1:EAX,x) (1,1) (0,1) (0,1) (0,1) (0,1) (0,2).
S_SC = states(("1:EAX", "x"), [(0, 1), (0, 2), (1, 1)])

HAND = {"MP": MP_SC, "SB": SB_SC, "2_2W": W22_SC, "R": R_SC, "S": S_SC,
        "SB+mfences": SB_SC, "MP+mfences": MP_SC}
# The exists state of every project file is unreachable under SC (each file's description
# says so): the condition does not hold (herd's "No").
FORBIDDEN_STATE = {
    "MP": (("1:EAX", 1), ("1:EBX", 0)),
    "SB": (("0:EAX", 0), ("1:EAX", 0)),
    "2_2W": (("x", 2), ("y", 2)),
    "R": (("1:EAX", 0), ("y", 2)),
    "S": (("1:EAX", 1), ("x", 2)),
    "SB+mfences": (("0:EAX", 0), ("1:EAX", 0)),
    "MP+mfences": (("1:EAX", 1), ("1:EBX", 0)),
}


@pytest.mark.parametrize("name", sorted(HAND))
def test_outcomes_match_hand_sets(name):
    assert sc_outcomes(load(name)) == HAND[name]


@pytest.mark.parametrize("name", sorted(FORBIDDEN_STATE))
def test_exists_is_unreachable_under_sc(name):
    v = sc_verdict(load(name))
    assert v.quantifier == "exists"
    assert not v.reachable
    assert not v.holds
    assert v.witnesses == frozenset()
    assert FORBIDDEN_STATE[name] not in v.outcomes
    # The forbidden state is a state over the condition's keys, with one value per key.
    assert tuple(k for k, _ in FORBIDDEN_STATE[name]) == v.keys


def test_sb_over_every_key():
    t = load("SB")
    keys = t.all_keys()
    assert keys == ("0:EAX", "1:EAX", "x", "y")
    assert sc_outcomes(t, keys) == states(keys, [(0, 1, 1, 1), (1, 0, 1, 1), (1, 1, 1, 1)])


def test_mp_final_states_count():
    # Six interleavings; the final full states: (EAX, EBX) in three combinations, x=y=1.
    finals = sc_final_states(load("MP"))
    assert sorted((f["1:EAX"], f["1:EBX"], f["x"], f["y"]) for f in finals) == [
        (0, 0, 1, 1), (0, 1, 1, 1), (1, 1, 1, 1)]


SB_TEXT = """X86 SBq
{ x=0; y=0; }
 P0          | P1          ;
 MOV [x],$1  | MOV [y],$1  ;
 MOV EAX,[y] | MOV EAX,[x] ;
"""


@pytest.mark.parametrize("cond,reachable,holds", [
    ("exists (0:EAX=1 /\\ 1:EAX=1)", True, True),
    ("exists (0:EAX=0 /\\ 1:EAX=0)", False, False),
    ("~exists (0:EAX=0 /\\ 1:EAX=0)", False, True),
    ("~exists (0:EAX=0)", True, False),
    ("forall (0:EAX=1 \\/ 1:EAX=1)", True, True),
    ("forall (0:EAX=1)", True, False),
    ("forall (not (0:EAX=0 /\\ 1:EAX=0) /\\ x=1 /\\ y=1)", True, True),
    ("exists (x=0)", False, False),
    ("exists (true)", True, True),
    ("forall (false)", False, False),
])
def test_quantifiers_on_sb(cond, reachable, holds):
    v = sc_verdict(parse_litmus(SB_TEXT + cond + "\n"))
    assert (v.reachable, v.holds) == (reachable, holds)


def test_initial_values_register_moves_and_register_stores():
    # P0: EBX=5 (MOV), [y]=EBX, EAX=[x] with x initially 3; P1: ECX=[y], [x]=ECX.
    t = parse_litmus("""X86 regs
{ x=3; 1:ECX=9; 0:EDX=4; }
 P0           | P1           ;
 MOV EBX,$5   | MOV ECX,[y]  ;
 MOV [y],EBX  | MOV [x],ECX  ;
 MOV EAX,[x]  |              ;
exists (0:EAX=0)
""")
    keys = ("0:EAX", "0:EDX", "1:ECX", "x", "y")
    # P1 reads y=0 or 5 and writes it to x; P0's load of x runs before or after that store.
    # b1 before a2: ECX=0, x=0 at the end; P0's load: 3 if before b2, else 0.
    # b1 after a2: ECX=5, x=5; P0's load (a3) after a2: 3 if before b2, else 5.
    assert sc_outcomes(t, keys) == states(keys, [
        (3, 4, 0, 0, 5), (0, 4, 0, 0, 5), (3, 4, 5, 5, 5), (5, 4, 5, 5, 5)])
    assert sc_verdict(t, keys).witnesses == states(keys, [(0, 4, 0, 0, 5)])


def test_keys_must_cover_the_condition():
    with pytest.raises(ValueError):
        sc_verdict(load("SB"), keys=("x",))
