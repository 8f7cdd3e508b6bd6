"""The reference model's snoop timeout of an Inv (EhnModel.expect_snp_tmo), on row GM6 (the O
owner's GetM: Inv to the other holders, GRANT M; doc/protocol.rst, Rule table). A silent
sharer's Inv is completed by the home's snoop timeout as if answered: the missing Inv-Ack is
relayed to the requester, whose GRANT is kept, and a later INV_ACK of the silent port is the
late answer, which the home drops (doc/units/safety.rst, Timeouts; doc/units/tracker.rst,
Error completion, SNP kind). Every expected message is typed in by hand from those pages.
"""

from dv.env.ehn_defs import D
from model_trace import Trace

A = 0x4_0000_2380
D1 = bytes((0x31 + 5 * i) & 0xFF for i in range(64))


def o_and_s():
    """MOESI: port 1 takes A in M (GM1) and stores D1, port 2 reads it (GS7: port 1 O with
    D1, port 2 S); the client views follow."""
    t = Trace(proto=D.PROTO_MOESI, views=True)
    t.req(1, 1, D.REQ_GETM, A)
    t.data(1, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.views[1].set(A, "M", D1)
    t.comp_ack(1, 4)
    t.req(2, 1, D.REQ_GETS, A)
    t.snp(1, D.SNP_FWD_GETS, 5, A)
    t.snp_data(1, 5, D1, dirty=True)
    t.views[1].set(A, "O", D1)
    t.data(2, 1, 5, D.GRANT_S, 0, D1)
    t.views[2].set(A, "S", D1)
    t.comp_ack(2, 5)
    return t


def gm6(silent=True, relay=True, late=False):
    """Port 1 (O) sends GetM (GM6: Inv to port 2, GRANT M with ack count 1); port 2 never
    answers; the home relays the Inv-Ack for it (relay) and port 1 sends COMP_ACK; port 2's
    INV_ACK comes after that (late)."""
    t = o_and_s()
    if silent:
        t.m.expect_snp_tmo(2, A)
    t.req(1, 2, D.REQ_GETM, A)
    t.snp(2, D.SNP_INV, 6, A)
    t.grant(1, 2, 6, D.GRANT_M, 1)
    if relay:
        t.relay_inv_ack(1, 2)
    t.views[1].set(A, "M", D1)
    t.comp_ack(1, 6)
    if late:
        t.inv_ack(2, 6)
    return t


def test_silent_sharer_inv_counted_by_the_timeout():
    t = gm6()
    assert t.finish() == []
    assert t.m.stats["row.GM6"] == 1
    assert t.m.stats["snp_tmo_invs"] == 1
    ln = t.m.lines[A >> 6]
    assert (ln.state, ln.owner, set(ln.sharers)) == ("EM", 1, {1})


def test_late_inv_ack_of_the_silent_port_is_dropped():
    t = gm6(late=True)
    assert t.finish() == []
    assert t.m.stats["late_inv_acks"] == 1


def test_timeout_without_the_relayed_inv_ack_fires():
    t = gm6(relay=False)
    t.finish()
    assert t.errors_with("INV_ACKs relayed before COMP_ACK")


def test_unanswered_inv_without_expect_snp_tmo_fires():
    t = gm6(silent=False)
    t.finish()
    assert t.errors_with("INV to port 2 not answered")


def test_err_for_gm6_fires():
    """GM6 answered RSPH_ERR instead of its GRANT is an error of the model (the GRANT needs
    no line, so a timeout leaves it as it is)."""
    t = o_and_s()
    t.req(1, 2, D.REQ_GETM, A)
    t.snp(2, D.SNP_INV, 6, A)
    t.inv_ack(2, 6)
    t.err(1, 2)
    t.finish()
    assert t.errors_with("RSPH_ERR for a request its row GM6 serves")
