"""inj_link_parity: injection through the registers at one detector (InjLinkParity of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjLinkParity

SEED = 4323


@pyuvm.test()
class InjLinkParityTest(InjLinkParity):
    SEED = SEED
