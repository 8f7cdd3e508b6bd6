"""fault_iso_auto: the fault campaign for one kind (IsoAuto in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import IsoAuto

SEED = 4112


@pyuvm.test()
class FaultIsoAuto(IsoAuto):
    SEED = SEED
