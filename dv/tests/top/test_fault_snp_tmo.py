"""fault_snp_tmo: the fault campaign for one kind (SnpTmo in dv/tests/top/ehn_fault_kinds.py, which
says what is injected and expected), in MESI, MOESI and MESIF under background traffic."""

import pyuvm

from dv.tests.top.ehn_fault_kinds import SnpTmo

SEED = 4105


@pyuvm.test()
class FaultSnpTmo(SnpTmo):
    SEED = SEED
