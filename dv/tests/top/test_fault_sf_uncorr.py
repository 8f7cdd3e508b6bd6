"""fault_sf_uncorr: the fault campaign for one kind (SfUncorr in
dv/tests/top/ehn_fault_kinds.py, which says what is injected and expected), in MESI,
MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import SfUncorr

SEED = 4108


@pyuvm.test()
class FaultSfUncorr(SfUncorr):
    SEED = SEED
