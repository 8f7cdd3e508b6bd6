"""The model across a reset of the home (EhnModel.after_reset, EhnScoreboard.on_reset).

Everything in flight at the reset is dropped; errors found before it are kept; a line's
memory image after it is the old image where no write to the line was in flight, the
memory contents given at the reset where one was, and unknown (an error if used) otherwise.
Data values are typed in by the test; initial contents come from the shared memory pattern.
"""

from pyuvm import uvm_analysis_port, uvm_component

from dv.env.ehn_defs import D
from dv.env.ehn_scoreboard import EhnScoreboard
from dv.env.ehn_txn import CcpMsg, MemMsg
from model_trace import Trace

A = 0x1000
B = 0x2000
C = 0x3000
E = 0x4000
D1 = bytes(range(64))


def read_miss(t, port, txnid, hid, addr, data):
    t.req(port, txnid, D.REQ_GETS, addr)
    t.mem_read(hid, addr)
    t.data(port, txnid, hid, D.GRANT_E, 0, data)
    t.comp_ack(port, hid)


def get_m(t, port, txnid, hid, addr):
    t.req(port, txnid, D.REQ_GETM, addr)
    t.mem_read(hid, addr)
    t.data(port, txnid, hid, D.GRANT_M, 0, t.pattern(addr))
    t.comp_ack(port, hid)


def write_back(t, port, txnid, awid, addr, data):
    t.req(port, txnid, D.REQ_PUTM, addr)
    t.wr_data(port, txnid, data)
    t.mem_write(awid, addr, data)
    t.put_ack(port, txnid)


def putm_cut(t, port, txnid, addr, data):
    """A PutM whose WR_DATA the home took but whose memory write and PUT_ACK the reset cut."""
    t.req(port, txnid, D.REQ_PUTM, addr)
    t.wr_data(port, txnid, data)


def test_in_flight_state_is_dropped_and_settled_memory_kept():
    t = Trace()
    get_m(t, 0, 1, 4, A)
    write_back(t, 0, 2, 0, A, D1)                 # A settled: memory holds D1
    t.req(1, 3, D.REQ_GETS, B)                    # answered, COMP_ACK cut by the reset
    t.mem_read(5, B)
    t.data(1, 3, 5, D.GRANT_E, 0, t.pattern(B))
    t.req(2, 7, D.REQ_GETM, C)                    # never answered
    t.m = t.m.after_reset()
    # the same txnids again, on a directory that starts in I
    read_miss(t, 1, 3, 6, A, D1)                  # GS1 from the image the write left
    read_miss(t, 2, 7, 8, E, t.pattern(E))
    get_m(t, 0, 1, 9, B)                          # B only read before: pattern, GM1
    assert t.finish() == []
    assert t.m.stats["resets"] == 1
    assert t.m.stats["row.GS1"] == 3              # one before the reset, two after
    assert any("dropped 2 requests" in n for n in t.m.notes)


def test_errors_before_the_reset_are_kept():
    t = Trace()
    read_miss(t, 0, 1, 3, A, D1)                  # wrong data: A holds the pattern
    assert len(t.errors_with("data delivered differs")) == 1
    t.m = t.m.after_reset()
    read_miss(t, 0, 1, 3, E, t.pattern(E))
    t.finish()
    assert len(t.errors_with("data delivered differs")) == 1
    assert len(t.m.errors) == 1


def test_line_with_a_cut_write_is_unknown_without_memory_contents():
    t = Trace()
    get_m(t, 0, 1, 4, A)
    putm_cut(t, 0, 2, A, D1)
    t.m = t.m.after_reset()
    read_miss(t, 1, 1, 5, A, t.pattern(A))
    t.finish()
    assert len(t.errors_with("contents are unknown", "line 0x1000")) == 1


def test_line_with_a_cut_write_takes_the_memory_contents():
    for reached in (True, False):
        t = Trace()
        get_m(t, 0, 1, 4, A)
        putm_cut(t, 0, 2, A, D1)
        mem = {A: D1 if reached else t.pattern(A)}
        t.m = t.m.after_reset(lambda addr: mem.get(addr, t.pattern(addr)))
        read_miss(t, 1, 1, 5, A, mem[A])
        assert t.finish() == []
        # data other than memory's is caught
        t2 = Trace()
        get_m(t2, 0, 1, 4, A)
        putm_cut(t2, 0, 2, A, D1)
        t2.m = t2.m.after_reset(lambda addr: mem.get(addr, t2.pattern(addr)))
        wrong = t2.pattern(A) if reached else D1
        read_miss(t2, 1, 1, 5, A, wrong)
        t2.finish()
        assert len(t2.errors_with("data delivered differs", "line 0x1000")) == 1


def test_memory_contents_that_differ_from_a_settled_line_fire():
    t = Trace()
    get_m(t, 0, 1, 4, A)
    write_back(t, 0, 2, 0, A, D1)
    t.m = t.m.after_reset(lambda addr: t.pattern(addr))   # memory lost the written line
    assert len(t.errors_with("memory contents at the reset differ", "line 0x1000")) == 1


class _Mon(uvm_component):
    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.ap = uvm_analysis_port("ap", self)
        self.mp = uvm_analysis_port("mp", self)


def test_scoreboard_on_reset_restarts_the_model():
    from dv.env.ehn_mem_pattern import line_pattern
    top = uvm_component("top_reset", None)
    sb = EhnScoreboard("sb", top)
    mon = _Mon("mon", top)
    mon.ap.connect(sb.ccp_export)
    mon.mp.connect(sb.mem_export)
    sb.setup(2, D.PROTO_MESI, [D.CLASS_MESI, D.CLASS_MESI], 5, None)
    first = sb.model
    mon.ap.write(CcpMsg(port=0, link="req", cycle=1, opcode=D.REQ_GETM, txnid=3, addr=0x40))
    sb.on_reset()
    assert sb.model is not first
    mon.ap.write(CcpMsg(port=0, link="req", cycle=20, opcode=D.REQ_GETS, txnid=3, addr=0x80))
    mon.mp.write(MemMsg(port=0, kind="read", cycle=21, axi_id=2, addr=0x80, data=bytes(64)))
    mon.ap.write(CcpMsg(port=0, link="hdat", cycle=30, opcode=D.DATH_DATA, txnid=3, hid=2,
                        grant=D.GRANT_E, data=line_pattern(5, 0x80)))
    mon.ap.write(CcpMsg(port=0, link="crsp", cycle=32, opcode=D.RSPC_COMP_ACK, hid=2))
    sb.check_phase()                  # the GetM cut by the reset is not "never answered"
    sb.report_phase()
    assert sb.model.stats["resets"] == 1
    assert sb.model.stats["data_checks"] == 1
