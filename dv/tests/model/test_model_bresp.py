"""The model's memory-write retry (doc/units/memory_interface.rst, B responses, errors and
freeing): a write whose first attempt is answered SLVERR or DECERR is issued once more
with the same row; the retry is not a second write of the line."""

from dv.env.ehn_defs import D
from model_trace import Trace

A = 0x1000
D1 = bytes(range(64))
D2 = bytes(range(100, 164))


def write_back(t, resp):
    t.req(0, 1, D.REQ_GETM, A)
    t.mem_read(4, A)
    t.data(0, 1, 4, D.GRANT_M, 0, t.pattern(A))
    t.comp_ack(0, 4)
    t.req(0, 2, D.REQ_PUTM, A)
    t.wr_data(0, 2, D1)
    t.mem_write(0, A, D1, resp=resp)
    t.put_ack(0, 2)


def test_retry_after_slverr_is_not_a_new_write():
    t = Trace()
    write_back(t, D.AXI_RESP_SLVERR)
    t.mem_write(0, A, D1)
    assert t.finish() == []
    assert t.m.stats["mem_write_retries"] == 1


def test_failed_retry_is_the_last_attempt():
    t = Trace()
    write_back(t, D.AXI_RESP_DECERR)
    t.mem_write(0, A, D1, resp=D.AXI_RESP_DECERR)
    assert t.finish() == []
    t2 = Trace()
    write_back(t2, D.AXI_RESP_DECERR)
    t2.mem_write(0, A, D1, resp=D.AXI_RESP_DECERR)
    t2.mem_write(0, A, D1)
    t2.finish()
    assert t2.errors_with("memory write the model does not make")


def test_missing_retry_is_an_error():
    t = Trace()
    write_back(t, D.AXI_RESP_SLVERR)
    t.finish()
    assert t.errors_with("was never retried")


def test_retry_with_other_data_is_an_error():
    t = Trace()
    write_back(t, D.AXI_RESP_SLVERR)
    t.mem_write(0, A, D2)
    t.finish()
    assert t.errors_with("differs from it")
