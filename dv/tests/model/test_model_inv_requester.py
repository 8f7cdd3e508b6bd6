"""Rows whose Inv reaches the requester too ("Inv others and r", doc/protocol.rst, Rule
table): AT3 (a sharer's ATOMIC on a DIR_O line, MOESI), PV2 (a MESI-class sharer's PutV on
DIR_S) and PV3 (a MESI-class sharer's PutV on DIR_O, MOESI). In each the requester holds an
S copy that the row's DIR_I entry no longer tracks unless its Inv reaches the requester.
Every expected message is typed in by hand from the page; each case is run as the page
says (no error) and with the requester's Inv left out (the model must report it).
"""

import pytest

from dv.env.ehn_defs import D
from dv.model.ehn_atomic import operand_line
from model_trace import Trace

A = 0x4_0000_1240
D1 = bytes((0x5A + 3 * i) & 0xFF for i in range(64))
D2 = bytes((0xC3 ^ i) & 0xFF for i in range(64))
BE = 0x0000_0000_FFFF_0000


def merged(base, data, be):
    return bytes(data[i] if (be >> i) & 1 else base[i] for i in range(64))


def dir_o(t):
    """MOESI: port 1 takes A in M with D1 (GM1), port 2 reads it (GS7: Fwd-GetS, port 1 to
    O, port 2 S; no memory write): DIR_O, owner 1, sharers {1, 2}."""
    t.req(1, 1, D.REQ_GETM, A)
    t.data(1, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(1, 4)
    t.req(2, 1, D.REQ_GETS, A)
    t.snp(1, D.SNP_FWD_GETS, 5, A)
    t.snp_data(1, 5, D1, dirty=True)
    t.data(2, 1, 5, D.GRANT_S, 0, D1)
    t.comp_ack(2, 5)


def dir_s(t):
    """MESI: port 1 reads A (GS1, E), port 2 reads it (GS6: Fwd-GetS, clean answer, both S):
    DIR_S, sharers {1, 2}."""
    t.req(1, 1, D.REQ_GETS, A)
    t.data(1, 1, 4, D.GRANT_E, 0, t.pattern(A))
    t.comp_ack(1, 4)
    t.req(2, 1, D.REQ_GETS, A)
    t.snp(1, D.SNP_FWD_GETS, 5, A)
    t.snp_data(1, 5, t.pattern(A), dirty=False)
    t.data(2, 1, 5, D.GRANT_S, 0, t.pattern(A))
    t.comp_ack(2, 5)


def at3_sharer(inv_to_r):
    t = Trace(proto=D.PROTO_MOESI)
    dir_o(t)
    # port 2 (a sharer, H = 1, W = 0) sends ATOMIC ADD 1 at A+8 (32 bits): AT3, Fwd-GetM to
    # the owner 1, Inv to the other holders and to port 2 itself; DATA none with ack count 0
    addr = A + 8
    t.req(2, 2, D.REQ_ATOMIC, addr, aop=D.AOP_ADD, asize=D.ASIZE_32)
    t.wr_data(2, 2, operand_line(addr, D.ASIZE_32, 1))
    t.snp(1, D.SNP_FWD_GETM, 7, A)
    if inv_to_r:
        t.snp(2, D.SNP_INV, 7, A)
        t.inv_ack(2, 7)
    t.snp_data(1, 7, D1, dirty=True)
    t.data(2, 2, 7, D.GRANT_NONE, 0, D1)
    new = bytearray(D1)
    new[8:12] = ((int.from_bytes(D1[8:12], "little") + 1) & 0xFFFF_FFFF).to_bytes(4, "little")
    t.mem_write(7, A, bytes(new))
    t.comp_ack(2, 7)
    return t


def pv2_sharer(inv_to_r):
    t = Trace()
    dir_s(t)
    # port 1 (a MESI-class sharer) sends PutV of D2 under BE: PV2, Inv to port 2 and to
    # port 1 itself; the bytes written over memory; COMP
    t.req(1, 2, D.REQ_PUTV, A)
    t.wr_data(1, 2, D2, BE)
    t.snp(2, D.SNP_INV, 6, A)
    t.inv_ack(2, 6)
    if inv_to_r:
        t.snp(1, D.SNP_INV, 6, A)
        t.inv_ack(1, 6)
    t.mem_write(6, A, merged(t.pattern(A), D2, BE), strb=BE)
    t.comp(1, 2)
    return t


def pv3_sharer(inv_to_r):
    t = Trace(proto=D.PROTO_MOESI)
    dir_o(t)
    # port 2 (a sharer of DIR_O) sends PutV of D2 under BE: PV3, Fwd-GetM to the owner 1
    # (SNP_DIRTY D1, written first), Inv to port 2 itself, the bytes over the owner's line
    t.req(2, 2, D.REQ_PUTV, A)
    t.wr_data(2, 2, D2, BE)
    t.snp(1, D.SNP_FWD_GETM, 6, A)
    t.snp_data(1, 6, D1, dirty=True)
    if inv_to_r:
        t.snp(2, D.SNP_INV, 6, A)
        t.inv_ack(2, 6)
    t.mem_write(6, A, D1)
    t.mem_write(6, A, merged(D1, D2, BE), strb=BE)
    t.comp(2, 2)
    return t


# (trace, row, the requester's Inv as the model reports it missing)
CASES = [(at3_sharer, "AT3", "(2, 'INV')"), (pv2_sharer, "PV2", "(1, 'INV')"),
         (pv3_sharer, "PV3", "(2, 'INV')")]


@pytest.mark.parametrize("trace,row,inv_r", CASES, ids=[c[1] for c in CASES])
def test_row_invalidates_the_requester(trace, row, inv_r):
    t = trace(inv_to_r=True)
    assert t.finish() == []
    assert t.m.stats[f"row.{row}"] == 1


@pytest.mark.parametrize("trace,row,inv_r", CASES, ids=[c[1] for c in CASES])
def test_row_without_the_requesters_inv_fires(trace, row, inv_r):
    t = trace(inv_to_r=False)
    t.finish()
    assert t.errors_with(f"row {row}", "snoops the row sends were not seen", inv_r)
