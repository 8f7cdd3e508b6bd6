"""Deliberate errors of the client driver without a simulator: a flipped field keeps the
original parity, so the check fails; the monitor reports no error for it and marks the
message bad_par; an unmarked bad transfer is still reported."""

from dv.agents.ccp import ccp_codec as codec
from dv.env.ehn_defs import D
from dv.tests.selftest.test_ccp_codec import _pair


_CYCLE = [0]


def _send(drv, mon, link):
    """One transfer on a link: the driver offers it, the monitor and the driver see it."""
    _CYCLE[0] += 2
    c = _CYCLE[0]
    drv.step(c, 0)
    mon.sample(c + 1, 1 << codec.FIRE_BIT[link])
    drv.step(c + 1, 1 << codec.FIRE_BIT[link])


def test_raw_req_with_flipped_field():
    scope, drv, mon, got, errs = _pair()
    mon.driver = drv
    drv.send_raw_req(D.REQ_GETS, 60, 0x4000, flip="req_addr")
    _send(drv, mon, "req")
    assert not errs
    assert got[-1].bad_par and got[-1].addr == 0x4001
    assert not drv.bad_items


def test_corrupted_comp_ack_and_line():
    scope, drv, mon, got, errs = _pair()
    mon.driver = drv
    drv.corrupt("crsp", D.RSPC_COMP_ACK, "crsp_par")
    drv.send_crsp(D.RSPC_COMP_ACK, 5)
    _send(drv, mon, "crsp")
    assert not errs and got[-1].bad_par and got[-1].hid == 5
    drv.send_crsp(D.RSPC_COMP_ACK, 6)
    _send(drv, mon, "crsp")
    assert not got[-1].bad_par
    drv.corrupt("cdat", D.DATC_WR_DATA, "cdat_dpar", beat=1)
    drv.send_line(D.DATC_WR_DATA, 3, bytes(64))
    for _ in range(2):
        _send(drv, mon, "cdat")
    assert not errs and got[-1].bad_par


def test_unmarked_parity_error_is_reported():
    scope, drv, mon, got, errs = _pair()
    drv.send_raw_req(D.REQ_GETS, 60, 0x4000, flip="req_par")
    _send(drv, mon, "req")          # the monitor has no driver: nothing is deliberate
    assert errs and "parity" in errs[-1]
