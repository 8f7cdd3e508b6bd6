"""inj_tmo_mem: injection through the registers at one detector (InjTmoMem of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjTmoMem

SEED = 4326


@pyuvm.test()
class InjTmoMemTest(InjTmoMem):
    SEED = SEED
