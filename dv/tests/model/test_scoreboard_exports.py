"""The scoreboard's analysis exports feed the model; check_phase raises on a failed check."""

import pytest
from pyuvm import uvm_analysis_port, uvm_component

from dv.env.ehn_defs import D
from dv.env.ehn_scoreboard import EhnScoreboard
from dv.env.ehn_txn import CcpMsg, MemMsg


class _Mon(uvm_component):
    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.ap = uvm_analysis_port("ap", self)
        self.mp = uvm_analysis_port("mp", self)


def _bench(name):
    top = uvm_component(name, None)
    sb = EhnScoreboard("sb", top)
    mon = _Mon("mon", top)
    mon.ap.connect(sb.ccp_export)
    mon.mp.connect(sb.mem_export)
    sb.setup(2, D.PROTO_MESI, [D.CLASS_MESI, D.CLASS_MESI], 5, None)
    return sb, mon


def test_clean_read_passes_check_phase():
    sb, mon = _bench("top_ok")
    from dv.env.ehn_mem_pattern import line_pattern
    mon.ap.write(CcpMsg(port=1, link="req", cycle=1, opcode=D.REQ_GETS, txnid=4, addr=0x80))
    mon.mp.write(MemMsg(port=0, kind="read", cycle=3, axi_id=2, addr=0x80, data=bytes(64)))
    mon.ap.write(CcpMsg(port=1, link="hdat", cycle=9, opcode=D.DATH_DATA, txnid=4, hid=2,
                        grant=D.GRANT_E, data=line_pattern(5, 0x80)))
    mon.ap.write(CcpMsg(port=1, link="crsp", cycle=12, opcode=D.RSPC_COMP_ACK, hid=2))
    sb.check_phase()
    sb.report_phase()
    assert sb.model.stats["data_checks"] == 1


def test_unanswered_request_fails_check_phase():
    sb, mon = _bench("top_bad")
    mon.ap.write(CcpMsg(port=0, link="req", cycle=1, opcode=D.REQ_GETM, txnid=3, addr=0x40))
    with pytest.raises(Exception, match="never answered"):
        sb.check_phase()
