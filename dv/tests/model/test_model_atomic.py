"""The reference model's far-atomic ALU and ATOMIC flows (doc/units/atomic.rst, Operations
and Poison; doc/protocol.rst rows AT1 to AT3).

Every expected result below is typed in by hand from the page's operation table; the ALU
under test is never used to make an expected value. Each case runs at every word position
of its size (16 for 32 bits, 8 for 64 bits) with a background pattern in the other bytes.
"""

import pytest

from dv.env.ehn_defs import D
from dv.model.ehn_atomic import (ALL_AOPS, LEGAL_AOPS, atomic_op, operand_line, word_mask,
                                 word_offset)
from model_trace import Trace

A32, A64 = D.ASIZE_32, D.ASIZE_64
M32 = 0xFFFF_FFFF
M64 = 0xFFFF_FFFF_FFFF_FFFF

# (aop, asize, A old, B operand, C swap, R result), worked by hand
CASES = [
    (D.AOP_ADD, A32, 0xFFFF_FFF0, 0x0000_0020, 0, 0x0000_0010),
    (D.AOP_ADD, A32, 0x1234_5678, 0x1111_1111, 0, 0x2345_6789),
    (D.AOP_ADD, A64, M64, 2, 0, 1),
    (D.AOP_ADD, A64, 0x0000_0000_FFFF_FFFF, 1, 0, 0x0000_0001_0000_0000),
    (D.AOP_ADD, A64, 0x7FFF_FFFF_FFFF_FFFF, 1, 0, 0x8000_0000_0000_0000),
    (D.AOP_AND, A32, 0xF0F0_1234, 0x0FF0_FF00, 0, 0x00F0_1200),
    (D.AOP_AND, A64, 0xF0F0_1234_0000_FFFF, 0xFFFF_0000_FFFF_00F0, 0, 0xF0F0_0000_0000_00F0),
    (D.AOP_OR, A32, 0xF0F0_1234, 0x0FF0_FF00, 0, 0xFFF0_FF34),
    (D.AOP_OR, A64, 0x8000_0000_0000_0001, 0x0000_0001_0000_0000, 0, 0x8000_0001_0000_0001),
    (D.AOP_XOR, A32, 0xF0F0_1234, 0x0FF0_FF00, 0, 0xFF00_ED34),
    (D.AOP_XOR, A64, M64, 0x0123_4567_89AB_CDEF, 0, 0xFEDC_BA98_7654_3210),
    (D.AOP_SWAP, A32, 0xDEAD_BEEF, 0x0BAD_F00D, 0, 0x0BAD_F00D),
    (D.AOP_SWAP, A64, 0x1111_2222_3333_4444, 0x5555_6666_7777_8888, 0, 0x5555_6666_7777_8888),
    (D.AOP_CAS, A32, 0x1234_5678, 0x1234_5678, 0xCAFE_F00D, 0xCAFE_F00D),
    (D.AOP_CAS, A32, 0x1234_5678, 0x1234_5679, 0xCAFE_F00D, 0x1234_5678),
    (D.AOP_CAS, A64, 0xAAAA_BBBB_CCCC_DDDD, 0xAAAA_BBBB_CCCC_DDDD, 0x1, 0x1),
    (D.AOP_CAS, A64, 0xAAAA_BBBB_CCCC_DDDD, 0xBBBB_BBBB_CCCC_DDDD, 0x1, 0xAAAA_BBBB_CCCC_DDDD),
    (D.AOP_CAS, A64, 0xAAAA_BBBB_CCCC_DDDD, 0xAAAA_BBBB_CCCC_DDDC, 0x1, 0xAAAA_BBBB_CCCC_DDDD),
    # -1 against 1: signed -1 is smaller, unsigned 0xFFFFFFFF is larger
    (D.AOP_SMIN, A32, M32, 1, 0, M32),
    (D.AOP_SMAX, A32, M32, 1, 0, 1),
    (D.AOP_UMIN, A32, M32, 1, 0, 1),
    (D.AOP_UMAX, A32, M32, 1, 0, M32),
    (D.AOP_SMIN, A32, 0x7FFF_FFFF, 0x8000_0000, 0, 0x8000_0000),
    (D.AOP_SMAX, A32, 0x7FFF_FFFF, 0x8000_0000, 0, 0x7FFF_FFFF),
    (D.AOP_UMIN, A32, 0x7FFF_FFFF, 0x8000_0000, 0, 0x7FFF_FFFF),
    (D.AOP_UMAX, A32, 0x7FFF_FFFF, 0x8000_0000, 0, 0x8000_0000),
    (D.AOP_SMIN, A64, 0x8000_0000_0000_0000, 0x7FFF_FFFF_FFFF_FFFF, 0, 0x8000_0000_0000_0000),
    (D.AOP_SMAX, A64, 0x8000_0000_0000_0000, 0x7FFF_FFFF_FFFF_FFFF, 0, 0x7FFF_FFFF_FFFF_FFFF),
    (D.AOP_UMIN, A64, 0x8000_0000_0000_0000, 0x7FFF_FFFF_FFFF_FFFF, 0, 0x7FFF_FFFF_FFFF_FFFF),
    (D.AOP_UMAX, A64, 0x8000_0000_0000_0000, 0x7FFF_FFFF_FFFF_FFFF, 0, 0x8000_0000_0000_0000),
    # the high halves decide; the low halves say the opposite
    (D.AOP_UMIN, A64, 0x0000_0001_0000_0000, 0x0000_0000_FFFF_FFFF, 0, 0x0000_0000_FFFF_FFFF),
    (D.AOP_UMAX, A64, 0x0000_0001_0000_0000, 0x0000_0000_FFFF_FFFF, 0, 0x0000_0001_0000_0000),
    (D.AOP_SMIN, A64, 0xFFFF_FFFF_0000_0000, 0x0000_0000_FFFF_FFFF, 0, 0xFFFF_FFFF_0000_0000),
    (D.AOP_SMAX, A64, 0xFFFF_FFFF_0000_0000, 0x0000_0000_FFFF_FFFF, 0, 0x0000_0000_FFFF_FFFF),
    # 32-bit signed values are compared at their own size, not as 64-bit numbers
    (D.AOP_SMIN, A32, 0x8000_0000, 0x0000_0000, 0, 0x8000_0000),
    (D.AOP_UMIN, A32, 0x8000_0000, 0x0000_0000, 0, 0x0000_0000),
    (D.AOP_SMAX, A64, 5, 5, 0, 5),
]


def background():
    return bytes((0xA5 ^ (7 * i)) & 0xFF for i in range(64))


def positions(asize):
    n = 8 if asize == A64 else 4
    return list(range(0, 64, n))


@pytest.mark.parametrize("case", CASES, ids=lambda c: f"aop{c[0]}-{'64' if c[1] else '32'}-"
                                                        f"{c[2]:x}-{c[3]:x}")
def test_alu_case_at_every_word_position(case):
    aop, asize, a, b, c, r = case
    n = 8 if asize == A64 else 4
    for off in positions(asize):
        for low in (0, n - 1):                 # address bits below the size are ignored
            addr = 0x4000 + off + low
            old = bytearray(background())
            old[off:off + n] = a.to_bytes(n, "little")
            opd = operand_line(addr, asize, b, c)
            res = atomic_op(bytes(old), opd, addr, aop, asize)
            exp = bytearray(old)
            exp[off:off + n] = r.to_bytes(n, "little")
            assert res.new_line == bytes(exp), (off, low)
            assert res.old_line == bytes(old)
            assert not res.write_poison and not res.ret_poison
            assert res.changed == (r != a)


def test_operand_lanes_typed_in():
    # ASIZE_64 at byte 40 (beat 1): operand at bytes 40..47, swap value at bytes 8..15
    line = operand_line(0x1028, A64, 0x0807_0605_0403_0201, 0x1817_1615_1413_1211)
    assert line[40:48] == bytes(range(1, 9))
    assert line[8:16] == bytes(range(0x11, 0x19))
    assert line.count(0) == 64 - 16
    # ASIZE_32 at byte 4 (beat 0): operand at 4..7, swap value at 36..39
    line = operand_line(0x1006, A32, 0x0403_0201, 0x1413_1211)
    assert line[4:8] == bytes((1, 2, 3, 4))
    assert line[36:40] == bytes((0x11, 0x12, 0x13, 0x14))
    assert word_offset(0x103F, A32) == 60 and word_offset(0x103F, A64) == 56
    assert word_mask(0x1008, A64) == 0xFF << 8


def test_every_aop_size_position_poison_rules():
    old = background()
    for aop in ALL_AOPS:
        for asize in (A32, A64):
            for off in positions(asize):
                opd = operand_line(off, asize, 0x55, 0x66)
                for lp, op in ((True, False), (False, True), (True, True)):
                    res = atomic_op(old, opd, off, aop, asize, line_poison=lp, opd_poison=op)
                    assert res.new_line == old and res.write_poison and res.ret_poison
                res = atomic_op(old, opd, off, aop, asize)
                if aop in LEGAL_AOPS:
                    assert not res.ret_poison
                else:
                    # illegal aop: unchanged, written back unpoisoned, returned poisoned
                    assert res.new_line == old and not res.write_poison and res.ret_poison


# ---------------------------------------------------------------------------- model flows
A = 0x2000
D1 = bytes(range(64))


def add64(line, off, value):
    out = bytearray(line)
    v = (int.from_bytes(line[off:off + 8], "little") + value) & M64
    out[off:off + 8] = v.to_bytes(8, "little")
    return bytes(out)


def test_at1_memory_line_added_and_written_back():
    t = Trace()
    addr = A + 16
    t.req(0, 3, D.REQ_ATOMIC, addr, aop=D.AOP_ADD, asize=A64)
    t.wr_data(0, 3, operand_line(addr, A64, 0x100), be=0xFF << 16)
    t.mem_read(5, A)
    t.data(0, 3, 5, D.GRANT_NONE, 0, t.pattern(A))
    t.mem_write(5, A, add64(t.pattern(A), 16, 0x100))
    t.comp_ack(0, 5)
    assert t.finish() == []
    assert t.m.stats["row.AT1"] == 1 and t.m.stats["atomic_results"] == 1


def test_at1_wrong_result_and_missing_write_fire():
    t = Trace()
    addr = A + 16
    t.req(0, 3, D.REQ_ATOMIC, addr, aop=D.AOP_ADD, asize=A64)
    t.wr_data(0, 3, operand_line(addr, A64, 0x100))
    t.data(0, 3, 5, D.GRANT_NONE, 0, t.pattern(A))
    t.mem_write(5, A, add64(t.pattern(A), 16, 0x101))
    t.comp_ack(0, 5)
    assert any("written data differs" in e for e in t.finish())
    t = Trace()
    t.req(0, 3, D.REQ_ATOMIC, addr, aop=D.AOP_ADD, asize=A64)
    t.wr_data(0, 3, operand_line(addr, A64, 0x100))
    t.data(0, 3, 5, D.GRANT_NONE, 0, t.pattern(A))
    t.comp_ack(0, 5)
    assert any("memory write never seen" in e for e in t.finish())


def test_at1_old_line_modified_fires():
    t = Trace()
    t.req(0, 3, D.REQ_ATOMIC, A, aop=D.AOP_SWAP, asize=A32)
    t.wr_data(0, 3, operand_line(A, A32, 7))
    new = bytearray(t.pattern(A))
    new[0:4] = (7).to_bytes(4, "little")
    t.data(0, 3, 5, D.GRANT_NONE, 0, bytes(new))       # the new line returned: wrong
    t.mem_write(5, A, bytes(new))
    t.comp_ack(0, 5)
    assert any("data delivered differs" in e for e in t.finish())


def test_at2_sharers_and_requester_invalidated():
    t = Trace()
    # port 1 takes E (GS1), port 2 reads: GS6 Fwd-GetS, both S
    t.req(1, 1, D.REQ_GETS, A)
    t.data(1, 1, 4, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(1, 4)
    t.req(2, 1, D.REQ_GETS, A)
    t.snp(1, D.SNP_FWD_GETS, 6, A)
    t.snp_data(1, 6, t.pattern(A), dirty=False)
    t.data(2, 1, 6, D.GRANT_S, 0, t.pattern(A))
    t.comp_ack(2, 6)
    # port 1 (a sharer) sends ATOMIC: Inv to port 2 and to port 1 itself, ack count 0
    addr = A + 8
    t.req(1, 2, D.REQ_ATOMIC, addr, aop=D.AOP_XOR, asize=A32)
    t.wr_data(1, 2, operand_line(addr, A32, 0xFFFF_FFFF))
    t.snp(2, D.SNP_INV, 7, A)
    t.snp(1, D.SNP_INV, 7, A)
    t.inv_ack(2, 7)
    t.inv_ack(1, 7)
    t.data(1, 2, 7, D.GRANT_NONE, 0, t.pattern(A))
    new = bytearray(t.pattern(A))
    new[8:12] = bytes(v ^ 0xFF for v in new[8:12])
    t.mem_write(7, A, bytes(new))
    t.comp_ack(1, 7)
    assert t.finish() == []
    assert t.m.stats["row.AT2"] == 1


def test_at3_dirty_owner_forwarded_computed_written_once():
    t = Trace()
    t.req(1, 1, D.REQ_GETM, A)
    t.data(1, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(1, 4)
    addr = A + 56
    t.req(0, 9, D.REQ_ATOMIC, addr, aop=D.AOP_ADD, asize=A64)
    t.wr_data(0, 9, operand_line(addr, A64, 1))
    t.snp(1, D.SNP_FWD_GETM, 8, A)
    t.snp_data(1, 8, D1, dirty=True)
    t.data(0, 9, 8, D.GRANT_NONE, 0, D1)
    t.mem_write(8, A, add64(D1, 56, 1))
    t.comp_ack(0, 8)
    assert t.finish() == []
    assert t.m.stats["row.AT3"] == 1


def test_poisoned_operand_poisons_data_and_write():
    t = Trace()
    t.req(0, 3, D.REQ_ATOMIC, A, aop=D.AOP_ADD, asize=A64)
    t.wr_data(0, 3, operand_line(A, A64, 1), poison=True)
    t.data(0, 3, 5, D.GRANT_NONE, 0, t.pattern(A), poison=True)
    t.mem_write(5, A, t.pattern(A), poison=True)
    t.comp_ack(0, 5)
    assert t.finish() == []
    t = Trace()
    t.req(0, 3, D.REQ_ATOMIC, A, aop=D.AOP_ADD, asize=A64)
    t.wr_data(0, 3, operand_line(A, A64, 1), poison=True)
    t.data(0, 3, 5, D.GRANT_NONE, 0, t.pattern(A))
    t.mem_write(5, A, add64(t.pattern(A), 0, 1))
    t.comp_ack(0, 5)
    errs = t.finish()
    assert any("poison of the delivered line" in e for e in errs)
    assert any("AWUSER poison" in e for e in errs)


def test_memory_error_poisons_the_atomic_write():
    t = Trace()
    t.req(0, 3, D.REQ_ATOMIC, A, aop=D.AOP_OR, asize=A32)
    t.wr_data(0, 3, operand_line(A, A32, 1))
    t.mem_read(5, A, resp=D.AXI_RESP_SLVERR)
    t.data(0, 3, 5, D.GRANT_NONE, 0, bytes(64), poison=True)
    t.mem_write(5, A, bytes(64), poison=True)
    t.comp_ack(0, 5)
    assert t.finish() == []


def test_illegal_aop_expects_rsph_err():
    t = Trace()
    t.req(0, 3, D.REQ_ATOMIC, A, aop=12, asize=A64)
    t.wr_data(0, 3, operand_line(A, A64, 1))
    t.err(0, 3)
    assert t.finish() == []
    t = Trace()
    t.req(0, 3, D.REQ_ATOMIC, A, aop=12, asize=A64)
    t.wr_data(0, 3, operand_line(A, A64, 1))
    t.data(0, 3, 5, D.GRANT_NONE, 0, t.pattern(A), poison=True)
    t.comp_ack(0, 5)
    assert any("a request the home must drop (aop)" in e for e in t.finish())


def test_entry_reused_after_an_atomic_with_snoops():
    """A later transaction with the same hid (the tracker entry reused) is not taken for the
    ATOMIC whose Invs were answered before its COMP_ACK."""
    t = Trace()
    t.req(1, 1, D.REQ_GETS, A)
    t.data(1, 1, 4, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(1, 4)
    t.req(2, 1, D.REQ_GETS, A)
    t.snp(1, D.SNP_FWD_GETS, 6, A)
    t.snp_data(1, 6, t.pattern(A), dirty=False)
    t.data(2, 1, 6, D.GRANT_S, 0, t.pattern(A))
    t.comp_ack(2, 6)
    t.req(1, 2, D.REQ_ATOMIC, A, aop=D.AOP_OR, asize=A32)
    t.wr_data(1, 2, operand_line(A, A32, 1))
    t.snp(2, D.SNP_INV, 7, A)
    t.snp(1, D.SNP_INV, 7, A)
    t.inv_ack(2, 7)
    t.inv_ack(1, 7)
    t.data(1, 2, 7, D.GRANT_NONE, 0, t.pattern(A))
    new = bytearray(t.pattern(A))
    new[0] |= 1
    t.mem_write(7, A, bytes(new))
    t.comp_ack(1, 7)
    # entry 7 again: port 2 takes the line in M, port 1's atomic recalls it (AT3)
    t.req(2, 2, D.REQ_GETM, A)
    t.data(2, 2, 7, D.GRANT_M, 0, bytes(new))
    t.comp_ack(2, 7)
    t.req(1, 3, D.REQ_ATOMIC, A, aop=D.AOP_SWAP, asize=A32)
    t.wr_data(1, 3, operand_line(A, A32, 9))
    t.snp(2, D.SNP_FWD_GETM, 7, A)
    t.snp_data(2, 7, D1, dirty=True)
    t.data(1, 3, 7, D.GRANT_NONE, 0, D1)
    swapped = bytearray(D1)
    swapped[0:4] = (9).to_bytes(4, "little")
    t.mem_write(7, A, bytes(swapped))
    t.comp_ack(1, 7)
    assert t.finish() == []
    assert t.m.stats["row.AT3"] == 1 and t.m.stats["row.AT2"] == 1
