"""inj_iop_proto: injection through the registers at one detector (InjIopProto of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjIopProto

SEED = 4328


@pyuvm.test()
class InjIopProtoTest(InjIopProto):
    SEED = SEED
