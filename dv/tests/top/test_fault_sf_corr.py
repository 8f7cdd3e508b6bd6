"""fault_sf_corr: the fault campaign for one kind (SfCorr in dv/tests/top/ehn_fault_kinds.py, which
says what is injected and expected), in MESI, MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import SfCorr

SEED = 4107


@pyuvm.test()
class FaultSfCorr(SfCorr):
    SEED = SEED
