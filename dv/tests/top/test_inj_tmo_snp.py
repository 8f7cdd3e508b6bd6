"""inj_tmo_snp: injection through the registers at one detector (InjTmoSnp of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjTmoSnp

SEED = 4325


@pyuvm.test()
class InjTmoSnpTest(InjTmoSnp):
    SEED = SEED
