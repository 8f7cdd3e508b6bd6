"""inj_sf_tag: injection through the registers at one detector (InjSfTag of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjSfTag

SEED = 4322


@pyuvm.test()
class InjSfTagTest(InjSfTag):
    SEED = SEED
