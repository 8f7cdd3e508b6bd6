"""inj_dir_state: injection through the registers at one detector (InjDirState of
ehn_reg_inject.py: what is injected and expected, and the cycles it takes), on the fault
campaign's frame."""

import pyuvm

from dv.tests.top.ehn_reg_inject import InjDirState

SEED = 4329


@pyuvm.test()
class InjDirStateTest(InjDirState):
    SEED = SEED
