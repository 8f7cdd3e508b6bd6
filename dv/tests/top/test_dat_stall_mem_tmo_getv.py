"""dat_stall_mem_tmo_getv: as dat_stall_mem_tmo on a release-consistency client: 8 GetV of
uncached lines sent while it holds its DAT link not ready for 1,500 cycles, HN_TMO_MEM = 300,
memory answering each read in 10 to 30 cycles: each GetV gets its DATA with memory's values,
none RSPH_ERR, and HN_FLT_STATUS stays 0. Where the configuration has no RC port its last
port is programmed RC. The case and its checks: ehn_dat_stall_tmo.py.
"""

import pyuvm

from dv.tests.top.ehn_dat_stall_tmo import DatStallTmoTest

SEED = 4515


@pyuvm.test()
class DatStallMemTmoGetv(DatStallTmoTest):
    SEED = SEED
    KIND = "getv"
    REGION = 0x6_4550_0000
