"""atomic_dat_stall_mem_tmo: 4 ATOMIC ADD of uncached lines sent while the requester holds its
DAT link not ready for 1,500 cycles, HN_TMO_MEM = 300, memory answering each read in 10 to 30
cycles: each ATOMIC gets its old line (memory's values) as DATA, none RSPH_ERR, memory holds
the results and HN_FLT_STATUS stays 0 (HN_TMO_MEM times AR or AW to the last R beat or B; an
ATOMIC's line that waits in the atomic unit or for the requester's DAT link after memory
answered is no memory timeout). The case and its checks: ehn_dat_stall_tmo.py.
"""

import pyuvm

from dv.tests.top.ehn_dat_stall_tmo import DatStallTmoTest

SEED = 4513


@pyuvm.test()
class AtomicDatStallMemTmo(DatStallTmoTest):
    SEED = SEED
    KIND = "atomic"
    REGION = 0x6_4520_0000
