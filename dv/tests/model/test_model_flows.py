"""Hand-worked flows of doc/coherent_port.rst ("Flows") and doc/protocol.rst rows.

Grants, ack counts and data sources are typed in from the documents; initial line contents
come from the shared memory pattern, written data is chosen by the test.
"""

from dv.env.ehn_defs import D
from model_trace import Trace

A = 0x1000
D1 = bytes(range(64))
D2 = bytes(range(100, 164))


def read_miss(t, port, txnid, hid, addr, grant, data):
    t.req(port, txnid, D.REQ_GETS, addr)
    t.mem_read(hid, addr)
    t.data(port, txnid, hid, grant, 0, data)
    t.comp_ack(port, hid)


def test_read_miss_gs1_grants_e():
    t = Trace()
    read_miss(t, 0, 1, 3, A, D.GRANT_E, t.pattern(A))
    assert t.finish() == []
    assert t.m.stats["row.GS1"] == 1
    assert t.m.stats["data_checks"] == 1


def test_write_back_pm1_then_read_returns_written_data():
    t = Trace()
    t.req(0, 1, D.REQ_GETM, A)
    t.mem_read(4, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.mem_write(0, A, D1)
    t.put_ack(0, 2)
    # PM1 leaves DIR_I: a read from another client is GS1 and returns the written line
    read_miss(t, 1, 9, 5, A, D.GRANT_E, D1)
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GM1", "PM1", "GS1")] == [1, 1, 1]


def test_stale_putm_crossing_fwd_getm_st3():
    t = Trace()
    t.req(0, 1, D.REQ_GETM, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    # owner 0 writes D1 and replaces; requester 1's GetM is serialized first
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.req(1, 7, D.REQ_GETM, A)
    t.snp(0, D.SNP_FWD_GETM, 6, A)
    t.snp_data(0, 6, D1, dirty=True)
    t.data(1, 7, 6, D.GRANT_M, 0, D1)
    t.comp_ack(1, 6)
    t.put_ack(0, 2)         # PutM from a non-holder: ST3, data dropped, no memory write
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GM1", "GM5", "ST3")] == [1, 1, 1]
    assert t.m.stats["puts_placed_early"] == 0


def test_stale_putm_data_written_to_memory_is_an_error():
    t = Trace()
    t.req(0, 1, D.REQ_GETM, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.req(1, 7, D.REQ_GETM, A)
    t.snp(0, D.SNP_FWD_GETM, 6, A)
    t.snp_data(0, 6, D1, dirty=True)
    t.data(1, 7, 6, D.GRANT_M, 0, D1)
    t.comp_ack(1, 6)
    t.mem_write(1, A, D1)
    t.put_ack(0, 2)
    errs = t.finish()
    assert len(errs) == 1 and "memory write the model does not make" in errs[0]


def test_getm_on_shared_line_two_sharers_gm2():
    t = Trace()
    read_miss(t, 0, 1, 3, A, D.GRANT_E, t.pattern(A))
    # MESI GS6: owner 0 (clean E) forwards, both end in S; clean data is not written
    t.req(1, 2, D.REQ_GETS, A)
    t.snp(0, D.SNP_FWD_GETS, 5, A)
    t.snp_data(0, 5, t.pattern(A), dirty=False)
    t.data(1, 2, 5, D.GRANT_S, 0, t.pattern(A))
    t.comp_ack(1, 5)
    # GM2: Inv to both sharers, DATA M with ack count 2 from memory, two relayed INV_ACKs
    t.req(2, 3, D.REQ_GETM, A)
    t.mem_read(8, A)
    t.data(2, 3, 8, D.GRANT_M, 2, t.pattern(A))
    t.snp(0, D.SNP_INV, 8, A)
    t.snp(1, D.SNP_INV, 8, A)
    t.inv_ack(0, 8)
    t.relay_inv_ack(2, 3)
    t.inv_ack(1, 8)
    t.relay_inv_ack(2, 3)
    t.comp_ack(2, 8)
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GS1", "GS6", "GM2")] == [1, 1, 1]


def test_moesi_gs7_owner_keeps_dirty_line_then_puto():
    t = Trace(proto=D.PROTO_MOESI)
    t.req(0, 1, D.REQ_GETM, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(1, 2, D.REQ_GETS, A)
    t.snp(0, D.SNP_FWD_GETS, 5, A)
    t.snp_data(0, 5, D1, dirty=True)          # M -> O, SNP_DIRTY
    t.data(1, 2, 5, D.GRANT_S, 0, D1)        # GS7: DATA S, no write-back
    t.comp_ack(1, 5)
    t.req(0, 3, D.REQ_PUTO, A)
    t.wr_data(0, 3, D1)
    t.mem_write(0, A, D1)
    t.put_ack(0, 3)                           # PO1: DIR_S with sharer 1, data written
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GM1", "GS7", "PO1")] == [1, 1, 1]


def test_mesif_gs8_then_gs13_forwarder_moves():
    t = Trace(proto=D.PROTO_MESIF)
    t.req(0, 1, D.REQ_GETM, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(1, 2, D.REQ_GETS, A)
    t.snp(0, D.SNP_FWD_GETS, 5, A)
    t.snp_data(0, 5, D1, dirty=True)
    t.mem_write(2, A, D1)                     # GS8: wb of the dirty data
    t.data(1, 2, 5, D.GRANT_F, 0, D1)        # requester becomes the forwarder
    t.comp_ack(1, 5)
    t.req(2, 3, D.REQ_GETS, A)
    t.snp(1, D.SNP_FWD_GETS, 6, A)           # GS13: the forwarder (F) forwards, to S
    t.snp_data(1, 6, D1, dirty=False)
    t.data(2, 3, 6, D.GRANT_F, 0, D1)
    t.comp_ack(2, 6)
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GS8", "GS13")] == [1, 1]


def test_rc_getv_putv_gv1_pv1():
    t = Trace(n_ccp=2, classes=[D.CLASS_MESI, D.CLASS_RC])
    t.req(1, 1, D.REQ_GETV, A)
    t.data(1, 1, 2, D.GRANT_V, 0, t.pattern(A))
    t.comp_ack(1, 2)
    be = 0xF0                                 # bytes 4..7 dirty
    t.req(1, 2, D.REQ_PUTV, A)
    t.wr_data(1, 2, D2, be=be)
    merged = bytearray(t.pattern(A))
    merged[4:8] = D2[4:8]
    merged = bytes(merged)
    t.mem_write(0, A, merged, strb=be)
    t.comp(1, 2)
    read_miss(t, 0, 3, 4, A, D.GRANT_E, merged)
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GV1", "PV1", "GS1")] == [1, 1, 1]


def test_putm_answered_after_a_later_read_is_placed_first():
    t = Trace()
    t.req(0, 1, D.REQ_GETM, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    # the PutM is serialized and the line released; the PUT_ACK waits in the queue
    read_miss(t, 1, 5, 6, A, D.GRANT_E, D1)
    t.put_ack(0, 2)
    t.mem_write(0, A, D1)
    assert t.finish() == []
    assert t.m.stats["puts_placed_early"] == 1
    assert [t.m.stats[f"row.{r}"] for r in ("PM1", "GS1")] == [1, 1]


def test_memory_read_error_arrives_poisoned():
    t = Trace()
    t.req(0, 1, D.REQ_GETS, A)
    t.mem_read(3, A, resp=D.AXI_RESP_SLVERR)
    t.data(0, 1, 3, D.GRANT_E, 0, bytes(64), poison=True)
    t.comp_ack(0, 3)
    assert t.finish() == []


def test_memory_read_error_not_poisoned_is_an_error():
    t = Trace()
    t.req(0, 1, D.REQ_GETS, A)
    t.data(0, 1, 3, D.GRANT_E, 0, t.pattern(A))
    t.mem_read(3, A, resp=D.AXI_RESP_DECERR)     # published after the line it fed
    t.comp_ack(0, 3)
    errs = t.finish()
    assert len(errs) == 1 and "poison" in errs[0] and "txnid 1" in errs[0]
