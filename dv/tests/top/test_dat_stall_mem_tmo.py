"""dat_stall_mem_tmo: 8 GetS of uncached lines sent while the requester holds its DAT link
not ready for 1,500 cycles, HN_TMO_MEM = 300, memory answering each read in 10 to 30 cycles:
each GetS gets its DATA with memory's values, none RSPH_ERR, and HN_FLT_STATUS stays 0
(HN_TMO_MEM times AR to the last R beat; a line that waits for its requester's busy DAT link
after memory answered is no memory timeout). The case and its checks: ehn_dat_stall_tmo.py.
"""

import pyuvm

from dv.tests.top.ehn_dat_stall_tmo import DatStallTmoTest

SEED = 4519


@pyuvm.test()
class DatStallMemTmo(DatStallTmoTest):
    SEED = SEED
    KIND = "gets"
    REGION = 0x6_4510_0000
