"""fault_ccp_parity: the fault campaign for one kind (CcpParity in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import CcpParity

SEED = 4101


@pyuvm.test()
class FaultCcpParity(CcpParity):
    SEED = SEED
