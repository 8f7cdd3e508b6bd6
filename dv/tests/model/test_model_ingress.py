"""The reference model's ingress-error expectations, on hand-written message sequences.

Expected behaviour typed in from doc/units/ingress.rst ("Parity and illegal messages") and
doc/coherent_port.rst ("Retry and credit", "Error response", "Write data"): a REQ dropped
at ingress (bad parity, opcode 9 to 15, crd = 1 with no credit of its class) is answered
RSPH_ERR with the received txnid, after its data if it carries data, and writes nothing; a
crsp with bad parity, opcode 3 to 7 or hid >= TRK_DEPTH is dropped; a cdat line with bad
parity is kept and poisoned; cdat opcode 3 and a WR_DATA id with bit 6 set are dropped.
Recovery (doc/units/ingress.rst, "Recovery"): a misaligned ATOMIC is dropped like an illegal
aop; a request that failed parity pairs with the oldest line by order; a request with data
whose line never came is answered ERR by the pairing bound and a line with no request ERR
with its id, no sooner than the bound the test gives; a corrupted line whose beats carry
different ids never completes.
Each expectation is tried both ways: the home doing what the page says passes, the home
doing otherwise is reported.
"""

from dv.env.ehn_defs import D
from model_trace import FULL_BE, Trace

A = 0x2000
B = 0x2040
D1 = bytes(range(64))


def req(t, port, txnid, opcode, addr, crd=0, bad_par=False):
    t._c(port=port, link="req", opcode=opcode, txnid=txnid, addr=addr, crd=crd,
         bad_par=bad_par)


def crsp(t, port, opcode, hid, bad_par=False):
    t._c(port=port, link="crsp", opcode=opcode, hid=hid, bad_par=bad_par)


def wr_data(t, port, txnid, data, raw_id=None, bad_par=False, opcode=D.DATC_WR_DATA,
            beat1_id=None):
    t._c(port=port, link="cdat", opcode=opcode, txnid=txnid, data=data, be=FULL_BE,
         raw_id=txnid if raw_id is None else raw_id, bad_par=bad_par, beat1_id=beat1_id)


def take_m(t, port, txnid, hid, addr):
    """GetM miss (row GM1): DATA grant M, ack count 0, COMP_ACK."""
    t.req(port, txnid, D.REQ_GETM, addr)
    t.mem_read(hid, addr)
    t.data(port, txnid, hid, D.GRANT_M, 0, t.pattern(addr))
    t.comp_ack(port, hid)


def read_e(t, port, txnid, hid, addr):
    """GetS miss (row GS1): DATA grant E, ack count 0; no COMP_ACK yet."""
    t.req(port, txnid, D.REQ_GETS, addr)
    t.mem_read(hid, addr)
    t.data(port, txnid, hid, D.GRANT_E, 0, t.pattern(addr))


# -- REQ ------------------------------------------------------------------------------
def test_bad_parity_gets_answered_err():
    t = Trace()
    req(t, 0, 56, D.REQ_GETS, A, bad_par=True)
    t.err(0, 56)
    assert t.finish() == []
    assert t.m.stats["row.INGRESS/PARITY"] == 1
    assert t.m.stats["ingress.req.parity"] == 1


def test_bad_parity_gets_served_is_an_error():
    t = Trace()
    req(t, 0, 56, D.REQ_GETS, A, bad_par=True)
    t.mem_read(3, A)
    t.data(0, 56, 3, D.GRANT_E, 0, t.pattern(A))
    t.finish()
    assert t.errors_with("port 0", "txnid 56", "answered a request the home must drop",
                         "parity")


def test_bad_parity_gets_unanswered_is_an_error():
    t = Trace()
    req(t, 0, 56, D.REQ_GETS, A, bad_par=True)
    t.finish()
    assert t.errors_with("txnid 56", "illegal request never answered", "parity")


def test_bad_parity_putm_err_after_its_data_writes_nothing():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    req(t, 0, 58, D.REQ_PUTM, A, bad_par=True)
    wr_data(t, 0, 58, D1)
    t.err(0, 58)
    # the line is still the client's M copy: its real PutM follows and is written
    t.req(0, 3, D.REQ_PUTM, A)
    t.wr_data(0, 3, bytes(64))
    t.mem_write(0, A, bytes(64))
    t.put_ack(0, 3)
    assert t.finish() == []


def test_bad_parity_putm_data_written_is_an_error():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    req(t, 0, 58, D.REQ_PUTM, A, bad_par=True)
    wr_data(t, 0, 58, D1)
    t.mem_write(0, A, D1)
    t.err(0, 58)
    t.finish()
    assert t.errors_with("memory write the model does not make")


def test_bad_parity_putm_err_before_its_data_is_an_error():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    req(t, 0, 58, D.REQ_PUTM, A, bad_par=True)
    t.err(0, 58)
    t.finish()
    assert t.errors_with("txnid 58", "RSPH_ERR for a request with data before its data")


def test_illegal_opcode_served_is_an_error():
    t = Trace()
    req(t, 0, 60, 15, A)
    t.put_ack(0, 60)
    t.finish()
    assert t.errors_with("txnid 60", "answered a request the home must drop", "opcode")


def test_credit_misuse_answered_err():
    t = Trace()
    req(t, 1, 62, D.REQ_GETS, A, crd=1)
    t.err(1, 62)
    assert t.finish() == []
    assert t.m.stats["row.INGRESS/CREDIT"] == 1


def test_credit_misuse_served_is_an_error():
    t = Trace()
    req(t, 1, 62, D.REQ_GETS, A, crd=1)
    t.mem_read(4, A)
    t.data(1, 62, 4, D.GRANT_E, 0, t.pattern(A))
    t.finish()
    assert t.errors_with("txnid 62", "must drop", "credit")


def test_credited_resend_uses_its_credit_once():
    t = Trace()
    t.req(0, 5, D.REQ_GETS, A)
    t.retry(0, 5, D.CRD_GET)
    t.credit(0, D.CRD_GET)
    req(t, 0, 5, D.REQ_GETS, A, crd=1)           # legal: the credit is used
    t.mem_read(3, A)
    t.data(0, 5, 3, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(0, 3)
    req(t, 0, 6, D.REQ_GETS, B, crd=1)           # no credit left: dropped
    t.err(0, 6)
    assert t.finish() == []
    assert t.m.ingress.credits_left(0) == {D.CRD_GET: 0, D.CRD_PUT: 0}


def test_credit_of_other_class_does_not_cover():
    t = Trace()
    t.credit(0, D.CRD_PUT)
    req(t, 0, 6, D.REQ_GETS, B, crd=1)           # a PUT credit does not cover a GetS
    t.err(0, 6)
    assert t.finish() == []
    assert t.m.ingress.credits_left(0)[D.CRD_PUT] == 1


def test_credited_request_with_bad_parity_uses_the_credit():
    t = Trace()
    t.credit(0, D.CRD_GET)
    req(t, 0, 7, D.REQ_GETS, A, crd=1, bad_par=True)
    t.err(0, 7)
    req(t, 0, 8, D.REQ_GETS, B, crd=1)           # the credit went to the dropped one
    t.err(0, 8)
    assert t.finish() == []
    assert t.m.stats["row.INGRESS/PARITY"] == 1
    assert t.m.stats["row.INGRESS/CREDIT"] == 1


# -- client-to-home RSP ---------------------------------------------------------------------
def test_bad_parity_comp_ack_is_dropped():
    t = Trace()
    read_e(t, 0, 1, 3, A)
    crsp(t, 0, D.RSPC_COMP_ACK, 3, bad_par=True)
    assert t.m.active[0], "a COMP_ACK with bad parity closed its request"
    t.comp_ack(0, 3)
    assert t.finish() == []
    assert t.m.stats["ingress.crsp.parity"] == 1


def test_bad_parity_comp_ack_alone_leaves_the_request_open():
    t = Trace()
    read_e(t, 0, 1, 3, A)
    crsp(t, 0, D.RSPC_COMP_ACK, 3, bad_par=True)
    t.finish()
    assert t.errors_with("txnid 1", "COMP_ACK never seen")


def test_illegal_crsp_opcode_and_hid_are_dropped():
    t = Trace(trk_depth=16)
    crsp(t, 0, 5, 0)
    crsp(t, 0, D.RSPC_COMP_ACK, 16)
    assert t.finish() == []
    assert t.m.stats["ingress.crsp.opcode"] == 1
    assert t.m.stats["ingress.crsp.hid"] == 1


def test_comp_ack_for_no_entry_below_trk_depth_still_reported():
    t = Trace(trk_depth=16)
    crsp(t, 0, D.RSPC_COMP_ACK, 15)
    t.finish()
    assert t.errors_with("COMP_ACK hid 15 matches no DATA or GRANT")


# -- client-to-home DAT ---------------------------------------------------------------------
def test_bad_parity_wr_data_is_written_poisoned():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    t.req(0, 3, D.REQ_PUTM, A)
    wr_data(t, 0, 3, D1, bad_par=True)
    t.mem_write(0, A, D1, poison=True)
    t.put_ack(0, 3)
    assert t.finish() == []
    assert t.m.stats["ingress.cdat.parity"] == 1


def test_bad_parity_wr_data_written_clean_is_an_error():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    t.req(0, 3, D.REQ_PUTM, A)
    wr_data(t, 0, 3, D1, bad_par=True)
    t.mem_write(0, A, D1, poison=False)
    t.put_ack(0, 3)
    t.finish()
    assert t.errors_with("AWUSER poison", "expected True")


def test_cdat_opcode_3_and_id_bit_6_are_dropped():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    wr_data(t, 0, 0, bytes(64), opcode=3)
    wr_data(t, 0, 3, bytes(64), raw_id=0x40 | 3)
    t.req(0, 3, D.REQ_PUTM, A)                   # pairs with its own line, not the dropped
    wr_data(t, 0, 3, D1)
    t.mem_write(0, A, D1)
    t.put_ack(0, 3)
    assert t.finish() == []
    assert t.m.stats["ingress.cdat.opcode"] == 1
    assert t.m.stats["ingress.cdat.id"] == 1


# -- recovery ---------------------------------------------------------------------------------
def atomic(t, port, txnid, addr, asize):
    t._c(port=port, link="req", opcode=D.REQ_ATOMIC, txnid=txnid, addr=addr, aop=D.AOP_ADD,
         asize=asize)


def test_misaligned_atomic_answered_err_after_its_data():
    t = Trace()
    atomic(t, 0, 4, A + 2, D.ASIZE_32)
    atomic(t, 1, 5, B + 4, D.ASIZE_64)
    wr_data(t, 0, 4, bytes(64))
    wr_data(t, 1, 5, bytes(64))
    t.err(0, 4)
    t.err(1, 5)
    assert t.finish() == []
    assert t.m.stats["ingress.req.align"] == 2


def test_misaligned_atomic_executed_is_an_error():
    t = Trace()
    atomic(t, 0, 4, A + 1, D.ASIZE_32)
    wr_data(t, 0, 4, bytes(64))
    t.mem_read(3, A)
    t.data(0, 4, 3, D.GRANT_NONE, 0, t.pattern(A))
    t.finish()
    assert t.errors_with("txnid 4", "must drop", "align")


def test_corrupt_txnid_pairs_by_order():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    req(t, 0, 57, D.REQ_PUTM, B, bad_par=True)   # sent as txnid 56, its txnid flipped
    wr_data(t, 0, 56, D1)
    t.err(0, 57)
    t.req(0, 3, D.REQ_PUTM, A)                   # the next write-back pairs with its own
    t.wr_data(0, 3, bytes(64))
    t.mem_write(0, A, bytes(64))
    t.put_ack(0, 3)
    assert t.finish() == []


BOUND = 128


def wait(t, cycles):
    t.cyc += cycles


def test_head_bound_err_without_its_line():
    t = Trace()
    t.m.ingress.bound_min = BOUND
    take_m(t, 0, 1, 2, A)
    t.req(0, 3, D.REQ_PUTM, A)
    wr_data(t, 0, 2, D1, bad_par=True, beat1_id=3)   # beat 0's id corrupt: never completes
    wait(t, BOUND)
    t.err(0, 3)
    t.req(0, 4, D.REQ_PUTM, A)                   # the client still holds M
    t.wr_data(0, 4, D1)
    t.mem_write(0, A, D1)
    t.put_ack(0, 4)
    assert t.finish() == []
    assert t.m.stats["ingress.cdat.split"] == 1
    assert t.m.stats["row.INGRESS/BOUND"] == 1


def test_head_bound_err_too_early_or_without_a_bound_is_an_error():
    for bound, gap in ((BOUND, BOUND // 2), (None, 10 * BOUND)):
        t = Trace()
        t.m.ingress.bound_min = bound
        take_m(t, 0, 1, 2, A)
        t.req(0, 3, D.REQ_PUTM, A)
        wait(t, gap)
        t.err(0, 3)
        t.finish()
        assert t.errors_with("txnid 3", "RSPH_ERR for a request its row"), (bound, gap)


def test_split_line_written_is_an_error():
    t = Trace()
    take_m(t, 0, 1, 2, A)
    t.req(0, 3, D.REQ_PUTM, A)
    wr_data(t, 0, 2, D1, bad_par=True, beat1_id=3)
    t.mem_write(0, A, D1, poison=True)
    t.put_ack(0, 3)
    t.finish()
    assert t.errors_with("answered before its WR_DATA arrived")


def test_orphan_line_answered_err_with_its_id():
    t = Trace()
    t.m.ingress.bound_min = BOUND
    wr_data(t, 0, 60, D1)
    wait(t, BOUND)
    t.err(0, 60)
    assert t.finish() == []
    assert t.m.stats["ingress.cdat.orphan_bound"] == 1


def test_orphan_line_unanswered_is_an_error():
    t = Trace()
    wr_data(t, 0, 60, D1)
    t.finish()
    assert t.errors_with("WR_DATA with no request")


def test_orphan_line_err_too_early_is_an_error():
    t = Trace()
    t.m.ingress.bound_min = BOUND
    wr_data(t, 0, 60, D1)
    t.err(0, 60)
    t.finish()
    assert t.errors_with("ERR answers no outstanding request")


def test_err_for_a_corrupt_orphan_line_is_an_error():
    t = Trace()
    t.m.ingress.bound_min = BOUND
    wr_data(t, 0, 60, D1, bad_par=True)          # its beat 0 failed control parity
    wait(t, BOUND)
    t.err(0, 60)
    t.finish()
    assert t.errors_with("ERR answers no outstanding request")
