"""fault_ccp_illegal: the fault campaign for one kind (CcpIllegal in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import CcpIllegal

SEED = 4102


@pyuvm.test()
class FaultCcpIllegal(CcpIllegal):
    SEED = SEED
