"""tmo_holder_mem: a requester answered RSPH_ERR by a memory timeout (HN_TMO_MEM = 100, a GetS
and then a GetM of an uncached line that memory answers 600 cycles after AR) is no holder of
the line afterwards: its own read and another port's (in edge-pair the RC port's GetV) are
each answered DATA with memory's line, unpoisoned. MESI. Cases and checks are in
ehn_tmo_holder.py (MemTmoHolderTest).
"""

import pyuvm

from dv.tests.top.ehn_tmo_holder import MemTmoHolderTest

SEED = 3441


@pyuvm.test()
class TmoHolderMem(MemTmoHolderTest):
    SEED = SEED
