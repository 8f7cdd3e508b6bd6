"""fault_mem_resp: the fault campaign for one kind (MemResp in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import MemResp

SEED = 4103


@pyuvm.test()
class FaultMemResp(MemResp):
    SEED = SEED
