"""Loopback of the coherent-port agent without a simulator: the driver's encoders write
into stand-in signals, the monitor decodes them; even parity is checked both ways and a
single flipped bit in any covered field must be caught."""

import random

from dv.agents.ccp import ccp_codec as codec
from dv.agents.ccp.ccp_driver import CcpDriver
from dv.agents.ccp.ccp_monitor import CcpMonitor
from dv.env.ehn_defs import D


class Sig:
    def __init__(self):
        self.value = 0


class Engine:
    cycle = 0

    def activate(self, drv):
        pass

    def at(self, cycle, fn, *args):
        pass


class Scope:
    def __init__(self):
        for link, names in codec.FIELDS.items():
            for nm in names + (f"{link}_valid", f"{link}_ready"):
                setattr(self, nm, Sig())


_N = [0]


def _pair():
    _N[0] += 1
    scope = Scope()
    drv = CcpDriver(f"drv{_N[0]}", None, port=3)
    drv.bind(scope, Engine(), 1)
    drv.drive_idle()
    mon = CcpMonitor(f"mon{_N[0]}", None, port=3)
    mon.build_phase()
    mon.bind(scope)
    got, errs = [], []
    mon.listener = got.append
    mon.errors = errs.append
    return scope, drv, mon, got, errs


def test_parity_basics():
    assert codec.parity(0) == 0
    assert codec.parity(1) == 1
    assert codec.parity(3, 1) == 1
    assert codec.parity(0xFF, 0x1) == 1
    beat = (1 << 0) | (1 << 64) | (1 << 65) | (1 << 255)
    assert codec.data_parity(beat) == 0b1001


def test_line_beats_roundtrip():
    data = bytes(random.Random(5).getrandbits(8) for _ in range(64))
    beats = codec.line_to_beats(data)
    assert beats[0] & 0xFF == data[0]
    assert (beats[1] >> 248) == data[63]
    assert codec.beats_to_line(beats) == data
    assert codec.line_be_to_beats((0xA << 32) | 0x5) == [0x5, 0xA]


def test_req_loopback_and_parity_flip():
    scope, drv, mon, got, errs = _pair()
    addr = 0x12_3456_7840
    drv.send_req(D.REQ_GETM, 37, addr)
    drv.step(1, 0)
    assert scope.req_valid.value == 1
    f = {nm: getattr(scope, nm).value for nm in codec.FIELDS["req"]}
    assert codec.chk_req(f)
    mon.sample(2, 1 << codec.FIRE_BIT["req"])
    assert not errs
    msg = got[-1]
    assert (msg.link, msg.opcode, msg.txnid, msg.addr, msg.port) == ("req", D.REQ_GETM, 37,
                                                                      addr, 3)
    for nm in ("req_opcode", "req_txnid", "req_addr", "req_par"):
        g = dict(f)
        g[nm] ^= 1
        assert not codec.chk_req(g), nm
    drv.step(2, 1 << codec.FIRE_BIT["req"])
    assert scope.req_valid.value == 0


def test_cdat_line_loopback():
    scope, drv, mon, got, errs = _pair()
    data = bytes(range(64))
    be = (0xFF << 4) | (0xFF << 40)
    drv.send_line(D.DATC_WR_DATA, 9, data, be=be)
    fire = 1 << codec.FIRE_BIT["cdat"]
    drv.step(1, 0)
    assert scope.cdat_beat.value == 0
    mon.sample(2, fire)
    drv.step(2, fire)
    assert scope.cdat_beat.value == 1 and scope.cdat_valid.value == 1
    mon.sample(3, fire)
    drv.step(3, fire)
    assert scope.cdat_valid.value == 0
    assert not errs
    msg = got[-1]
    assert msg.link == "cdat" and msg.data == data and msg.be == be and msg.txnid == 9
    f = {nm: getattr(scope, nm).value for nm in codec.FIELDS["cdat"]}
    f["cdat_data"] ^= 1 << 130
    assert codec.chk_cdat(f) == (True, False)


def test_hdat_receive_checks_parity():
    scope, drv, mon, got, errs = _pair()
    data = bytes(range(100, 164))
    beats = codec.line_to_beats(data)
    fire = 1 << codec.FIRE_BIT["hdat"]
    for b in range(2):
        vals = {"hdat_opcode": D.DATH_DATA, "hdat_txnid": 5, "hdat_hid": 77,
                "hdat_grant": D.GRANT_E, "hdat_ack_cnt": 0, "hdat_beat": b,
                "hdat_data": beats[b], "hdat_poison": 0, "hdat_err": 0}
        vals["hdat_dpar"] = codec.data_parity(beats[b])
        vals["hdat_cpar"] = codec.parity(*[vals[k] for k in (
            "hdat_opcode", "hdat_txnid", "hdat_hid", "hdat_grant", "hdat_ack_cnt",
            "hdat_beat", "hdat_poison", "hdat_err")])
        for k, v in vals.items():
            getattr(scope, k).value = v
        mon.sample(10 + b, fire)
    assert not errs
    assert got[-1].data == data and got[-1].hid == 77 and got[-1].grant == D.GRANT_E
    # a wrong control parity bit on a received beat is reported: beat 0 with the control
    # parity bit of beat 1 (one covered bit differs)
    scope.hdat_beat.value = 0
    mon.sample(20, fire)
    assert any("control parity" in e for e in errs)


def test_hrsp_and_snp_parity():
    good = {"hrsp_opcode": D.RSPH_GRANT, "hrsp_txnid": 3, "hrsp_hid": 100,
            "hrsp_grant": D.GRANT_M, "hrsp_ack_cnt": 2}
    good["hrsp_par"] = codec.parity(*good.values())
    assert codec.chk_hrsp(good)
    good["hrsp_ack_cnt"] ^= 4
    assert not codec.chk_hrsp(good)
    snp = {"snp_opcode": D.SNP_INV, "snp_hid": 1, "snp_addr": 0x40}
    snp["snp_par"] = codec.parity(*snp.values())
    assert codec.chk_snp(snp)
    crsp = codec.enc_crsp(D.RSPC_COMP_ACK, 0x55)
    assert codec.chk_crsp(crsp)
