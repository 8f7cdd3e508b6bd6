"""Back-invalidation (victim entries), error answers and directory errors in the model.

Flows of doc/protocol.rst ("Back-invalidation", "Directory errors", rows EV1 to EV4, PI1 to
PI5) worked by hand: a victim entry's hid is one of the top TRK_VIC_RES = max(2,
TRK_DEPTH/32) tracker entries (doc/units/tracker.rst), here 14 and 15 of TRK_DEPTH 16.
Values are typed in from the documents; line contents come from the memory pattern or the
test's own data.
"""

from dv.env.ehn_defs import D
from model_trace import Trace

A = 0x4000
D1 = bytes(range(64))
VIC = 14


def gets(t, port, txnid, hid, grant, data=None):
    t.req(port, txnid, D.REQ_GETS, A)
    t.mem_read(hid, A)
    t.data(port, txnid, hid, grant, 0, data if data is not None else t.pattern(A))
    t.comp_ack(port, hid)


def getm(t, port, txnid, hid):
    t.req(port, txnid, D.REQ_GETM, A)
    t.mem_read(hid, A)
    t.data(port, txnid, hid, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(port, hid)


def two_sharers(t):
    gets(t, 0, 1, 2, D.GRANT_E)
    # GetS from port 1 on EM owned by port 0: GS6 (MESI), clean data from the owner
    t.req(1, 1, D.REQ_GETS, A)
    t.snp(0, D.SNP_FWD_GETS, 3, A)
    t.snp_data(0, 3, t.pattern(A), dirty=False)
    t.data(1, 1, 3, D.GRANT_S, 0, t.pattern(A))
    t.comp_ack(1, 3)


def test_ev1_invalidates_every_sharer():
    t = Trace()
    two_sharers(t)
    t.snp(0, D.SNP_INV, VIC, A)
    t.snp(1, D.SNP_INV, VIC, A)
    t.inv_ack(1, VIC)
    t.inv_ack(0, VIC)
    gets(t, 2, 5, 4, D.GRANT_E)       # the line is in I again: GS1
    assert t.finish() == []
    assert t.m.stats["row.EV1"] == 1 and t.m.stats["row.GS1"] == 2


def test_ev2_recall_of_dirty_owner_written_to_memory():
    t = Trace()
    getm(t, 0, 1, 2)
    t.snp(0, D.SNP_FWD_GETM, VIC, A)
    t.snp_data(0, VIC, D1, dirty=True)
    t.mem_write(VIC, A, D1)
    t.req(1, 1, D.REQ_GETS, A)
    t.mem_read(3, A)
    t.data(1, 1, 3, D.GRANT_E, 0, D1)  # memory holds the recalled line
    t.comp_ack(1, 3)
    assert t.finish() == []
    assert t.m.stats["row.EV2"] == 1 and t.m.stats["mem_write_checks"] == 1


def test_ev2_recall_not_written_fires():
    t = Trace()
    getm(t, 0, 1, 2)
    t.snp(0, D.SNP_FWD_GETM, VIC, A)
    t.snp_data(0, VIC, D1, dirty=True)
    t.finish()
    assert t.errors_with("memory write never seen", "recalled dirty data")


def test_ev2_clean_recall_writes_nothing():
    t = Trace()
    gets(t, 0, 1, 2, D.GRANT_E)
    t.snp(0, D.SNP_FWD_GETM, VIC + 1, A)
    t.snp_data(0, VIC + 1, t.pattern(A), dirty=False)
    gets(t, 1, 1, 3, D.GRANT_E)
    assert t.finish() == []
    assert t.m.stats["row.EV2"] == 1 and t.m.stats["mem_write_checks"] == 0


def test_putm_crossing_recall_is_stale():
    t = Trace()
    getm(t, 0, 1, 2)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.snp(0, D.SNP_FWD_GETM, VIC, A)       # answered from M, the pre-Put state
    t.snp_data(0, VIC, D1, dirty=True)
    t.mem_write(VIC, A, D1)
    t.put_ack(0, 2)                        # behind the EVICT: ST3, data dropped
    assert t.finish() == []
    assert t.m.stats["row.ST3"] == 1 and t.m.stats["mem_write_checks"] == 1


def test_puts_ahead_of_evict_answered_late():
    t = Trace()
    two_sharers(t)
    t.req(0, 2, D.REQ_PUTS, A)
    t.snp(1, D.SNP_INV, VIC, A)            # the PutS came first (PS1): only port 1 left
    t.inv_ack(1, VIC)
    t.put_ack(0, 2)
    assert t.finish() == []
    assert t.m.stats["row.PS1"] == 1 and t.m.stats["row.EV1"] == 1


def test_getm_upgrade_invalidated_by_evict_gets_gm1():
    t = Trace()
    two_sharers(t)
    t.req(0, 2, D.REQ_GETM, A)             # upgrade from S, waits behind the EVICT
    t.snp(0, D.SNP_INV, VIC, A)
    t.snp(1, D.SNP_INV, VIC, A)
    t.inv_ack(0, VIC)
    t.inv_ack(1, VIC)
    t.mem_read(6, A)
    t.data(0, 2, 6, D.GRANT_M, 0, t.pattern(A))   # GM1: whole line, no Inv
    t.comp_ack(0, 6)
    assert t.finish() == []
    assert t.m.stats["row.EV1"] == 1 and t.m.stats["row.GM1"] == 1


def test_evict_missing_a_sharer_fires():
    t = Trace()
    two_sharers(t)
    t.snp(1, D.SNP_INV, VIC, A)
    t.inv_ack(1, VIC)
    t.finish()
    assert t.errors_with("back-invalidation snoops explained by no directory entry")


def test_evict_of_a_non_holder_fires():
    t = Trace()
    gets(t, 0, 1, 2, D.GRANT_E)
    t.snp(0, D.SNP_FWD_GETM, VIC, A)
    t.snp_data(0, VIC, t.pattern(A), dirty=False)
    t.snp(2, D.SNP_INV, VIC, A)
    t.inv_ack(2, VIC)
    t.finish()
    assert t.errors_with("back-invalidation snoops explained by no directory entry")


def test_illegal_put_answered_err():
    t = Trace()
    gets(t, 0, 1, 2, D.GRANT_E)
    t.req(0, 2, D.REQ_PUTS, A)             # PutS from the EM owner: PI2
    t.err(0, 2)
    t.req(0, 3, D.REQ_PUTO, A)             # PutO in MESI: PI1
    t.wr_data(0, 3, D1)
    t.err(0, 3)
    assert t.finish() == []
    assert t.m.stats["row.PI2"] == 1 and t.m.stats["row.PI1"] == 1
    assert t.m.stats["mem_write_checks"] == 0


def test_err_for_a_legal_request_fires():
    t = Trace()
    t.req(0, 1, D.REQ_GETS, A)
    t.err(0, 1)
    t.finish()
    assert t.errors_with("RSPH_ERR for a request its row GS1 serves")


def test_directory_error_recall_takes_the_line_err_data_unwritten():
    # doc/protocol.rst, Directory errors: the way of A is recoverable (its tag word good);
    # port 0's PutM of A is answered RSPH_ERR, its data released unwritten (port 0 keeps M);
    # the recovery's victim entry recalls A from every MESI-class port in turn: port 0
    # answers SNP_DIRTY (written to memory), port 1 (in I) SNP_ACK
    t = Trace()
    getm(t, 0, 1, 2)
    t.m.expect_dir_error(A)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.err(0, 2)
    t.snp(0, D.SNP_FWD_GETM, VIC, A)
    t.snp_data(0, VIC, D1, dirty=True)
    t.mem_write(VIC, A, D1)
    t.snp(1, D.SNP_FWD_GETM, VIC, A)
    t.snp_ack(1, VIC)
    # the next reader gets the recalled line from memory
    t.req(2, 1, D.REQ_GETS, A)
    t.data(2, 1, 5, D.GRANT_E, 0, D1)
    t.comp_ack(2, 5)
    assert t.finish() == []
    assert t.m.stats["row.DIRERR"] == 1


def test_directory_error_recall_line_written_poisoned_fires():
    t = Trace()
    getm(t, 0, 1, 2)
    t.m.expect_dir_error(A)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.err(0, 2)
    t.mem_write(3, A, D1, poison=True)
    t.finish()
    assert t.errors_with("memory write the model does not make")


def test_directory_error_fenced_err_answer_and_poisoned_write():
    # a line of a fenced set (a tag-lost way in it): RSPH_ERR, the PutM's data written
    # poisoned, no recall
    t = Trace()
    getm(t, 0, 1, 2)
    t.m.expect_dir_error(A, recall=False)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.err(0, 2)
    t.mem_write(3, A, D1, poison=True)
    t.m.expect_fault_line(A)        # port 0 keeps A in M, which the home no longer tracks
    assert t.finish() == []
    assert t.m.stats["row.DIRERR"] == 1


def test_directory_error_fenced_write_without_poison_fires():
    t = Trace()
    getm(t, 0, 1, 2)
    t.m.expect_dir_error(A, recall=False)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.err(0, 2)
    t.mem_write(3, A, D1, poison=False)
    t.finish()
    assert t.errors_with("AWUSER poison")


def test_retried_requests_resent_with_credit():
    # doc/coherent_port.rst, Retry and credit: RETRY (grant field = class, GET 0, PUT 1),
    # later CREDIT, the same request sent again; a retried request's data is discarded
    t = Trace()
    getm(t, 0, 1, 2)
    t.req(0, 5, D.REQ_GETS, A + 64)
    t.retry(0, 5, 0)
    t.req(0, 6, D.REQ_PUTM, A)
    t.wr_data(0, 6, D1)
    t.retry(0, 6, 1)
    t.credit(0, 1)
    t.req(0, 6, D.REQ_PUTM, A)
    t.wr_data(0, 6, D1)
    t.mem_write(3, A, D1)
    t.put_ack(0, 6)
    t.credit(0, 0)
    t.req(0, 5, D.REQ_GETS, A + 64)
    t.mem_read(4, A + 64)
    t.data(0, 5, 4, D.GRANT_E, 0, t.pattern(A + 64))
    t.comp_ack(0, 4)
    assert t.finish() == []
    assert t.m.stats["retries"] == 2 and t.m.stats["mem_write_checks"] == 1
