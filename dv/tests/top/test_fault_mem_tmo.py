"""fault_mem_tmo: the fault campaign for one kind (MemTmo in dv/tests/top/ehn_fault_kinds.py, which
says what is injected and expected), in MESI, MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import MemTmo

SEED = 4104


@pyuvm.test()
class FaultMemTmo(MemTmo):
    SEED = SEED
