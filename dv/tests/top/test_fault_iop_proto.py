"""fault_iop_proto: the fault campaign for one kind (IopProto in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import IopProto

SEED = 4110


@pyuvm.test()
class FaultIopProto(IopProto):
    SEED = SEED
