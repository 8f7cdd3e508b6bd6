"""fault_dir_state: the fault campaign for one kind (DirState in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import DirState

SEED = 4113


@pyuvm.test()
class FaultDirState(DirState):
    SEED = SEED
