"""Rule-table lookups typed in from doc/protocol.rst ("Rule table")."""

from dv.model.ehn_rules import match, relations


def test_gets_rows_by_mode():
    assert match("MESI", "MESI", "I", "GetS", 0, 0, 0).name == "GS1"
    assert match("MESIF", "MESI", "S", "GetS", 0, 0, 1).name == "GS2"
    assert match("MOESI", "MESI", "S", "GetS", 0, 0, 1).name == "GS3"
    assert match("MESI", "MESI", "EM", "GetS", 0, 0, 1).name == "GS6"
    assert match("MOESI", "MESI", "EM", "GetS", 0, 0, 1).name == "GS7"
    assert match("MESIF", "MESI", "EM", "GetS", 0, 0, 1).name == "GS8"
    assert match("MESI", "MESI", "EM", "GetS", 1, 1, 0).illegal


def test_put_rows_and_stale_puts():
    assert match("MESI", "MESI", "EM", "PutM", 1, 1, 0).name == "PM1"
    assert match("MOESI", "MESI", "O", "PutM", 1, 1, 1).name == "PM2"
    assert match("MESI", "MESI", "S", "PutM", 1, 0, 1).name == "ST1"
    assert match("MESI", "MESI", "S", "PutM", 1, 0, 0).name == "ST2"
    assert match("MESI", "MESI", "EM", "PutM", 0, 0, 1).name == "ST3"
    assert match("MESIF", "MESI", "F", "PutS", 1, 1, 1).name == "PS4"


def test_class_and_opcode_checks():
    assert match("MESI", "RC", "I", "GetS", 0, 0, 0).name == "CLASS"
    assert match("MESI", "RC", "I", "GetV", 0, 0, 0).name == "GV1"
    assert match("MESI", "MESI", "I", None, 0, 0, 0).name == "OPCODE"
    assert match("MOESI", "RC", "EM", "GetV", 0, 0, 1).name == "GV2"
    assert match("MESI", "RC", "EM", "GetV", 0, 0, 1).name == "GV3"


def test_relations():
    # owner 2 of DIR_EM, requester 1: H=0 W=0 X=1
    assert relations("EM", 2, frozenset({2}), 1) == (0, 0, 1)
    # DIR_S has no owner field: W=0 even with owner None
    assert relations("S", None, frozenset({1, 3}), 1) == (1, 0, 1)
    assert relations("F", 1, frozenset({1}), 1) == (1, 1, 0)
