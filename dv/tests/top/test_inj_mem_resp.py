"""inj_mem_resp: injection through the registers at one detector (InjMemResp of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjMemResp

SEED = 4327


@pyuvm.test()
class InjMemRespTest(InjMemResp):
    SEED = SEED
