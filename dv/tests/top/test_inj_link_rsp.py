"""inj_link_rsp: injection through the registers at one detector (InjLinkRsp of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjLinkRsp

SEED = 4330


@pyuvm.test()
class InjLinkRspTest(InjLinkRsp):
    SEED = SEED
