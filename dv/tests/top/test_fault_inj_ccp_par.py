"""fault_inj_ccp_par: the fault campaign for one kind (InjCcpPar in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import InjCcpPar

SEED = 4109


@pyuvm.test()
class FaultInjCcpPar(InjCcpPar):
    SEED = SEED
