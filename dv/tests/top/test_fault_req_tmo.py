"""fault_req_tmo: the fault campaign for one kind (ReqTmo in dv/tests/top/ehn_fault_kinds.py, which
says what is injected and expected), in MESI, MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import ReqTmo

SEED = 4106


@pyuvm.test()
class FaultReqTmo(ReqTmo):
    SEED = SEED
