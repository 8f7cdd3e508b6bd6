"""The snoop-filter storage model (dv/tests/unit/snoop_filter/sf_model.py), which the unit
bench and the top-level directory-error forces (dv/tests/top/ehn_sf_inject.py) use, against
the figures of doc/units/snoop_filter.rst (Entry and row layout), typed in here: per
configuration the state word's data, check and code bits, the tag word's, the way, the PLRU
code word's place and the row width; and the position of each field in a way's bits.
"""

import importlib.util
from pathlib import Path

import pytest

SF_MODEL = Path(__file__).resolve().parents[1] / "unit" / "snoop_filter" / "sf_model.py"

# (N_CCP, SF_SETS, SF_WAYS, PA_W): state word data/check/code, tag word data/check/code,
# way, PLRU code word low bit, row width (the page's table)
PAGE = {
    "soc-cluster": ((8, 2048, 16, 40), (15, 6, 21), (24, 6, 30), 51, 816, 837),
    "edge-pair": ((2, 64, 4, 40), (9, 5, 14), (29, 7, 36), 50, 200, 213),
}


def _model():
    spec = importlib.util.spec_from_file_location("sf_model_layout", SF_MODEL)
    mod = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mod)
    return mod


@pytest.mark.parametrize("cfg", sorted(PAGE))
def test_widths_follow_the_page(cfg):
    m = _model()
    (n, sets, ways, pa), st, tg, way, plru_lo, row = PAGE[cfg]
    p = m.SfParams(n, sets, ways, pa, 24)
    assert (p.meta_w, p.st_cw - p.meta_w, p.st_cw) == st
    assert (p.tg_w, p.tg_cw - p.tg_w, p.tg_cw) == tg
    assert p.ent_cw == way
    assert p.ent_cw * p.sf_ways == plru_lo
    assert p.row_w == row


def test_way_fields_in_place():
    """edge-pair: state word data {sharers [1:0], owner [5:2], state [8:6]} at way bits
    [8:0], its 5 check bits at [13:9]; tag word data {valid [0], tag [28:1]} at way bits
    [42:14], its 7 check bits at [49:43]."""
    m = _model()
    p = m.SfParams(2, 64, 4, 40, 24)
    tag = 0xABC_DEF1 & ((1 << 28) - 1)
    code = p.way_code(tag, m.DIR_EM, 1, 0b10)
    assert code & 0b11 == 0b10
    assert (code >> 2) & 0xF == 1
    assert (code >> 6) & 0x7 == m.DIR_EM
    assert (code >> 14) & 1 == 1
    assert (code >> 15) & ((1 << 28) - 1) == tag
    st, tg = p.way_words(code)
    assert p.way_classify(code) == ("ok", "ok")
    assert m.secded_classify(st ^ 0b1, p.meta_w) == "corr"
    assert p.way_classify(code ^ (0b11 << 2)) == ("uncorr", "ok")
    assert p.way_classify(code ^ (0b11 << 20)) == ("ok", "uncorr")
    assert p.way_code(0, m.DIR_I, 0, 0) == 0          # the reset sweep's empty way
    assert p.state_bits(1)[0] == 50 and p.tag_bits(1)[0] == 64 and p.tag_bits(1)[-1] == 99
