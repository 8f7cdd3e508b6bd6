"""fault_mem_bresp: the fault campaign for one kind (MemBresp in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import MemBresp

SEED = 4111


@pyuvm.test()
class FaultMemBresp(MemBresp):
    SEED = SEED
