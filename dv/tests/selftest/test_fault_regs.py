"""The fault tests' register helpers against figures typed in from doc/units/safety.rst and
doc/registers.rst (pure Python)."""

from dv.env.ehn_fault_regs import CLS, SOURCES, SRC, FaultRegs, tmo_step, tmo_window


class _Env:
    apb = None


def test_time_base_step_and_window_of_the_page():
    # Timeouts: "For the requirements' HN_TMO_SNP = 4096: P = 512, due 4098 to 4609
    # cycles after the snoops were issued."
    assert tmo_step(4096) == 512
    assert tmo_window(4096) == (4098, 4609)
    assert tmo_step(65) == 9              # ceil(65 / 8)
    lo, hi = tmo_window(65)               # within HN_TMO + 2 .. HN_TMO + P + 8
    assert 65 + 2 <= lo and hi <= 65 + 9 + 8


def test_source_numbers_and_base_classes():
    # doc/registers.rst, Fault sources and classes
    order = ["CCP_PARITY", "CCP_ILLEGAL", "SF_CORR", "SF_UNCORR", "REQ_TMO", "SNP_TMO",
             "MEM_TMO", "MEM_RESP", "IOP_PROTO", "DIR_STATE", "CCP_TMO", "DIR_TAG"]
    assert [SRC[n] for n in order] == list(range(12))
    assert {n for n, v in SOURCES.items() if v[0] == "CORR"} == {"SF_CORR"}


def test_class_follows_hn_flt_fatal():
    r = FaultRegs(_Env())
    # reset value of HN_FLT_FATAL: SF_UNCORR, DIR_STATE and DIR_TAG (0xA08)
    assert r.fatal == 0xA08
    assert r.expected_class("SF_UNCORR") == CLS["FATAL"]
    assert r.expected_class("DIR_STATE") == CLS["FATAL"]
    assert r.expected_class("DIR_TAG") == CLS["FATAL"]
    assert r.expected_class("CCP_TMO") == CLS["UNCORR"]
    assert r.expected_class("SNP_TMO") == CLS["UNCORR"]
    assert r.expected_class("SF_CORR") == CLS["CORR"]
    r.fatal = 1 << SRC["SF_CORR"]
    assert r.expected_class("SF_CORR") == CLS["FATAL"]
    assert r.tmo["HN_TMO_SNP"] == 4096 and r.tmo["HN_TMO_REQ"] == 65536
