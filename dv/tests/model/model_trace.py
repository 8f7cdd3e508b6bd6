"""Builds message sequences for the reference-model tests, one message per cycle.

Every value a test checks is typed in by the test from doc/protocol.rst and
doc/coherent_port.rst; this helper only wraps the messages and owns the model under test.
"""

from dv.env.ehn_defs import D
from dv.env.ehn_mem_pattern import line_pattern
from dv.env.ehn_txn import CcpMsg, MemMsg
from dv.model.ehn_model import EhnModel

FULL_BE = (1 << 64) - 1


class FakeView:
    """A client view whose state and data the test sets by hand."""

    def __init__(self, port):
        self.port = port
        self.states = {}
        self.datas = {}

    def set(self, addr, state, data=None):
        self.states[addr & ~63] = state
        self.datas[addr & ~63] = data

    def line_state(self, line_addr):
        return self.states.get(line_addr, "I")

    def line_data(self, line_addr):
        return self.datas.get(line_addr)


class Trace:
    def __init__(self, n_ccp=4, proto=None, classes=None, seed=7, views=False, trk_depth=16,
                 n_iop=0):
        proto = D.PROTO_MESI if proto is None else proto
        classes = classes or [D.CLASS_MESI] * n_ccp
        self.views = [FakeView(p) for p in range(n_ccp)] if views else None
        self.m = EhnModel(n_ccp, proto, classes, seed, client_views=self.views,
                          trk_depth=trk_depth, n_iop=n_iop)
        self.seed = seed
        self.cyc = 0

    def pattern(self, addr):
        return line_pattern(self.seed, addr)

    def _c(self, **kw):
        self.cyc += 1
        self.m.ccp(CcpMsg(cycle=self.cyc, **kw))

    def req(self, port, txnid, opcode, addr, aop=0, asize=0):
        self._c(port=port, link="req", opcode=opcode, txnid=txnid, addr=addr, aop=aop,
                asize=asize)

    def wr_data(self, port, txnid, data, be=FULL_BE, poison=False):
        self._c(port=port, link="cdat", opcode=D.DATC_WR_DATA, txnid=txnid, data=data, be=be,
                poison=poison)

    def snp(self, port, opcode, hid, addr):
        self._c(port=port, link="snp", opcode=opcode, hid=hid, addr=addr)

    def snp_data(self, port, hid, data, dirty, poison=False):
        op = D.DATC_SNP_DIRTY if dirty else D.DATC_SNP_CLEAN
        self._c(port=port, link="cdat", opcode=op, hid=hid, data=data, be=FULL_BE,
                poison=poison)

    def inv_ack(self, port, hid):
        self._c(port=port, link="crsp", opcode=D.RSPC_INV_ACK, hid=hid)

    def snp_ack(self, port, hid):
        self._c(port=port, link="crsp", opcode=D.RSPC_SNP_ACK, hid=hid)

    def comp_ack(self, port, hid):
        self._c(port=port, link="crsp", opcode=D.RSPC_COMP_ACK, hid=hid)

    def data(self, port, txnid, hid, grant, ack_cnt, data, poison=False):
        self._c(port=port, link="hdat", opcode=D.DATH_DATA, txnid=txnid, hid=hid, grant=grant,
                ack_cnt=ack_cnt, data=data, poison=poison)

    def grant(self, port, txnid, hid, grant, ack_cnt):
        self._c(port=port, link="hrsp", opcode=D.RSPH_GRANT, txnid=txnid, hid=hid, grant=grant,
                ack_cnt=ack_cnt)

    def put_ack(self, port, txnid):
        self._c(port=port, link="hrsp", opcode=D.RSPH_PUT_ACK, txnid=txnid)

    def comp(self, port, txnid):
        self._c(port=port, link="hrsp", opcode=D.RSPH_COMP, txnid=txnid)

    def retry(self, port, txnid, cls):
        self._c(port=port, link="hrsp", opcode=D.RSPH_RETRY, txnid=txnid, grant=cls)

    def credit(self, port, cls):
        self._c(port=port, link="hrsp", opcode=D.RSPH_CREDIT, txnid=0, grant=cls)

    def err(self, port, txnid):
        self._c(port=port, link="hrsp", opcode=D.RSPH_ERR, txnid=txnid)

    def relay_inv_ack(self, port, txnid):
        self._c(port=port, link="hrsp", opcode=D.RSPH_INV_ACK, txnid=txnid)

    # I/O port line requests as the home sees them (EhnModel.io)
    def _io(self, iop, **kw):
        self.cyc += 1
        self.m.io(iop, CcpMsg(port=0, cycle=self.cyc, **kw))

    def io_req(self, iop, txnid, opcode, addr):
        self._io(iop, link="req", opcode=opcode, txnid=txnid, addr=addr)

    def io_data(self, iop, txnid, hid, data, poison=False, err=False):
        self._io(iop, link="hdat", opcode=D.DATH_DATA, txnid=txnid, hid=hid, grant=D.GRANT_V,
                 data=data, poison=poison, err=err)

    def io_comp_ack(self, iop, hid):
        self._io(iop, link="crsp", opcode=D.RSPC_COMP_ACK, hid=hid)

    def io_wr_data(self, iop, txnid, data, be, poison=False):
        self._io(iop, link="cdat", opcode=D.DATC_WR_DATA, txnid=txnid, data=data, be=be,
                 poison=poison)

    def io_comp(self, iop, txnid, opcode=None):
        self._io(iop, link="hrsp", opcode=D.RSPH_COMP if opcode is None else opcode,
                 txnid=txnid)

    def mem_read(self, arid, addr, resp=0):
        self.m.mem(MemMsg(port=0, kind="read", cycle=self.cyc, axi_id=arid, addr=addr,
                          data=bytes(64), resp=resp))

    def mem_write(self, awid, addr, data, strb=FULL_BE, poison=False, resp=0):
        self.m.mem(MemMsg(port=0, kind="write", cycle=self.cyc, axi_id=awid, addr=addr,
                          data=data, strb=strb, poison=poison, resp=resp))

    def finish(self):
        return self.m.finish()

    def errors_with(self, *words):
        return [e for e in self.m.errors if all(w in e for w in words)]
