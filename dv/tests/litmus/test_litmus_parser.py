"""Parser of the herd X86 litmus format: the project's litmus files, the accepted forms,
and an error naming the line for each unsupported or malformed construct."""

from pathlib import Path

import pytest

from dv.litmus import LitmusSyntaxError, load_litmus, parse_litmus
from dv.litmus.litmus_instr import FENCE, LOAD, MOVI, STORE

CASES = Path(__file__).resolve().parents[1] / "cases" / "litmus"
# The litmus files the project writes (names as in the reference document's Section VIII-B,
# plus one MFENCE variant); a missing or extra file fails.
FILES = ["2_2W", "MP", "MP+mfences", "R", "S", "SB", "SB+mfences"]


def test_case_folder_holds_exactly_the_listed_files():
    assert sorted(p.stem for p in CASES.glob("*.litmus")) == sorted(FILES)


@pytest.mark.parametrize("name", FILES)
def test_case_parses(name):
    t = load_litmus(CASES / f"{name}.litmus")
    assert t.arch == "X86"
    assert t.name == name
    assert t.quantifier == "exists"
    assert len(t.threads) == 2
    assert "SC" in t.doc and "forbid" in t.doc
    assert t.locations == ("x", "y")


def test_sb_structure():
    t = load_litmus(CASES / "SB.litmus")
    p0, p1 = t.threads
    assert [(i.op, i.loc, i.value) for i in p0[:1]] == [(STORE, "x", 1)]
    assert (p0[1].op, p0[1].reg, p0[1].loc) == (LOAD, "EAX", "y")
    assert [(i.op, i.loc, i.value) for i in p1[:1]] == [(STORE, "y", 1)]
    assert (p1[1].op, p1[1].reg, p1[1].loc) == (LOAD, "EAX", "x")
    assert t.init == {"x": 0, "y": 0, "0:EAX": 0, "1:EAX": 0}
    assert t.cond == ("and", [("eq", "0:EAX", 0), ("eq", "1:EAX", 0)])
    assert t.cond_keys() == ("0:EAX", "1:EAX")
    assert t.cond_str() == "exists (0:EAX=0 /\\ 1:EAX=0)"


def test_mfence_variant_keeps_the_fence():
    t = load_litmus(CASES / "SB+mfences.litmus")
    assert [i.op for i in t.threads[0]] == [STORE, FENCE, LOAD]
    assert [i.op for i in t.threads[1]] == [STORE, FENCE, LOAD]
    assert t.init == {}


def test_location_in_condition():
    t = load_litmus(CASES / "2_2W.litmus")
    assert t.cond == ("and", [("eq", "x", 2), ("eq", "y", 2)])
    assert t.cond_keys() == ("x", "y")


FULL = r"""
(* a comment before the header *)
X86 ALL+forms
"every accepted form"
Cycle=Rfe PodRR Fre
Relax=
{
  x=1; [y]=0x10;
  0:EAX=7; 1:ECX=3
}
 P0           | P1          ;
 MOV [x],$2   | MOV EAX,[x] ;
 mov ebx,$5   |             ;
 MOV [y],EBX  | MOV EBX,[y] ; (* trailing comment *)
 MFENCE       | mfence      ;
 MOV [z], $ 0 |             ;
locations [x; 1:ECX;]
~exists (1:EAX=2 /\ not (1:EBX=5 \/ [y]=16) /\ ~x=1 \/
         (true /\ 0:EAX=7 /\ false))
"""


def test_every_accepted_form():
    t = parse_litmus(FULL)
    assert t.name == "ALL+forms"
    assert t.doc == "every accepted form"
    assert t.info == {"Cycle": "Rfe PodRR Fre", "Relax": ""}
    assert t.init == {"x": 1, "y": 16, "0:EAX": 7, "1:ECX": 3}
    assert t.locations == ("x", "y", "z")
    p0, p1 = t.threads
    assert [(i.op, i.loc, i.reg, i.value, i.src) for i in p0] == [
        (STORE, "x", None, 2, None), (MOVI, None, "EBX", 5, None),
        (STORE, "y", None, None, "EBX"), (FENCE, None, None, None, None),
        (STORE, "z", None, 0, None)]
    assert [(i.op, i.loc, i.reg) for i in p1] == [
        (LOAD, "x", "EAX"), (LOAD, "y", "EBX"), (FENCE, None, None)]
    assert [i.line for i in p0] == [12, 13, 14, 15, 16]
    assert t.extra_keys == ("x", "1:ECX")
    assert t.quantifier == "~exists"
    assert t.cond == ("or", [
        ("and", [("eq", "1:EAX", 2),
                 ("not", ("or", [("eq", "1:EBX", 5), ("eq", "y", 16)])),
                 ("not", ("eq", "x", 1))]),
        ("and", [("true",), ("eq", "0:EAX", 7), ("false",)])])
    assert t.cond_keys() == ("0:EAX", "1:EAX", "1:EBX", "1:ECX", "x", "y")
    assert t.thread_regs(0) == ["EAX", "EBX"]
    assert t.thread_regs(1) == ["EAX", "EBX", "ECX"]


def test_forall_and_empty_init():
    t = parse_litmus("X86 F\n{}\nP0 ;\nMOV [x],$1 ;\nforall (x=1)\n")
    assert t.quantifier == "forall"
    assert t.init == {} and t.locations == ("x",)
    assert t.cond == ("eq", "x", 1)


def test_values_decimal_with_leading_zero_and_hex():
    t = parse_litmus("X86 V\n{ x=010; y=0X1f; }\nP0 ;\nMOV [x],$0x0A ;\nexists (y=31)\n")
    assert t.init == {"x": 10, "y": 31}
    assert t.threads[0][0].value == 10


def test_condition_without_parentheses_and_tilde_space():
    t = parse_litmus("X86 F\n{ }\nP0 ;\nMOV [x],$1 ;\n~ exists x=0\n")
    assert t.quantifier == "~exists"
    assert t.cond == ("eq", "x", 0)


GOOD = ["X86 T", "{ x=0; }", "P0 | P1 ;", "MOV [x],$1 | MOV EAX,[x] ;",
        "exists (1:EAX=0)"]


def variant(line_no, text):
    """GOOD with line line_no (1-based) replaced by text (None: removed)."""
    lines = list(GOOD)
    if text is None:
        del lines[line_no - 1]
    else:
        lines[line_no - 1] = text
    return "\n".join(lines) + "\n"


def test_good_base_parses():
    assert parse_litmus(variant(1, "X86 T")).name == "T"


# (input, line the error must name, words the message must contain)
BAD = [
    (variant(1, "ARM T"), 1, "architecture"),
    (variant(1, "X86"), 1, "header"),
    (variant(1, "X86 T extra"), 1, "header"),
    ("X86 T\n\"open description\n{ x=0; }\n", 2, "description"),
    ("X86 T\nnot a key line\n{ x=0; }\n", 2, "initial state"),
    ("X86 T\nx=0;\nP0 ;\n", 2, "initial state"),
    (variant(2, "{ x=0; y=0"), 5, "'}'"),
    (variant(2, "{ x=0; } junk"), 2, "after '}'"),
    (variant(2, "{ int x=0; }"), 2, "initial-state item"),
    (variant(2, "{ x=y; }"), 2, "not an integer"),
    (variant(2, "{ x=-1; }"), 2, "negative"),
    (variant(2, "{ x=0x10000000000000000; }"), 2, "64 bits"),
    (variant(2, "{ x=0; x=1; }"), 2, "twice"),
    (variant(2, "{ 0:EZX=0; }"), 2, "not a register"),
    (variant(2, "{ 2:EAX=0; }"), 2, "only 2 threads"),
    (variant(2, "{ EAX=0; }"), 2, "register name"),
    (variant(2, "{ 0:EAX=x; }"), 2, "not an integer"),
    (variant(3, "P0 | P1"), 3, "end with ';'"),
    (variant(3, "P1 | P0 ;"), 3, "P0"),
    (variant(3, "T0 | T1 ;"), 3, "P0"),
    (variant(4, "MOV [x],$1 ;"), 4, "1 cells"),
    (variant(4, "MOV [x],$1 | MOV EAX,[x] | MFENCE ;"), 4, "3 cells"),
    (variant(4, "MOV [x],$1 | MOV EAX,[x]"), 4, "end with ';'"),
    (variant(4, "XCHG [x],EAX | MOV EAX,[x] ;"), 4, "unsupported instruction"),
    (variant(4, "LOCK ADD [x],$1 | MOV EAX,[x] ;"), 4, "unsupported instruction"),
    (variant(4, "L0: MOV [x],$1 | MOV EAX,[x] ;"), 4, "unsupported instruction"),
    (variant(4, "MOV [x],1 | MOV EAX,[x] ;"), 4, "unsupported MOV operands"),
    (variant(4, "MOV [x],$-1 | MOV EAX,[x] ;"), 4, "negative"),
    (variant(4, "MOV [x],$1 | MOV EAX,[EBX] ;"), 4, "indirect"),
    (variant(4, "MOV [x],$1 | MOV EZX,[x] ;"), 4, "unsupported MOV operands"),
    (variant(4, "MOV [x] | MOV EAX,[x] ;"), 4, "two operands"),
    (variant(4, "MFENCE [x] | MOV EAX,[x] ;"), 4, "no operands"),
    (variant(4, "MOV [x],$1 | ;"), 3, "P1 has no instructions"),
    (variant(5, None), 4, "final condition"),
    (variant(5, "exists (2:EAX=0)"), 5, "only 2 threads"),
    (variant(5, "exists (1:EZX=0)"), 5, "not a register"),
    (variant(5, "exists (q=0)"), 5, "location 'q'"),
    (variant(5, "exists (1:EAX=0) junk"), 5, "after the final condition"),
    (variant(5, "exists (1:EAX=0"), 5, "')'"),
    (variant(5, "exists (1:EAX)"), 5, "'='"),
    (variant(5, "exists (1:EAX=x)"), 5, "integer value"),
    (variant(5, "exists (1:EAX=0 & x=1)"), 5, "unexpected text"),
    (variant(5, "exists (1:EAX=0) /\\"), 5, "proposition"),
    (variant(5, "exists (1:EAX=-2)"), 5, "negative"),
    (variant(5, "filter (x=0)"), 5, "filter"),
    (variant(5, "exists"), 5, "proposition"),
    (variant(5, "locations x; exists (x=0)"), 5, "'['"),
    (variant(5, "cond (x=0)"), 5, "end with ';'"),
    ("X86 T\n{ x=0; }\nP0 ;\nMOV [x],$1 ;\n(* open\nexists (x=1)\n", 5, "comment"),
]


@pytest.mark.parametrize("text,line,words", BAD, ids=[f"{b[2]}@{b[1]}" for b in BAD])
def test_error_names_the_line(text, line, words):
    with pytest.raises(LitmusSyntaxError) as exc:
        parse_litmus(text, source="bad.litmus")
    assert exc.value.line == line, str(exc.value)
    assert exc.value.source == "bad.litmus"
    assert f"bad.litmus, line {line}:" in str(exc.value)
    assert words in exc.value.message, str(exc.value)


def test_empty_file_is_an_error():
    with pytest.raises(LitmusSyntaxError):
        parse_litmus("\n\n")
