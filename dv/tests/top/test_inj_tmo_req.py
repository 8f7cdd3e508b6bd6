"""inj_tmo_req: injection through the registers at one detector (InjTmoReq of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjTmoReq

SEED = 4324


@pyuvm.test()
class InjTmoReqTest(InjTmoReq):
    SEED = SEED
