"""Forwarded dirty data written by the home, and the order of Puts whose answers cross.

Hand-worked from doc/architecture.rst ("Direct transfer of forwarded data": a SNP_DIRTY
answer is written to memory when the row has ``wb`` or the requester gets no DATA, the
owner's line before the PutV's bytes), doc/protocol.rst (rows PV1, PV3, PM1, ST3, GS6, GV3;
client behaviour on snoops) and doc/coherent_port.rst (ordering rule 7: a Put's answer may
reach its port after a later transaction on the line was serialized). The configuration is
that of edge-pair: port 0 MESI-class, port 1 release-consistency. Written data is chosen by
the test; initial line contents come from the shared memory pattern.
"""

from dv.env.ehn_defs import D
from model_trace import FULL_BE, Trace

A = 0x3000
D1 = bytes(range(64))                 # port 0's dirty line
D2 = bytes(range(160, 224))           # the PutV's WR_DATA
BE = 0xFF << 40                       # PutV bytes 40..47 dirty
EDGE = [D.CLASS_MESI, D.CLASS_RC]


def merged(base, data, be):
    out = bytearray(base)
    for i in range(64):
        if (be >> i) & 1:
            out[i] = data[i]
    return bytes(out)


def own_m(t, hid=2):
    """Port 0 takes the line in M (GM1 on a miss)."""
    t.req(0, 1, D.REQ_GETM, A)
    t.mem_read(hid, A)
    t.data(0, 1, hid, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, hid)


def own_e(t, hid=2):
    """Port 0 takes the line in E (GS1 on a miss)."""
    t.req(0, 1, D.REQ_GETS, A)
    t.mem_read(hid, A)
    t.data(0, 1, hid, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(0, hid)


def read_back(t, data, hid=9):
    """Port 0 reads the line from memory (GS1): the memory image after the writes."""
    t.req(0, 30, D.REQ_GETS, A)
    t.mem_read(hid, A)
    t.data(0, 30, hid, D.GRANT_E, 0, data)
    t.comp_ack(0, hid)


def putv_meets_dirty_owner(t, second_strb=BE, second_poison=False, fwd_poison=False):
    """PV3: Fwd-GetM to the M owner, SNP_DIRTY; the owner's line, then the PutV's bytes."""
    own_m(t)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, D1, dirty=True, poison=fwd_poison)
    t.mem_write(0, A, D1, strb=FULL_BE, poison=fwd_poison)
    t.mem_write(1, A, merged(D1, D2, BE), strb=second_strb, poison=second_poison)
    t.comp(1, 12)


# ---------------------------------------------------------------- forwarded dirty data
def test_pv3_dirty_owner_two_writes_owner_line_then_putv_bytes():
    t = Trace(n_ccp=2, classes=EDGE)
    putv_meets_dirty_owner(t)
    read_back(t, merged(D1, D2, BE))
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GM1", "PV3", "GS1")] == [1, 1, 1]
    assert t.m.stats["mem_write_checks"] == 2


def test_pv3_second_write_merged_in_buffer_has_all_strobes():
    # the memory interface merges the PutV's bytes over the buffered owner's line
    t = Trace(n_ccp=2, classes=EDGE)
    putv_meets_dirty_owner(t, second_strb=FULL_BE)
    assert t.finish() == []


def test_pv3_poisoned_forward_first_write_poisoned_second_by_merge_only():
    # alone, the PutV's bytes are not poisoned; merged over the poisoned buffered line,
    # which they do not cover whole, they are
    t = Trace(n_ccp=2, classes=EDGE)
    putv_meets_dirty_owner(t, fwd_poison=True)
    assert t.finish() == []
    t = Trace(n_ccp=2, classes=EDGE)
    putv_meets_dirty_owner(t, second_strb=FULL_BE, second_poison=True, fwd_poison=True)
    assert t.finish() == []
    t = Trace(n_ccp=2, classes=EDGE)
    putv_meets_dirty_owner(t, second_poison=True, fwd_poison=True)
    t.finish()
    assert t.errors_with("PutV port 1 txnid 12 row PV3", "AWUSER poison")


def test_pv3_one_merged_write_is_an_error():
    t = Trace(n_ccp=2, classes=EDGE)
    own_m(t)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, D1, dirty=True)
    t.mem_write(0, A, merged(D1, D2, BE), strb=FULL_BE)   # one write only
    t.comp(1, 12)
    t.finish()
    assert t.errors_with("row PV3 forwarded dirty data", "written data differs at bytes [40")
    assert t.errors_with("memory write never seen", "PutV port 1 txnid 12 row PV3)")


def test_pv3_clean_owner_only_the_putv_bytes_are_written():
    t = Trace(n_ccp=2, classes=EDGE)
    own_e(t)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, t.pattern(A), dirty=False)    # E -> I, SNP_CLEAN
    t.mem_write(0, A, merged(t.pattern(A), D2, BE), strb=BE)
    t.comp(1, 12)
    read_back(t, merged(t.pattern(A), D2, BE))
    assert t.finish() == []
    assert t.m.stats["row.PV3"] == 1 and t.m.stats["mem_write_checks"] == 1


def test_pv3_poisoned_clean_forward_does_not_reach_memory():
    # clean forwarded data is never written, so its poison does not reach memory
    t = Trace(n_ccp=2, classes=EDGE)
    own_e(t)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, t.pattern(A), dirty=False, poison=True)
    t.mem_write(0, A, merged(t.pattern(A), D2, BE), strb=BE, poison=False)
    t.comp(1, 12)
    assert t.finish() == []


def test_pv3_clean_owner_line_written_too_is_an_error():
    t = Trace(n_ccp=2, classes=EDGE)
    own_e(t)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, t.pattern(A), dirty=False)
    t.mem_write(0, A, t.pattern(A), strb=FULL_BE)
    t.mem_write(1, A, merged(t.pattern(A), D2, BE), strb=BE)
    t.comp(1, 12)
    t.finish()
    assert t.errors_with("memory write the model does not make")


def test_gv3_dirty_owner_line_written_clean_not():
    # MESI GV3: FGS to the owner, DATA V from the owner's line, wb when SNP_DIRTY
    t = Trace(n_ccp=2, classes=EDGE)
    own_m(t)
    t.req(1, 5, D.REQ_GETV, A)
    t.snp(0, D.SNP_FWD_GETS, 4, A)
    t.snp_data(0, 4, D1, dirty=True)              # M -> S
    t.mem_write(0, A, D1, strb=FULL_BE)
    t.data(1, 5, 4, D.GRANT_V, 0, D1)
    t.comp_ack(1, 4)
    assert t.finish() == []
    assert t.m.stats["row.GV3"] == 1 and t.m.stats["mem_write_checks"] == 1
    t = Trace(n_ccp=2, classes=EDGE)
    own_e(t)
    t.req(1, 5, D.REQ_GETV, A)
    t.snp(0, D.SNP_FWD_GETS, 4, A)
    t.snp_data(0, 4, t.pattern(A), dirty=False)   # E -> S, no write
    t.data(1, 5, 4, D.GRANT_V, 0, t.pattern(A))
    t.comp_ack(1, 4)
    assert t.finish() == []
    assert t.m.stats["row.GV3"] == 1 and t.m.stats["mem_write_checks"] == 0


def test_gs6_dirty_owner_line_written_then_read_from_memory():
    t = Trace(n_ccp=3)
    own_m(t)
    t.req(1, 5, D.REQ_GETS, A)
    t.snp(0, D.SNP_FWD_GETS, 4, A)
    t.snp_data(0, 4, D1, dirty=True)
    t.mem_write(0, A, D1, strb=FULL_BE)
    t.data(1, 5, 4, D.GRANT_S, 0, D1)
    t.comp_ack(1, 4)
    # GS3: a third client reads the line from memory, which holds the written line
    t.req(2, 6, D.REQ_GETS, A)
    t.mem_read(7, A)
    t.data(2, 6, 7, D.GRANT_S, 0, D1)
    t.comp_ack(2, 7)
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("GS6", "GS3")] == [1, 1]


# ---------------------------------------------------------------- Puts answered out of order
def putv_then_stale_putm(t, writes_before_answers=True):
    """The PutV is serialized first (PV3, Fwd-GetM hid 3 to port 0); port 0's PutM then meets
    a line it no longer holds (ST3, data dropped) and its PUT_ACK comes before the COMP."""
    own_m(t)
    t.req(0, 50, D.REQ_PUTM, A)
    t.wr_data(0, 50, D1)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, D1, dirty=True)          # port 0 answers from M, the state before its Put
    if writes_before_answers:
        t.mem_write(0, A, D1, strb=FULL_BE)
        t.mem_write(1, A, merged(D1, D2, BE), strb=BE)
    t.put_ack(0, 50)
    t.comp(1, 12)
    if not writes_before_answers:
        t.mem_write(0, A, D1, strb=FULL_BE)
        t.mem_write(1, A, merged(D1, D2, BE), strb=BE)


def test_putm_answered_before_the_putv_serialized_first_is_stale():
    t = Trace(n_ccp=2, proto=D.PROTO_MESIF, classes=EDGE)
    putv_then_stale_putm(t)
    read_back(t, merged(D1, D2, BE))
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("PV3", "ST3", "PM1", "PV1")] == [1, 1, 0, 0]
    assert t.m.stats["puts_placed_early"] == 1


def test_putm_answered_first_writes_seen_after_the_answers():
    t = Trace(n_ccp=2, proto=D.PROTO_MESIF, classes=EDGE)
    putv_then_stale_putm(t, writes_before_answers=False)
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("PV3", "ST3")] == [1, 1]


def test_stale_putm_data_written_after_reorder_is_an_error():
    t = Trace(n_ccp=2, proto=D.PROTO_MESIF, classes=EDGE)
    putv_then_stale_putm(t)
    t.mem_write(2, A, D1, strb=FULL_BE)       # the dropped PutM data
    t.finish()
    assert t.errors_with("memory write the model does not make")
    assert t.m.stats["row.ST3"] == 1


def test_putv_comp_first_in_the_same_order():
    t = Trace(n_ccp=2, proto=D.PROTO_MESIF, classes=EDGE)
    own_m(t)
    t.req(0, 50, D.REQ_PUTM, A)
    t.wr_data(0, 50, D1)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, D1, dirty=True)
    t.mem_write(0, A, D1, strb=FULL_BE)
    t.mem_write(1, A, merged(D1, D2, BE), strb=BE)
    t.comp(1, 12)
    t.put_ack(0, 50)
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("PV3", "ST3")] == [1, 1]
    assert t.m.stats["puts_placed_early"] == 0


def test_putm_serialized_first_comp_of_the_later_putv_answered_first():
    # PM1 then PV1 (no forward: the line is I), the COMP reaching port 1 before the PUT_ACK
    t = Trace(n_ccp=2, proto=D.PROTO_MESIF, classes=EDGE)
    own_m(t)
    t.req(0, 50, D.REQ_PUTM, A)
    t.wr_data(0, 50, D1)
    t.req(1, 12, D.REQ_PUTV, A)
    t.wr_data(1, 12, D2, be=BE)
    t.mem_write(0, A, D1, strb=FULL_BE)
    t.mem_write(1, A, merged(D1, D2, BE), strb=BE)
    t.comp(1, 12)
    t.put_ack(0, 50)
    read_back(t, merged(D1, D2, BE))
    assert t.finish() == []
    assert [t.m.stats[f"row.{r}"] for r in ("PM1", "PV1", "PV3", "ST3")] == [1, 1, 0, 0]
    assert t.m.stats["puts_placed_early"] == 1


def test_forward_no_order_explains_is_reported():
    # a Fwd-GetM to port 0 while port 0's PutM is the only request on the line: PM1, and
    # the forward belongs to no transaction
    t = Trace(n_ccp=2, proto=D.PROTO_MESIF, classes=EDGE)
    own_m(t)
    t.req(0, 50, D.REQ_PUTM, A)
    t.wr_data(0, 50, D1)
    t.snp(0, D.SNP_FWD_GETM, 3, A)
    t.snp_data(0, 3, D1, dirty=True)
    t.mem_write(0, A, D1, strb=FULL_BE)
    t.put_ack(0, 50)
    t.finish()
    assert t.errors_with("FGM to port 0 hid 3 belongs to no transaction")
    assert t.m.stats["row.PM1"] == 1
