"""The RTL's coherent-port encodings against the testbench's own table of them.

dv/tests/cases/ccp_encodings.txt is typed in from doc/coherent_port.rst (Encodings), never
generated from rtl/include/ehn_defs.vh, which the model, the agents and the tests otherwise
read (dv/env/ehn_defs.py). Checked here:

- every code of the table is a localparam of ehn_defs.vh with the table's value, a declared
  range of the table's width and a sized literal of that width;
- every localparam of the include file in a coherent-port code family (REQ_, SNP_, RSPH_,
  RSPC_, DATH_, DATC_, GRANT_, CRD_, AOP_, ASIZE_) is in the table, but for the listed
  home-internal codes;
- the table's codes are distinct within each family, and fit their width;
- the table agrees with the name and value pairs of the page's Encodings section;
- the comparison fails for an include file with two values swapped, a wrong width, or a
  code missing.
"""

import re
from pathlib import Path

import pytest

from dv.env.ehn_defs import _LP, _SIZED, _value

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases" / "ccp_encodings.txt"
DEFS = ROOT / "rtl" / "include" / "ehn_defs.vh"
PAGE = ROOT / "doc" / "coherent_port.rst"
FAMILIES = ("REQ_", "SNP_", "RSPH_", "RSPC_", "DATH_", "DATC_", "GRANT_", "CRD_", "AOP_",
            "ASIZE_")
# codes of those families that are not coherent-port encodings, with the reason
NOT_ON_THE_PORT = {
    "REQ_EVICT": "home-internal opcode of a victim entry, never on the REQ link "
                 "(doc/protocol.rst, Messages)",
    "REQ_RMV_I": "home-internal opcode of the error completion's directory repair (RmvI), "
                 "never on the REQ link (doc/protocol.rst, Messages)",
    "REQ_RMV_S": "home-internal opcode of the error completion's directory repair (RmvS), "
                 "never on the REQ link (doc/protocol.rst, Messages)",
}
_RANGE = re.compile(r"^\s*localparam\s+\[\s*([^\]:]+?)\s*:\s*0\s*\]\s*(\w+)\s*=")


def read_cases(path=CASES):
    """{name: (width, value)} of the typed-in table."""
    out = {}
    for n, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        parts = line.split()
        if len(parts) != 3:
            raise ValueError(f"{path.name}:{n}: expected 'name width value', got {line!r}")
        name, width, value = parts[0], int(parts[1]), int(parts[2])
        if name in out:
            raise ValueError(f"{path.name}:{n}: {name} listed twice")
        out[name] = (width, value)
    return out


def read_defs(text):
    """{name: (range width or None, literal size or None, value)} of every localparam."""
    known, out = {}, {}
    for line in text.splitlines():
        m = _LP.match(line)
        if not m:
            continue
        name, raw = m.group(1), m.group(2).strip()
        value = _value(raw, known)
        known[name] = value
        rng = _RANGE.match(line)
        width = None
        if rng:
            width = _value(rng.group(1), known) + 1
        lit = _SIZED.match(raw)
        size = int(lit.group(1)) if lit and lit.group(1) else None
        out[name] = (width, size, value)
    return out


def compare(cases, defs):
    """Problems between the table and the include file's localparams (empty: they agree)."""
    probs = []
    for name, (width, value) in cases.items():
        if name not in defs:
            probs.append(f"{name}: in the table, not in ehn_defs.vh")
            continue
        d_width, d_size, d_value = defs[name]
        if d_value != value:
            probs.append(f"{name}: ehn_defs.vh value {d_value}, table {value}")
        if d_width != width:
            probs.append(f"{name}: ehn_defs.vh declared width {d_width}, table {width}")
        if d_size is not None and d_size != width:
            probs.append(f"{name}: ehn_defs.vh literal size {d_size}, table width {width}")
    for name in defs:
        if name.startswith(FAMILIES) and name not in cases and name not in NOT_ON_THE_PORT \
                and not name.endswith("_W"):
            probs.append(f"{name}: in ehn_defs.vh, not in the table")
    return probs


def page_pairs(text):
    """{name: value} of the page's Encodings section (tables and 'NAME value' prose)."""
    sec = text.split("\nEncodings\n---------\n", 1)
    if len(sec) != 2:
        raise ValueError("doc/coherent_port.rst has no Encodings section")
    body = sec[1].split("\n-----", 1)[0]
    pat = r"\b((?:%s)[A-Z0-9_]+)\s+(\d+)\b" % "|".join(FAMILIES)
    pairs = {}
    for name, value in re.findall(pat, body):
        pairs.setdefault(name, int(value))
    return pairs


def test_table_matches_ehn_defs():
    probs = compare(read_cases(), read_defs(DEFS.read_text()))
    assert probs == [], "\n".join(probs)


def test_table_codes_distinct_and_in_range():
    cases = read_cases()
    assert len(cases) == 46
    seen = {}
    for name, (width, value) in cases.items():
        fam = next(f for f in FAMILIES if name.startswith(f))
        assert 0 <= value < (1 << width), f"{name}: {value} does not fit {width} bits"
        assert (fam, value) not in seen, f"{name} and {seen[(fam, value)]} share {value}"
        seen[(fam, value)] = name


def test_table_agrees_with_the_page():
    cases = read_cases()
    page = page_pairs(PAGE.read_text())
    assert {k: v for k, (_, v) in cases.items()} == page


def _swap(text, a, b):
    """The include text with the values of localparams a and b exchanged."""
    va = re.search(r"\b%s\s*=\s*([^;]+);" % a, text).group(1)
    vb = re.search(r"\b%s\s*=\s*([^;]+);" % b, text).group(1)
    text = re.sub(r"\b(%s\s*=\s*)[^;]+;" % a, lambda m: m.group(1) + vb + ";", text)
    return re.sub(r"\b(%s\s*=\s*)[^;]+;" % b, lambda m: m.group(1) + va + ";", text)


@pytest.mark.parametrize("a,b", [("REQ_GETS", "REQ_GETM"), ("RSPH_COMP", "RSPH_GRANT"),
                                 ("GRANT_S", "GRANT_E"), ("DATC_SNP_CLEAN", "DATC_SNP_DIRTY"),
                                 ("AOP_SMIN", "AOP_UMIN"), ("SNP_FWD_GETM", "SNP_INV")])
def test_swapped_values_fail(a, b):
    probs = compare(read_cases(), read_defs(_swap(DEFS.read_text(), a, b)))
    assert any(p.startswith(f"{a}: ehn_defs.vh value") for p in probs)
    assert any(p.startswith(f"{b}: ehn_defs.vh value") for p in probs)


def test_wrong_width_and_missing_code_fail():
    text = DEFS.read_text()
    wide = text.replace("RSPC_SNP_ACK  = 3'd1", "RSPC_SNP_ACK  = 4'd1")
    assert wide != text
    assert any("RSPC_SNP_ACK: ehn_defs.vh literal size 4" in p
               for p in compare(read_cases(), read_defs(wide)))
    gone = re.sub(r"^.*\bGRANT_NONE\b.*$", "", text, flags=re.M)
    assert "GRANT_NONE: in the table, not in ehn_defs.vh" in \
        compare(read_cases(), read_defs(gone))
    extra = text + "\nlocalparam [CCP_GRANT_W-1:0] GRANT_X = 3'd6;\n"
    assert "GRANT_X: in ehn_defs.vh, not in the table" in \
        compare(read_cases(), read_defs(extra))
