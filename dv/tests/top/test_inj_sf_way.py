"""inj_sf_way: injection through the registers at one detector (InjSfWay of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjSfWay

SEED = 4321


@pyuvm.test()
class InjSfWayTest(InjSfWay):
    SEED = SEED
