"""The reference model's I/O parts: the AXI4 side (doc/units/iobridge.rst, Terms and Burst
handling; AXI4's beat-address rules) and the home side of I/O line requests (read-once
GetV, write-unique PutV with byte enables, merged under a dirty owner's line: rows GV1,
GV2, PV1 to PV3 of doc/protocol.rst). Every expected value is typed in by hand.
"""

from dv.env.ehn_defs import D
from dv.model.ehn_iob_model import (BURST_FIXED, BURST_INCR, BURST_WRAP, RESP_DECERR,
                                    RESP_OKAY, RESP_SLVERR, IoMemImage, beat_addrs,
                                    beat_bytes, check_burst, line_pieces)
from model_trace import Trace


def test_beat_addresses_typed_in():
    # INCR, 4-byte beats from an unaligned start: the later beats are size-aligned
    assert beat_addrs(0x1003, 4, 2, BURST_INCR) == [0x1003, 0x1004, 0x1008, 0x100C]
    # WRAP of 4 x 8 bytes from 0x1018: region 0x1000..0x101F
    assert beat_addrs(0x1018, 4, 3, BURST_WRAP) == [0x1018, 0x1000, 0x1008, 0x1010]
    # WRAP of 16 x 16 bytes from 0x10F0: region 0x1000..0x10FF
    assert beat_addrs(0x10F0, 16, 4, BURST_WRAP)[:3] == [0x10F0, 0x1000, 0x1010]
    assert beat_addrs(0x2000, 1, 3, BURST_FIXED) == [0x2000]
    # first beat of an unaligned INCR moves only up to the size boundary
    assert beat_bytes(0x1003, 2, 8) == [0x1003]
    assert beat_bytes(0x1006, 3, 8) == [0x1006, 0x1007]
    assert beat_bytes(0x1008, 3, 8) == list(range(0x1008, 0x1010))


def test_line_pieces_typed_in():
    # INCR of 12 x 8 bytes from 0x1030: bytes 0x1030..0x108F, lines 0x1000, 0x1040, 0x1080
    assert line_pieces(0x1030, 12, 3, BURST_INCR) == [(0x1000, 0, 2), (0x1040, 2, 8),
                                                      (0x1080, 10, 2)]
    # WRAP within a line, start not at the region's start: two pieces of the same line
    assert line_pieces(0x1018, 4, 3, BURST_WRAP) == [(0x1000, 0, 1), (0x1000, 1, 3)]
    # WRAP at the region's start: one piece
    assert line_pieces(0x1000, 4, 3, BURST_WRAP) == [(0x1000, 0, 4)]
    # WRAP of a 256-byte region from 0x10D0: lines 0x10C0 (from 0xD0), then the wrap to
    # 0x1000, 0x1040, 0x1080 and 0x10C0 again (to 0xCF): five pieces, the start's line twice
    assert line_pieces(0x10D0, 16, 4, BURST_WRAP) == [
        (0x10C0, 0, 3), (0x1000, 3, 4), (0x1040, 7, 4), (0x1080, 11, 4), (0x10C0, 15, 1)]


def test_check_table_typed_in():
    pa_w, db = 40, 8
    assert check_burst(3, 1, 3, 0x1000, db, pa_w) == (RESP_SLVERR, "proto")   # reserved
    assert check_burst(BURST_INCR, 1, 4, 0x1000, db, pa_w) == (RESP_SLVERR, "proto")
    assert check_burst(BURST_INCR, 1, 4, 0x1000, 16, pa_w) == (RESP_OKAY, None)
    assert check_burst(BURST_FIXED, 2, 3, 0x1000, db, pa_w) == (RESP_SLVERR, "proto")
    assert check_burst(BURST_FIXED, 1, 3, 0x1000, db, pa_w) == (RESP_OKAY, None)
    assert check_burst(BURST_WRAP, 3, 3, 0x1000, db, pa_w) == (RESP_SLVERR, "proto")
    assert check_burst(BURST_WRAP, 4, 3, 0x1004, db, pa_w) == (RESP_SLVERR, "proto")
    assert check_burst(BURST_WRAP, 16, 3, 0x1008, db, pa_w) == (RESP_OKAY, None)
    assert check_burst(BURST_INCR, 2, 3, 0x1FF8, db, pa_w) == (RESP_SLVERR, "proto")
    assert check_burst(BURST_INCR, 1, 3, 0x1FF8, db, pa_w) == (RESP_OKAY, None)
    assert check_burst(BURST_INCR, 1, 3, 1 << 40, db, pa_w) == (RESP_DECERR, "proto")
    # the first match decides: a reserved type above PA_W is SLVERR
    assert check_burst(3, 1, 3, 1 << 40, db, pa_w) == (RESP_SLVERR, "proto")


def test_image_write_masks_strobes_to_the_beat():
    img = IoMemImage(lambda a: bytes(64))
    # 2 x 4-byte beats from 0x1002 on an 8-byte bus, all strobes set: beat 0 writes only
    # 0x1002..0x1003, beat 1 0x1004..0x1007
    data = [0x1122334455667788, 0x99AABBCCDDEEFF00]
    written = img.write(0x1002, 2, 2, BURST_INCR, data, [0xFF, 0xFF], 8)
    assert written == {0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007}
    assert img.load(0x1000, 8) == bytes((0, 0, 0x66, 0x55, 0xCC, 0xBB, 0xAA, 0x99))
    beats = img.read_beats(0x1004, 1, 2, BURST_INCR, 8)
    assert beats == [{4: 0xCC, 5: 0xBB, 6: 0xAA, 7: 0x99}]


# ------------------------------------------------------------- home side of I/O requests
A = 0x3000
D1 = bytes(range(64))
D2 = bytes(range(0x80, 0xC0))
BE = 0xFF << 8


def merged(base, data, be):
    return bytes(data[i] if (be >> i) & 1 else base[i] for i in range(64))


def take_m(t, port, txnid, hid):
    t.req(port, txnid, D.REQ_GETM, A)
    t.data(port, txnid, hid, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(port, hid)


def putv_under_dirty_owner(t):
    """Port 1 owns A in M with D1; the I/O port's PutV of D2 under BE forwards it (PV3)."""
    take_m(t, 1, 1, 4)
    t.io_req(0, 0x22, D.REQ_PUTV, A)
    t.snp(1, D.SNP_FWD_GETM, 6, A)
    t.snp_data(1, 6, D1, dirty=True)
    t.io_wr_data(0, 0x22, D2, BE)


def test_io_getv_gv1_read_once():
    t = Trace(n_iop=1)
    t.io_req(0, 0x03, D.REQ_GETV, A)
    t.mem_read(2, A)
    t.io_data(0, 0x03, 2, t.pattern(A))
    t.io_comp_ack(0, 2)
    assert t.finish() == []
    assert t.m.stats["row.GV1"] == 1


def test_io_getv_of_owned_line_gv3_mesi_writes_back():
    t = Trace(n_iop=1)
    take_m(t, 0, 1, 4)
    t.io_req(0, 0x04, D.REQ_GETV, A)
    t.snp(0, D.SNP_FWD_GETS, 5, A)
    t.snp_data(0, 5, D1, dirty=True)
    t.io_data(0, 0x04, 5, D1)
    t.mem_write(5, A, D1)
    t.io_comp_ack(0, 5)
    assert t.finish() == []
    assert t.m.stats["row.GV3"] == 1


def test_io_putv_pv1_and_unanswered_fires():
    t = Trace(n_iop=1)
    t.io_req(0, 0x21, D.REQ_PUTV, A)
    t.io_wr_data(0, 0x21, D2, BE)
    t.mem_write(3, A, merged(t.pattern(A), D2, BE), strb=BE)
    t.io_comp(0, 0x21)
    assert t.finish() == []
    t = Trace(n_iop=1)
    t.io_req(0, 0x21, D.REQ_PUTV, A)
    t.io_wr_data(0, 0x21, D2, BE)
    t.mem_write(3, A, merged(t.pattern(A), D2, BE), strb=BE)
    assert any("request never answered" in e for e in t.finish())


def test_io_putv_pv3_merges_under_dirty_owner():
    t = Trace(n_iop=1)
    putv_under_dirty_owner(t)
    t.mem_write(6, A, D1)                          # the owner's line first
    t.mem_write(6, A, merged(D1, D2, BE), strb=BE)  # then the I/O bytes over it
    t.io_comp(0, 0x22)
    # a later read sees the merged line
    t.req(0, 2, D.REQ_GETS, A)
    t.data(0, 2, 7, D.GRANT_E, 0, merged(D1, D2, BE))
    t.comp_ack(0, 7)
    assert t.finish() == []
    assert t.m.stats["row.PV3"] == 1


def test_io_putv_pv3_merge_over_memory_not_owner_fires():
    t = Trace(n_iop=1)
    putv_under_dirty_owner(t)
    # the owner's dirty line lost: only the I/O bytes over stale memory
    t.mem_write(6, A, merged(t.pattern(A), D2, BE), strb=BE)
    t.io_comp(0, 0x22)
    t.req(0, 2, D.REQ_GETS, A)
    t.data(0, 2, 7, D.GRANT_E, 0, merged(t.pattern(A), D2, BE))
    t.comp_ack(0, 7)
    errs = t.finish()
    assert any("write strobes miss bytes" in e for e in errs)
    assert any("memory write never seen" in e for e in errs)


def test_io_putv_pv2_invalidates_sharers_before_comp():
    t = Trace(n_iop=1)
    t.req(0, 1, D.REQ_GETS, A)
    t.data(0, 1, 4, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(1, 1, D.REQ_GETS, A)
    t.snp(0, D.SNP_FWD_GETS, 5, A)
    t.snp_data(0, 5, t.pattern(A), dirty=False)
    t.data(1, 1, 5, D.GRANT_S, 0, t.pattern(A))
    t.comp_ack(1, 5)
    t.io_req(0, 0x23, D.REQ_PUTV, A)
    t.snp(0, D.SNP_INV, 6, A)
    t.snp(1, D.SNP_INV, 6, A)
    t.inv_ack(0, 6)
    t.inv_ack(1, 6)
    t.io_wr_data(0, 0x23, D2, BE)
    t.mem_write(6, A, merged(t.pattern(A), D2, BE), strb=BE)
    t.io_comp(0, 0x23)
    assert t.finish() == []
    assert t.m.stats["row.PV2"] == 1


def test_io_full_line_putv_pv3_skips_the_merge():
    """doc/units/iobridge.rst: a full-line PutV of an I/O port drops the owner's SNP_DIRTY
    line (one memory write, the I/O line); two writes, the owner's line first, fail."""
    full = (1 << 64) - 1
    for writes, ok in (([D2], True), ([D1, D2], False)):
        t = Trace(n_iop=1)
        take_m(t, 1, 1, 4)
        t.io_req(0, 0x22, D.REQ_PUTV, A)
        t.snp(1, D.SNP_FWD_GETM, 6, A)
        t.snp_data(1, 6, D1, dirty=True)
        t.io_wr_data(0, 0x22, D2, full)
        for data in writes:
            t.mem_write(6, A, data)
        t.io_comp(0, 0x22)
        t.req(0, 2, D.REQ_GETS, A)
        t.data(0, 2, 7, D.GRANT_E, 0, D2)
        t.comp_ack(0, 7)
        errs = t.finish()
        assert (errs == []) == ok, errs
        if ok:
            assert t.m.stats["iob_full_line_skips"] == 1
