"""Monitor of the I/O bridge's home-side interface, for the reference model.

The model serializes every request at its answer (dv/model/ehn_model.py); an I/O port's
line requests (GetV, PutV) are not on any coherent port, so this monitor reads them at the
ports of the bridge instance ``u_iob`` inside ``ehn_top``, by the names of
doc/units/iobridge.rst "Ports" (vectors over I/O ports at ``[p*W +: W]``), and hands each
to ``sink(iop, CcpMsg)`` (the scoreboard's write_io):

- ``iob_req_*`` handshake: a ``req`` (opcode, txnid, address) of I/O port ``src[3:0]``;
- ``dat_*`` of port p, beat 1 of a line: an ``hdat`` DATA with both beats (grant GRANT_V,
  ack count 0, poison of either beat, err);
- ``hrsp_*`` (ready is constant 1): an ``hrsp`` COMP or ERR of port ``hrsp_port``;
- ``cack_*`` of port p: a ``crsp`` COMP_ACK with hid ``cack_trk``;
- ``wd_rd_*``: the memory interface reads a PutV's slot in cycle t (port, txnid) and the
  data and byte enables come in t+1: a ``cdat`` WR_DATA (poison 0: the bridge's line has
  no poison).

Values read at a rising edge are those the design sampled at that edge (as in the coherent
port engine). Nothing is sampled while ``rst_n`` is low, nor before it has first been low (the signals
are not yet defined). The monitor reads a few signals per cycle; a test turns it on with
``cfg.io_model``. A signal missing from the hierarchy is an error of the test, raised when
the monitor starts: the test cannot check its I/O traffic without it.
"""

from cocotb.triggers import RisingEdge

from dv.env.ehn_defs import D
from dv.env.ehn_txn import CcpMsg

LINE_HALF = 256


def _field(value, idx, width):
    return (value >> (idx * width)) & ((1 << width) - 1)


class EhnIobMonitor:
    NAMES = ("iob_req_valid_o", "iob_req_ready_i", "iob_req_src_o", "iob_req_opcode_o",
             "iob_req_txnid_o", "iob_req_addr_o", "dat_valid_i", "dat_txnid_i", "dat_hid_i",
             "dat_beat_i", "dat_data_i", "dat_poison_i", "dat_err_i", "cack_valid_o",
             "cack_trk_o", "hrsp_valid_i", "hrsp_port_i", "hrsp_opcode_i", "hrsp_txnid_i",
             "wd_rd_valid_i", "wd_rd_port_i", "wd_rd_txnid_i", "wd_rd_data_o", "wd_rd_be_o")

    def __init__(self, dut, n_iop, trk_w, sink, cycle, errors):
        self.dut = dut
        self.n_iop = n_iop
        self.trk_w = trk_w
        self.sink = sink
        self.cycle = cycle
        self.errors = errors
        self.beat0 = [None] * n_iop
        self.counts = {"req": 0, "hdat": 0, "hrsp": 0, "crsp": 0, "cdat": 0}

    def bind(self):
        try:
            iob = self.dut.u_dut.u_iob
        except AttributeError:
            raise RuntimeError("I/O monitor: no instance u_iob in ehn_top (the I/O bridge is "
                               "not wired): the test cannot check its I/O traffic") from None
        self.sig = {}
        for name in self.NAMES:
            try:
                self.sig[name] = getattr(iob, name)
            except AttributeError:
                raise RuntimeError(f"I/O monitor: u_iob has no port {name} "
                                   "(doc/units/iobridge.rst, Ports)") from None

    async def run(self, clk):
        s = self.sig
        edge = RisingEdge(clk)
        rd_pending = None
        rst_n = self.dut.rst_n
        reset_seen = False  # before the first reset the bridge's outputs are random state
        while True:
            await edge
            if not rst_n.value.is_resolvable or not int(rst_n.value):
                reset_seen = True
                rd_pending = None
                self.beat0 = [None] * self.n_iop
                continue
            if not reset_seen:
                continue
            cyc = self.cycle()
            if rd_pending is not None:
                port, txnid = rd_pending
                data = int(s["wd_rd_data_o"].value).to_bytes(64, "little")
                be = int(s["wd_rd_be_o"].value)
                self._pub(port, CcpMsg(port=0, link="cdat", cycle=cyc, opcode=D.DATC_WR_DATA,
                                       txnid=txnid, data=data, be=be))
                rd_pending = None
            if int(s["wd_rd_valid_i"].value):
                rd_pending = (int(s["wd_rd_port_i"].value), int(s["wd_rd_txnid_i"].value))
            if int(s["iob_req_valid_o"].value) and int(s["iob_req_ready_i"].value):
                src = int(s["iob_req_src_o"].value)
                self._pub(src & ((1 << D.SRC_IO_B) - 1),
                          CcpMsg(port=0, link="req", cycle=cyc,
                                 opcode=int(s["iob_req_opcode_o"].value),
                                 txnid=int(s["iob_req_txnid_o"].value),
                                 addr=int(s["iob_req_addr_o"].value)))
            dv = int(s["dat_valid_i"].value)
            if dv:
                self._dat(dv, cyc)
            if int(s["hrsp_valid_i"].value):
                self._pub(int(s["hrsp_port_i"].value),
                          CcpMsg(port=0, link="hrsp", cycle=cyc,
                                 opcode=int(s["hrsp_opcode_i"].value),
                                 txnid=int(s["hrsp_txnid_i"].value)))
            cv = int(s["cack_valid_o"].value)
            if cv:
                trk = int(s["cack_trk_o"].value)
                for p in range(self.n_iop):
                    if (cv >> p) & 1:
                        self._pub(p, CcpMsg(port=0, link="crsp", cycle=cyc,
                                            opcode=D.RSPC_COMP_ACK,
                                            hid=_field(trk, p, self.trk_w)))

    def _dat(self, dv, cyc):
        s = self.sig
        data = int(s["dat_data_i"].value)
        beat = int(s["dat_beat_i"].value)
        txnid = int(s["dat_txnid_i"].value)
        hid = int(s["dat_hid_i"].value)
        poison = int(s["dat_poison_i"].value)
        err = int(s["dat_err_i"].value)
        for p in range(self.n_iop):
            if not (dv >> p) & 1:
                continue
            fields = (_field(txnid, p, D.CCP_TXN_W), _field(hid, p, D.CCP_HID_W),
                      _field(poison, p, 1), _field(err, p, 1))
            chunk = _field(data, p, LINE_HALF)
            if not _field(beat, p, 1):
                if self.beat0[p] is not None:
                    self.errors(f"I/O port {p} data stream: beat 0 while a line's beat 1 "
                                f"is due (cycle {cyc})")
                self.beat0[p] = (fields, chunk)
                continue
            first = self.beat0[p]
            self.beat0[p] = None
            if first is None or first[0][:2] != fields[:2]:
                self.errors(f"I/O port {p} data stream: beat 1 without its beat 0 (cycle "
                            f"{cyc}, txnid {fields[0]})")
                continue
            line = first[1] | (chunk << LINE_HALF)
            self._pub(p, CcpMsg(port=0, link="hdat", cycle=cyc, opcode=D.DATH_DATA,
                                txnid=fields[0], hid=fields[1], grant=D.GRANT_V,
                                data=line.to_bytes(64, "little"),
                                poison=bool(first[0][2] or fields[2]),
                                err=bool(first[0][3] or fields[3])))

    def _pub(self, iop, msg):
        self.counts[msg.link] += 1
        self.sink(iop, msg)
