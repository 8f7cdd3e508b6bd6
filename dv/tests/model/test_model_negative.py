"""Each model check fires on a planted fault in a hand-written trace."""

from dv.env.ehn_defs import D
from model_trace import Trace

A = 0x2040
D1 = bytes(range(64))


def test_wrong_grant_state_fires():
    t = Trace()
    t.req(0, 1, D.REQ_GETS, A)
    t.data(0, 1, 3, D.GRANT_S, 0, t.pattern(A))     # GS1 grants E
    t.comp_ack(0, 3)
    errs = t.finish()
    assert t.errors_with("port 0", "txnid 1", "row GS1", "grant: expected E, observed S")
    assert len(errs) == 1


def test_wrong_data_fires():
    t = Trace()
    t.req(0, 1, D.REQ_GETS, A)
    bad = bytearray(t.pattern(A))
    bad[17] ^= 0x40
    t.data(0, 1, 3, D.GRANT_E, 0, bytes(bad))
    t.comp_ack(0, 3)
    errs = t.finish()
    assert t.errors_with("port 0", "txnid 1", "row GS1", "data delivered differs")
    assert len(errs) == 1


def test_second_writer_fires_swmr():
    t = Trace(views=True)
    t.req(0, 1, D.REQ_GETM, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.views[0].set(A, "M")
    t.comp_ack(0, 4)
    # faulty home: a second GetM answered from memory with no Fwd-GetM to the owner
    t.req(1, 2, D.REQ_GETM, A)
    t.data(1, 2, 5, D.GRANT_M, 0, t.pattern(A))
    t.views[1].set(A, "M")
    t.comp_ack(1, 5)
    t.finish()
    assert t.errors_with("row GM5", "forward: expected FGM to port 0")
    assert t.errors_with("SWMR", "write permission")
    assert t.errors_with("port 0", "client view disagrees with the directory")


def test_request_never_answered_fires():
    t = Trace()
    t.req(2, 9, D.REQ_GETS, A)
    errs = t.finish()
    assert len(errs) == 1
    assert t.errors_with("port 2", "txnid 9", "never answered", "row GS1")


def test_answer_twice_fires():
    t = Trace()
    t.req(0, 1, D.REQ_GETS, A)
    t.data(0, 1, 3, D.GRANT_E, 0, t.pattern(A))
    t.data(0, 1, 3, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(0, 3)
    t.finish()
    assert t.errors_with("port 0", "txnid 1", "answered twice")


def test_put_ack_before_data_fires():
    t = Trace()
    t.req(0, 1, D.REQ_GETM, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(0, 2, D.REQ_PUTM, A)
    t.put_ack(0, 2)
    t.wr_data(0, 2, D1)
    t.finish()
    assert t.errors_with("port 0", "txnid 2", "row PM1", "before its WR_DATA")


def test_missing_inv_and_wrong_ack_count_fire():
    t = Trace(proto=D.PROTO_MOESI)
    t.req(0, 1, D.REQ_GETS, A)
    t.data(0, 1, 3, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(0, 3)
    t.req(1, 2, D.REQ_GETS, A)
    t.snp(0, D.SNP_FWD_GETS, 5, A)
    t.snp_data(0, 5, t.pattern(A), dirty=False)    # E -> O in MOESI
    t.data(1, 2, 5, D.GRANT_S, 0, t.pattern(A))    # GS7
    t.comp_ack(1, 5)
    # GM6: owner 0 upgrades in O: Inv to sharer 1, GRANT M with ack count 1
    t.req(0, 3, D.REQ_GETM, A)
    t.grant(0, 3, 6, D.GRANT_M, 0)
    t.comp_ack(0, 6)
    t.finish()
    assert t.errors_with("port 0", "txnid 3", "row GM6", "ack count: expected 1, observed 0")
    assert t.errors_with("row GM6", "snoops the row sends were not seen")


def test_illegal_opcode_answered_with_err():
    t = Trace()
    t.req(0, 1, 9, A)
    t.err(0, 1)
    assert t.finish() == []
    assert t.m.stats["row.CLASS/OPCODE"] == 1


def test_illegal_opcode_left_unanswered_fires():
    t = Trace()
    t.req(0, 1, 9, A)
    t.finish()
    assert t.errors_with("port 0", "txnid 1", "illegal request never answered", "RSPH_ERR")
