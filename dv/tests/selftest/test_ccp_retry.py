"""Retry and credit in the client agent without a simulator (doc/coherent_port.rst, "Retry
and credit"): a retried request is resent unchanged with crd = 1 after a CREDIT of its
class, with its data; the data slot is left at RETRY and taken again at the resend; the
parity covers crd; a CREDIT with nothing retried is reported."""

from dv.agents.ccp import ccp_codec as codec
from dv.agents.ccp.ccp_client_cache import CcpClientCache
from dv.agents.ccp.ccp_retry import CRD_GET, CRD_PUT
from dv.env.ehn_defs import D
from dv.env.ehn_txn import CcpMsg
from dv.tests.selftest.test_ccp_codec import _pair


def _cache():
    scope, drv, mon, got, errs = _pair()
    cache = CcpClientCache(3, False, D.PROTO_MESI, drv, errs.append, lambda: None, lambda: 7)
    return scope, drv, cache, errs


def _start(coro):
    """Run a client coroutine up to its first wait (the request is then queued)."""
    try:
        coro.send(None)
    except StopIteration:
        pass
    return coro


def _rsp(opcode, txnid=0, grant=0):
    return CcpMsg(port=3, link="hrsp", cycle=10, opcode=opcode, txnid=txnid, grant=grant)


def test_crd_is_covered_by_parity():
    f = codec.enc_req(D.REQ_GETS, 5, 0x1000, crd=1)
    assert f["req_crd"] == 1 and codec.chk_req(f)
    g = dict(f)
    g["req_crd"] = 0
    assert not codec.chk_req(g)
    assert codec.enc_req(D.REQ_GETS, 5, 0x1000)["req_par"] != f["req_par"]


def test_get_retried_then_resent_with_credit():
    scope, drv, cache, errs = _cache()
    _start(cache.read(0x4000))
    (first, _), = drv.queue["req"]
    txnid = first["req_txnid"]
    cache.on_msg(_rsp(D.RSPH_RETRY, txnid, CRD_GET))
    assert cache.retry.waiting_count() == 1 and not errs
    cache.on_msg(_rsp(D.RSPH_CREDIT, 0, CRD_GET))
    assert not errs
    resend, _ = drv.queue["req"][-1]
    assert resend["req_crd"] == 1 and codec.chk_req(resend)
    for nm in ("req_opcode", "req_txnid", "req_addr", "req_aop", "req_asize"):
        assert resend[nm] == first[nm], nm
    assert cache.retry.waiting_count() == 0 and cache.retry.resends == 1


def test_put_with_data_leaves_and_retakes_its_slot():
    scope, drv, cache, errs = _cache()
    data = bytes(range(64))
    _start(cache._request(D.REQ_PUTM, 0x8000, data))
    assert cache.wd_out == 1 and len(drv.cdat_wr) == 1
    txnid = drv.queue["req"][0][0]["req_txnid"]
    cache.on_msg(_rsp(D.RSPH_RETRY, txnid, CRD_PUT))
    assert cache.wd_out == 0
    cache.on_msg(_rsp(D.RSPH_CREDIT, 0, CRD_GET))
    assert errs and "no retried request" in errs[-1]
    errs.clear()
    cache.on_msg(_rsp(D.RSPH_CREDIT, 0, CRD_PUT))
    assert not errs and cache.wd_out == 1
    assert drv.queue["req"][-1][0]["req_crd"] == 1
    assert len(drv.cdat_wr) == 2          # the first line and the resent one
    beats = [fields for fields, _ in drv.cdat_wr[-1]]
    assert [b["cdat_id"] for b in beats] == [txnid, txnid]
    assert codec.beats_to_line([b["cdat_data"] for b in beats]) == data


def test_retry_errors_are_reported():
    scope, drv, cache, errs = _cache()
    cache.on_msg(_rsp(D.RSPH_RETRY, 9, CRD_GET))
    assert "no outstanding request" in errs[-1]
    _start(cache.read(0x4000))
    txnid = drv.queue["req"][0][0]["req_txnid"]
    cache.on_msg(_rsp(D.RSPH_RETRY, txnid, CRD_PUT))
    assert "carries class" in errs[-1]
    cache.on_msg(_rsp(D.RSPH_RETRY, txnid, CRD_GET))
    assert "already retried" in errs[-1]
    cache.on_msg(_rsp(D.RSPH_CREDIT, 0, CRD_GET))
    n = len(errs)
    cache.on_msg(_rsp(D.RSPH_RETRY, txnid, CRD_GET))
    assert len(errs) == n + 1 and "sent with a credit" in errs[-1]
